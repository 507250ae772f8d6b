Candidate matcher
=================

The candidate matcher (``tsh_matcher``) turns every block of every frame into
one job for the MC fetch. For a block that is searched it gathers and merges
the candidate vectors, computes the predictor from the row above, pins the
luma footprint in the cache, hands the block to the search engine
(``tsh_search``, which is a separate unit), rates the result and decides the
mode, and pins the chroma that the MC fetch will read. Blocks that are not
searched become PASS jobs without memory traffic. The arithmetic follows the
section "Motion estimation and filtering" of the interface specification, and
the interfaces to the other units are those of "Block pipeline" in the
microarchitecture document.

The unit is a chain of stages joined by valid/ready handshakes and small
queues. Every stage handles one block at a time in block order and needs
well under the 39.5 clocks that a block gets at the 1080p480 raster. The
stages overlap, and the unit sustains one block per 39.5 clocks whenever the
search engine does.

.. list-table::
   :header-rows: 1

   * - Module
     - Stage
     - Clocks per searched block
   * - ``tsh_matcher_rows``
     - Block rows and frame ends from the line meta
     - one line per clock
   * - ``tsh_matcher_gather``
     - Block sequence, peak requests, previous vectors, candidate list
     - about 9
   * - ``tsh_matcher_vec``
     - Previous-frame vector records through ``vec_rd``
     - one row per block row
   * - ``tsh_matcher_above``
     - Final records of the row above, predictor
     - 5 to 8
   * - ``tsh_matcher_prefetch``
     - Rotation, luma footprint lookups, prefetch queue
     - 2 plus one per lookup
   * - ``tsh_matcher_issue``
     - Current luma, statistics, noise sigma, search request
     - about 18
   * - ``tsh_matcher_decide``
     - Confidence, mode, record, chroma lookups, job queue
     - 11 plus one per lookup

The shared types and queue depths are in ``tsh_matcher_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction or interface
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``ctx``
     - ``tsh_ctx_if.unit``
     - Committed frame contexts
   * - ``lb_status``
     - ``tsh_lb_status_if.monitor``
     - Line count and line meta
   * - ``lb``
     - ``tsh_lb_port_if.client``
     - Reads of the current luma
   * - ``lut``
     - ``tsh_lut_if.reader``
     - Noise sigma of the block's mean luma
   * - ``peaks``
     - ``tsh_peak_if.matcher``
     - Peak table requests
   * - ``vec_rd``
     - ``tsh_axi_rd_if.client``
     - Previous-frame vector records, pixel class
   * - ``pin_luma``, ``pin_chroma``
     - ``tsh_cache_pin_if.matcher``
     - Region lookups of the luma and the chroma group
   * - ``rotate``
     - ``tsh_rotate_if.requester``
     - Cache rotation, and ``error_table_full`` from the cache
   * - ``search``
     - ``tsh_search_if.control``
     - Search requests and results
   * - ``jobs``
     - ``tsh_job_if.source``
     - One job per block towards the MC fetch
   * - ``final_jobs``
     - ``tsh_job_if.monitor``
     - Jobs leaving the MC fetch, with the final mode and record
   * - ``ref_done``, ``ref_done_tag``
     - in
     - From the writer, the reference of a frame with EN set is written. The
       gather and prefetch stages each count the pulses
   * - ``restart_next``, ``restart_tag``
     - in
     - From the statistics unit, the frame with tag ``restart_tag`` follows
       a scene cut and is to be restarted
   * - ``aux_read_error``
     - out
     - Pulse for every vector record beat that returned SLVERR or DECERR
   * - ``peak_late``, ``peak_late_tag``
     - out
     - Pulse for every window of frame ``peak_late_tag`` whose peaks were not
       ready at its first block
   * - ``frame_has_peaks``, ``peaks_tag``
     - out
     - With the job on ``jobs``, the tag of that job and whether it or an
       earlier job of its frame was given a window entry with a valid peak

``MAX_LINE_WIDTH`` sizes the two row stores. ``ref_done_tag`` is not used by
the logic, because the writer reports frames in order and a count is enough.

Block rows
----------

The row scanner follows the line count with its own wrapping slot counter and
reads the meta of each written line once. A line with *y* mod 8 = 0 opens a
block row. The row is closed and passed on as soon as its line with
*y* mod 8 = 7 is written, so the matcher starts block row *m* at line
8\ *m* + 7. A row whose newest line carries ``eof``, or that is still open
when the next written line has *y* = 0, is closed as a partial row with
(*y* mod 8) + 1 lines. The meta of the newest line is watched while no new
line arrives. A late ``mark_eof`` therefore closes the row without waiting
for the next frame.

Whether a frame ends with a complete row is known only later, from the next
line or an ``eof`` mark. The answer goes through its own queue (the close
queue), and the decision stage takes it when it reaches the last block of the
row. Only that one job can wait for it.

The settings of a frame are read from ``ctx.ctx[tag]`` by each stage with the
tag of its block. A frame is searched when EN is set, it is not restarted at
its commit and the statistics unit has not marked it for restart after a
scene cut. A block is searched when its frame is searched and its row is
complete. The gather stage reads the mark (see Frame start), so every later
stage sees a marked frame as one that is not searched.

Candidates
----------

For every searched block the gather stage asks the peak table for three
windows, in this order: the block's own window, the horizontally nearest and
the vertically nearest (the own window again where a neighbour does not
exist). The answers come back in request order with any latency. Credits
limit the requests to the six answers the answer queue holds.

Every searched block asks, also one that a later stage will turn into a
PASS block because of a scene cut in its own frame or a full error table. A
window whose peaks are not ready when its first block (column 8\ *wx*,
row 16\ *wy*) asks for them is marked late. The mark is kept for the current
and the previous window row, which covers every later use of it: the window's
own blocks, its horizontal neighbours in the same window row and the blocks
of the window row below. A late window gives no candidates for the rest of
the frame and admits the fallback. A neighbour that answers not ready before
its own first block gives no candidate to that block only.

The first block of a late window carries the late mark to the prefetch
stage, which pulses ``peak_late`` with the block's tag when it takes the
block.

A frame whose predecessor was not searched searches without peaks. Its
blocks ask as usual, but every answer counts as complete and without a valid
peak, so no window is late and every window admits the fallback.

The list holds eight entries in specification order: the zero vector, the
temporal candidate, the four own peaks, the first peak of the horizontal and
of the vertical neighbour. The zero vector is present when the window
admits the fallback or the block is at rest. The rest test reads the
block's previous record in every frame with peaks: the block is at rest
when the record is unusable, or when its vector is within REST_REACH (2)
of zero in both components and, in a frame without temporal candidates,
its confidence is at least 128 (the ``confident`` bit of the store). The
temporal candidate is present only in a frame whose two predecessors were
both searched. An own peak is present when the window
is usable, the peak is valid and its height is at least
(PEAK_FRAC × *h*\ :sub:`1`) >> 8. Every entry is clamped to ±96 × ±48, and an entry is dropped
when it equals an earlier kept entry. An entry near an earlier one is
kept, because the refinement reaches different vectors from each. The stage
registers the equality of every pair of clamped entries in one clock and the
keep bits in the next. An entry equal to an earlier present entry also
equals an earlier kept one, so each keep bit is formed from the present bits
and the entry's own comparisons, without a chain through the earlier keep
bits. The search request carries the clamped list with ``req_keep``, and
entries that are not kept are zero. The window admits the fallback when it
is late or not ready, has no valid peak, answers ``rsp_zero_admit`` or has a
first peak below PEAK_WEAK_HEIGHT (8,192). A window that does not admit it answered with a
valid first peak, which is always present, so every searched block keeps at
least one candidate. The block's zero test bit is set when its own window is
usable with a valid first peak and answers ``rsp_zero_admit``, which is then
the zero test of the phase plane alone. The bit travels with the block to
its record, and the filter gates the gain of a FALLBACK block only where it
is clear.

The block is marked as given a valid peak when its own window is usable
with a valid first peak or the side or near neighbour gives its first peak.
Own peaks are compacted to the front of the entry, so the first peak is
valid whenever any is. The mark travels with the block to its job, where
``frame_has_peaks`` is formed (see Decision and jobs).

Frame start
-----------

The first block of a frame with EN set and no restart at its commit waits in
the gather stage until the reference of every earlier frame with EN set is
written, counted as frames with EN set whose first block has passed the stage
against ``ref_done`` pulses. Every job of the frame before has then passed
the statistics stage, and a cut in it has set ``restart_next`` for this
frame. The stage reads the mark once the wait ends (``restart_next`` set and
``restart_tag`` equal to the frame's tag) and keeps it for the frame. A
marked frame makes no vector read and no peak request, its blocks leave as
blocks that are not searched, and the prefetch stage neither waits nor
rotates for it.

The stage also keeps whether each of the last two frames was searched. A
frame whose predecessor was not searched has no peaks and reads no previous
vectors. A frame whose predecessor was searched reads them for the rest
test, and when its two predecessors were both searched it also has
temporal candidates. The wait holds the vector reads and peak requests of the
frame's first block, so their latency follows the previous frame's last tile
write. In normal operation that write ends during the vertical blanking and
the wait costs nothing.

Previous vectors
----------------

The records of the previous frame are read one block row ahead into a store
of two row slots, selected by row parity, for every frame with peaks. The
first block of such a frame loads rows 0 and 1, and the first block of
every later row loads the next row, up to the frame's last row. A
row of *n* blocks is ceil(*n* / 8) beats at ``vec_rd_base`` + *by* × 1024,
read as one burst of up to 16 beats and a second burst for the rest. The read
tag names the slot and the burst, and the two bursts may return in any order
and interleaved. The first block of a row waits until every beat of its slot
has arrived.

A slot is reloaded only after every earlier block has read its entry from
it. A beat with SLVERR or DECERR marks its eight records unusable and pulses
``aux_read_error``. A record is usable when it is VALID and was read without
error. Each entry of the store holds the usable bit, a confident bit
(CONFIDENCE of at least 128) and the clamped vector, with its vertical
component in 7 bits. The entry stays at 17 bits, so the store of the
default build holds 4,080 bits and remains in flip-flops. Other frames
read nothing, and their blocks skip the read of the store.

The records are read without waiting for the previous frame's vector writes
to be answered. They were written when that frame's block row was filtered,
about a frame earlier than they are read.

Row above
---------

``final_jobs`` is watched for every handshake. Its final vector, VALID bit
and usability (mode FILTER or FALLBACK) are written into a store of two rows
by row parity, at the position that ``row_end`` and ``frame_end`` of the
passing jobs give. A count of final records is kept on 16-bit block numbers,
because the 8-bit sequence can wrap within one block row at 4,096 pixels.

For rows after the first of a searched frame, the above stage reads the
entries above-left, above and above-right through a sliding window, one read
per block and two at the start of a row. An entry is read only once its final
record has arrived, so no block leaves this stage, and none is searched,
before the record of its above-right neighbour (above for the last column) is
known. At 1920 pixels, with 120 blocks per row, the record arrives long before
it is needed. At 128 pixels, with eight blocks per row, the stage can wait.

The predictor is the component-wise median of the three, each missing or
invalid one replaced by the block above when that is valid, and by zero
otherwise. Row 0 and frames that are not searched use zero, and their
``mv_above`` and ``above_usable`` are zero.

Luma footprint and prefetch
---------------------------

A searched block looks up, in this order, one region for each kept
candidate and the top seam. For a candidate *c* the region is the union of
the MC regions (20 × 10 at (*X0* + (*vx* >> 1), *Y0* + (*vy* >> 1))) of every
vector within REFINE_REACH (3) of *c* in each axis that lies in the vector
range, because the search skips steps that leave it. With
*lo* = max(*cx* − 3, −96), *hi* = min(*cx* + 3, 96) and the same in *y* with
the limit 48:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - *x*
     - *X0* + (*lo*\ :sub:`x` >> 1)
   * - *y*
     - *Y0* + (*lo*\ :sub:`y` >> 1)
   * - width
     - (*hi*\ :sub:`x` >> 1) − (*lo*\ :sub:`x` >> 1) + 20, at most 23
   * - height
     - (*hi*\ :sub:`y` >> 1) − (*lo*\ :sub:`y` >> 1) + 10, at most 13

The seam region is 20 × 5 at (*X0* + (*ax* >> 1), *Y0* + (*ay* >> 1)) for the
final vector *a* of the block above, looked up when that block is usable,
which is the only case in which the MC fetch blends and reads it. The cache
clamps the regions to the frame.

The zero-vector region is looked up as the region of the zero candidate,
which is kept first, so it is pinned for every block that has the zero
vector as a candidate, whether its window admits the fallback or the block
is at rest. The SAD reads at the zero vector and its refinement steps lie
inside that region. A FALLBACK block always has the zero candidate, because
its window admits the fallback, so its MC reads at the zero vector lie
inside the region as well. The prefetch needs no answer of its own for
this. The gather stage has the peak answers and the previous record of
every block before the block enters the prefetch, so the admit bit and the
kept list reach the prefetch with the block, however far ahead of the
search it runs. On a global pan with valid peaks whose zero test fails, the
zero-vector band is pinned only for blocks at rest, and the luma group
otherwise holds only the pan band.

Candidates near each other are both kept, and each has its own region,
which overlaps the regions of the others. The cache drops the lines that an
earlier region of the block has already looked up (Reference tile cache,
Duplicate lines), but every region occupies the pin interface for at least
two clocks. A kept candidate therefore costs one lookup of about two clocks
even where it adds no line, and one more evaluation in the search. A block
looks up at most nine regions, one per candidate slot and the seam. The
worst case of 35 lookup clocks per block without allocations (Reference tile
cache, Lookup clocks per block) and the 14 evaluations of the search depend
only on the number of candidates, and the pin bound counts every line that
any vector in range can reach from the block (Reference tile cache, Groups
and set mapping),
so none of them assumes that the candidates lie apart. The ``measure
matcher`` lines of ``make test-top`` give these means per block on the
raster build. A lookup clock is one in which ``pin_luma.valid`` is high,
including the clocks in which the cache holds the lookup for its
allocations.

.. list-table::
   :header-rows: 1

   * - Test line
     - Kept candidates
     - Luma lookups
     - Lookup clocks, mean and largest
   * - ``throughput`` 1, textured pan of (8, 4) half pixels
     - 1.09
     - 2.06
     - 5.7 and 37
   * - ``traffic`` 50, pan of (16, 8) half pixels
     - 1.00
     - 1.97
     - 5.5 and 45
   * - ``traffic`` 59, objects at the range limits
     - 3.80
     - 4.74
     - 31.8 and 231
   * - ``halfpel_pan`` 130, pan of (7, 1) half pixels
     - 1.75
     - 2.68
     - 7.4 and 12
   * - ``tracked_player`` 85, pan and a moving object
     - 3.23
     - 4.20
     - 11.5 and 31
   * - ``pan`` 91, pan of (1, −1) half pixels
     - 2.45
     - 3.42
     - 8.9 and 46

Lookups go out back to back, each held until ``ready``. A block enters the
stage only while fewer than PREFETCH_BLOCKS (5) blocks have completed their
lookups and wait in the prefetch queue for their search request. The lookups
thus run at most PREFETCH_BLOCKS blocks ahead of the search. The queue is
PREFETCH_BLOCKS deep and cannot overflow. A block reaches the search only
after all of its lookups have completed.

Frame sequencing and rotation
-----------------------------

The prefetch stage counts the frames with EN set whose first block it has
passed, and ``ref_done`` pulses. When the first block of a searched frame
arrives, the stage waits until the pulses have caught up with the frames,
which means that the reference written by the previous frame with EN set has
all its tile responses. It then raises ``rotate.request`` with the frame's tag
and ``first_seq``, the sequence number of the frame's first block, and holds
them until ``rotate.done``. No luma lookup is made while the request is
raised. Older blocks continue through the later stages meanwhile, which the
cache needs, because it rotates only when ``oldest`` has reached
``first_seq``. Frames that are not searched neither wait nor rotate.

The gather stage has waited for the same reference before it passed the
frame's first block, so this wait ends at once. A frame marked for restart
arrives as a frame that is not searched, with an empty candidate list, no
neighbours and no valid peak. It makes no lookups, no rotation and no search
request, and becomes a PASS job with a zero record.

Current luma and the search request
-----------------------------------

The issue stage reads the block's eight line words at column *bx* of the
row's slots, from registered requests, and places luma (*i*, *j*) in bits
12 × (16\ *j* + *i*) of ``req_luma``. A four-stage pipeline beside the reads
forms the luma sum and the activity sum *A* of the block. The mean luma is
sum >> 7, and the sigma at NOISE_LUT[mean >> 6] of the frame's tag is
registered one clock after the index is presented. The request then carries
the sequence number, (*X0*, *Y0*), LAMBDA, the candidates, the predictor and
the luma, and is held until ``req_ready``. Reading the next block starts
after the request is taken.

*A* is the sum of \|\ *C*\ (*i*, *j*) − *C*\ (*i* + 1, *j*)\| over the
15 × 8 horizontal pairs and \|\ *C*\ (*i*, *j*) − *C*\ (*i*, *j* + 1)\| over
the 16 × 7 vertical pairs inside the block. It is accumulated in
``ACTIVITY_SUM_BITS`` (20) bits, enough for its largest value of 950,040,
and reaches the decision stage unsaturated for the detail term of the
confidence. The activity of the record, which the statistics read, is *A*
saturated to 65,535.

While ``rotate.error_table_full`` is high, a searched block that has not been
requested yet is passed on without a search, as a PASS job with ERROR set.

Decision and jobs
-----------------

Results are taken into a two-entry queue as soon as they arrive, so that a
finished engine slot does not wait for the chroma lookups of an earlier block.
They come in request order. The decision stage forms the confidence and the
two gain confidences in the steps below, one per clock. The first step holds the
add of *E* and a subtract behind it, and every later step one add, subtract
or compare, with the multiply in a stage of its own. The terms of *F*, *G*
and the detail are formed side by side in the same steps, so the detail
term adds no clock.

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - Excess
     - *E* = 9σ as σ + 8σ, then *x* = max(0, SAD − *E*),
       *y* = max(0, *F* − *E*), with *F* the SAD at the reference vector from
       ``rsp_reference``, *g* = max(0, *G* − *E*), with *G* the largest SAD of
       the integer steps from ``rsp_step_sad``, and
       *x*\ :sub:`0` = max(0, ZERO_SAD − *E*). Beside them the detail
       *d* = max(0, *A* − 16σ), where 16σ is a shift
   * - Gain scale
     - The gain penalty (*x* × CONF_GAIN) >> 10, 9\ *y* as *y* + 8\ *y*,
       and 6\ *g*, 29\ *g* and 13\ *d* as products by a constant, which
       map to 2\ *g* + 4\ *g*, 32\ *g* − 2\ *g* − *g* and
       8\ *d* + 4\ *d* + *d*
   * - Half-pel excess
     - *u* = max(0, *x* − (9\ *y* >> 4)), *w* = max(0, *x* − (6\ *g* >> 4)),
       *v* = max(0, *x* − (13\ *d* >> 5)), the gain confidence
       255 − min(255, gain penalty), and the zero penalty (*x*\ :sub:`0` × CONF_GAIN) >> 10 on
       the same multiplier
   * - Limit
     - The excess, and the zero gain confidence 255 − min(255, zero
       penalty), or 0 when the zero SAD is not known. Seven compares in
       parallel (4\ *u* < *x*, 4\ *w* < *x*, 4\ *v* < *x*, *w* < *u*,
       *v* < *u*, *v* < *w* and *x* ≤ (29\ *g*) >> 5) select the excess
       from the table below
   * - Scale
     - The penalty (excess × CONF_GAIN) >> 10 on the same multiplier
   * - Confidence
     - 255 − min(255, penalty)

.. list-table::
   :header-rows: 1

   * - Block
     - Excess
   * - Half-pel final vector, given a valid peak, *x* ≤ (29\ *g*) >> 5
     - min(*x*, 4\ *u*, 4\ *w*, 4\ *v*)
   * - Half-pel final vector, given a valid peak, *x* > (29\ *g*) >> 5
     - min(*x*, 4\ *u*, 4\ *w*)
   * - Half-pel final vector, given no valid peak
     - min(*x*, 4\ *u*)
   * - Any other
     - *x*

The mark of a valid peak is the one that the gather stage sets for
``frame_has_peaks`` (see Candidates), read from the block's entry of the
decision queue. The weight 6/16 of *g* is ``STEP_EXCESS_FACTOR`` in
``tsh_matcher_pkg``, and the noise of 16σ, the weight 13/32 of *d* and the
gate of 29/32 of *g* are ``DETAIL_NOISE_SIGMAS``, ``DETAIL_FACTOR`` and
``DETAIL_GATE``. Every intermediate is as wide as its largest value, so the
excess is exact for any SAD and for *A* up to 950,040. The mode follows the
specification. A block takes 11 clocks in the stage before its chroma
lookups.

.. list-table::
   :header-rows: 1

   * - Block
     - Mode
     - Record
   * - Not searched
     - PASS
     - zero
   * - Result with ``rsp_error``, or passed on while the error table is full
     - PASS
     - zero with ERROR set
   * - Confidence below 128, final vector not zero, window admits the
       fallback
     - FALLBACK
     - full, FALLBACK set
   * - Confidence below 128
     - PASS
     - full
   * - Otherwise
     - FILTER
     - full

A zero record still carries the block's tag, row and column. A full record
has the final vector, VALID, the confidence, the gain confidence, the zero
gain confidence, cost, SAD, zero SAD, the zero test bit, mean luma and
activity. Only the
filter reads the two gain confidences. The vector record and the statistics
take the confidence. A FALLBACK block always has a known zero SAD, because
its window admits the fallback and the zero vector is then its first
candidate. The zero gain confidence of a block without one is 0, so that no
use of it can trust a SAD that was never evaluated.

For a FILTER or FALLBACK block the stage then makes its chroma lookups, in
this order and each held until ``ready``: the MC region, 20 × 10 at
(*X0* + 2 · (*vx* >> 2), *Y0* + (*vy* >> 1)) for the final vector, the seam
region, 20 × 5 at the same position for the vector of the block above when
that block is usable, and for FALLBACK the zero region, 20 × 10 at
(*X0*, *Y0*). A block's chroma lookups complete before the next block's
begin.

The job carries the sequence number, mode and record, the row's lines,
``last_row`` (8\ *by* + 8 ≥ HEIGHT), ``row_end``, ``frame_end``, ``reads`` for
FILTER and FALLBACK, ``mv_above`` and ``above_usable`` from the row above, and
``left_usable`` when the block on the left exists and this stage decided
FILTER or FALLBACK for it. Jobs leave through a two-entry queue.

The queue also holds each block's mark of a valid peak. While a job is
offered, ``peaks_tag`` is its tag and ``frame_has_peaks`` is high when that
job or an earlier job of its frame carries the mark. The earlier jobs are
remembered in one bit, which is set when a marked job is taken and cleared
when a ``frame_end`` job is taken. The statistics unit therefore sees the
first valid peak of a frame exactly with the job of the block that was
given it, which the cut rule needs. The signal is low while no job is
offered.

Queues and stores
-----------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Between
     - Depth
   * - Rows
     - Scanner and gather
     - 4 rows
   * - Close
     - Scanner and decision
     - 4 rows
   * - Blocks
     - Block sequence and candidate assembly
     - 2 blocks
   * - Peak answers
     - Peak table and candidate assembly
     - 6 answers
   * - Prefetch
     - Prefetch and issue
     - PREFETCH_BLOCKS (5) blocks
   * - Decision
     - Issue and decision
     - 4 blocks
   * - Results
     - Search engine and decision
     - 2 results
   * - Jobs
     - Decision and ``jobs``
     - 2 jobs

.. list-table::
   :header-rows: 1

   * - Store
     - Shape
     - Bits at 640, 1920 and 4096 pixels
   * - Previous vectors
     - 2 × ceil(MAX_LINE_WIDTH / 128) words of eight 17-bit entries
     - 1,360, 4,080 and 8,704
   * - Final records of the row above
     - 2 × MAX_LINE_WIDTH / 16 entries of 18 bits
     - 1,440, 4,320 and 9,216

Both are ``tsh_ram_1r1w`` instances with one read and one write per clock.
The late marks (2 × 32 bits) and the sliding window are registers.

Limits
------

A frame that ends early on a complete block row has its last job held until
the next frame's first line or its ``eof`` mark arrives. The last frame before
the input stops is then not finished until a new frame starts.

The block lines are read long after the row became eligible, and the line
buffer must hold them until the filter has processed the row. That holds once
the filter drives ``processed``. While ``processed`` follows ``written``, the
writer may release lines that the matcher has not read.

Checker
-------

``tsh_matcher_chk`` is bound to every ``tsh_matcher``.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - Reset
     - ``jobs.valid``, ``req_valid``, both lookup valids, ``ar_valid``,
       ``rotate.request`` and the line request are low after reset
   * - Held requests
     - Jobs, search requests, both lookup groups and vector reads stay
       unchanged while held off, and the rotation request with its tag and
       ``first_seq`` is held until ``done`` and then dropped
   * - Block order
     - Jobs have consecutive sequence numbers, and search requests, luma
       lookups and chroma lookups go in block order and before the block's job
   * - Results
     - Search results return in request order
   * - Records
     - One job per block, in raster order within a frame, with ``row_end`` on
       the last column, ``frame_end`` only with ``row_end``, ``last_row``,
       ``lines`` and ``reads`` consistent, and no left or above usability
       at the frame edge
   * - Vector range
     - Kept candidates, the predictor, job vectors and ``mv_above`` inside
       ±96 × ±48, entry 0 the zero vector, and at least one candidate kept
   * - Distinct candidates
     - No two kept candidates of a request are equal
       (``a_candidates_distinct``). The cover ``c_adjacent_kept`` is hit by
       a request that keeps two candidates within 2 of each other in both
       components
   * - Confidence
     - A full record has FILTER mode exactly when its confidence is at least
       128, and a gain confidence no higher than its confidence, equal to it
       unless the vector is half-pel. A zero record has gain confidence 0.
       Every full record entering the job queue has the confidence and gain
       confidence of the specification's rule, from its SAD, its σ, its
       activity sum, its mark of a valid peak and the ``rsp_reference`` and
       ``rsp_step_sad`` of its result (``a_confidence``). Its activity sum is
       at most 950,040, and its activity is that sum saturated to 65535
       (``a_activity_sum``)
   * - Step term
     - The cover ``c_step_term_decides`` is hit by a half-pel block given a
       valid peak whose term of *G* lies below its term of *F*, and not
       above its detail term where that counts, so that *G* sets its excess,
       and ``c_no_peak_reference_term`` by a half-pel block given no valid
       peak whose term of *G* lies below its term of *F*, which keeps the
       term of *F*
   * - Detail term
     - The cover ``c_detail_term_decides`` is hit by a half-pel block given a
       valid peak whose detail term lies below its terms of *F* and *G* while
       *x* ≤ (29 × *g*) >> 5, so that its detail sets its excess, and
       ``c_detail_gate_closed`` by such a block with *x* above that bound,
       which keeps the lower of the other two terms. The ``measure matcher``
       lines ``detail_term_blocks`` and ``detail_gate_closed_blocks`` count
       the blocks of each
   * - Zero gain confidence
     - A FALLBACK job has a known zero SAD. A record without one, or a zero
       record, has zero gain confidence 0, and every other record entering
       the job queue has 255 − min(255, (max(0, ZERO_SAD − 9σ) × CONF_GAIN)
       >> 10) at its own σ. A block whose own window passed the zero test
       admits the fallback
   * - Row above
     - No block is searched before the final record of its above-right
       neighbour (above for the last column) has passed ``final_jobs``, and
       the request position matches the job
   * - Rotation
     - No luma lookup while ``rotate.request`` is high
   * - Valid peaks
     - ``peaks_tag`` is the tag of the offered job, ``frame_has_peaks`` is
       low without a job and stays high for the rest of a frame once a job
       has carried it
   * - Restart mark
     - A frame marked for restart when its first job is offered has no
       search request, and every job of it is a PASS job with a zero record
       and no left or above usability. No peak request and no rotation
       request carries the tag of a marked frame
   * - Record reads
     - A vector read is issued only while the last frame to complete at
       ``jobs`` was searched
   * - Memory and lines
     - Vector bursts of at most 16 beats that do not cross 4 KiB, line
       requests that only read, inside the ring and the line
   * - Zero candidate
     - A block whose window admits the fallback is searched and keeps the
       zero candidate (``a_fallback_zero_kept``). The cover ``c_rest_zero``
       is hit by a searched block that keeps the zero candidate although its
       window does not admit the fallback, so by the rest test alone

At the end of simulation the checker prints ``measure matcher`` lines: the
number of searches, the minimum, maximum and mean clocks from a search
request to its result, the mean interval between requests, the mean and
largest number of kept candidates per search request, the mean and largest
number of luma lookups per block that makes any, the mean and largest number
of clocks per block in which ``pin_luma.valid`` is high, the number of jobs,
and the blocks that hit each of the two step-term covers
(``step_term_blocks`` and ``step_term_unused_blocks``).

Verification
------------

The matcher has no unit testbench of its own. The top-level tests check its
jobs through the output pixels and vector field against the reference
model, with the checker above bound in every build.
