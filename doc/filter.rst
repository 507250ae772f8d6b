Recursive filter
================

The recursive filter (``tsh_filter``) blends the prediction of each FILTER or
FALLBACK block with the current pixels in the line buffer and writes the
result back in place, four pixels per clock. It computes the errors against
*M* and *Z*, smooths them, normalizes them by the noise scale of each
pixel's luma level and turns them into the gains *k* and *k*\ :sub:`c`. In a
half-pel block it also smooths the signed error against *M* and corrects the
luma prediction with it. The arithmetic is the one of the interface
specification, section "Filter". The
filter also counts the lines whose pixels are final (``processed``) and
hands each block's record to the writer.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tsh_filter_gate``
     - Job queue, the start rule of a block row, records
   * - ``tsh_filter_fetch``
     - Current luma from the line buffer, the error row of the block row
       above and the PASS map
   * - ``tsh_filter_rows``
     - Errors and smoothing one row per clock, the left column store, the
       prediction ring and the zero queue
   * - ``tsh_filter_out``
     - Current words, the four lanes, write-back, retirement and
       ``processed``
   * - ``tsh_filter_lane``
     - Gain and output arithmetic of one pixel, ten stages
   * - ``tsh_filter_recip``
     - The noise scale tables and their divider

The top module holds the line buffer port. The block type and the buffer
sizes are in ``tsh_filter_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Interface
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``ctx``
     - ``tsh_ctx_if.unit``
     - Contexts (EN, RESTART, BYPASS, K_MIN, K_MAX, CHROMA_GAIN) and the
       live mask
   * - ``jobs``
     - ``tsh_job_if.sink``
     - One job per block from the MC fetch, in block order
   * - ``pred``
     - ``tsh_pred_if.sink``
     - Rows of *M*, and of *Z* for FALLBACK blocks
   * - ``lb_status``
     - ``tsh_lb_status_if.processing``
     - ``written`` and the line meta in, ``processed`` and
       ``processed_cols`` out
   * - ``lb``
     - ``tsh_lb_port_if.client``
     - Reads of current words and write-back
   * - ``lut``
     - ``tsh_lut_if.reader``
     - NOISE_LUT of a context, one entry per clock
   * - ``records``
     - ``tsh_record_if.source``
     - One record per block of a frame with EN set

The parameter ``MAX_LINE_WIDTH`` (640 to 4096) sizes the error row buffer
and the PASS map.

Block rows
----------

The gate keeps the line count and the slot of the first line of the block
row it is working on, and moves both on by ``lines`` after the last block of
the row. A block row of eight lines starts once line 8\ *m* + 8 has been
written, or once the frame is known to end after line 8\ *m* + 7. The frame
ends there when the job has ``last_row`` set, when line 8\ *m* + 7 carries
``eof`` in its meta, or when the next written line carries another tag or
line number 0. In the last two cases the frame was ended early. A block row
without line 8\ *m* + 8 takes row 8 of every error as a copy of row 7. A
block of a shorter row needs only its own lines.

A block is filtered when its job is FILTER or FALLBACK with ``reads`` set,
its row has eight lines and its frame has EN set, is not restarted and is
not in bypass. Every other block passes. A pass block leaves its pixels as
they are, because *k* = 128 gives *out* = *cur* exactly. The gate also waits
for the noise scale table of the frame before the first filtered block. The
record of every block of a frame with EN set goes to a four-entry queue
towards the writer when the block starts.

Filtered blocks move through the later stages as descriptors (column, first
slot, mode, both gain confidences, edge flags and whether row 8 exists).
The gain confidence *q* comes from the record and differs from its
confidence only for a half-pel vector (interface specification, section
Confidence and block mode). The zero gain confidence *q*\ :sub:`0` comes from
the record as well and gates the pixels of a FALLBACK block that take *Z*.
For a FALLBACK block whose record has the zero test bit set, the gate puts
255 in both confidences instead, which leaves every *k* of the block
unraised, because 255 − γ is then 0. Pass blocks
move through them too, so that the output stage retires all blocks in
order. A pass block whose job still brings prediction rows, which is the case
in a bypass frame, has them taken and dropped by the row engine.

Current pixels
--------------

The fetch stage reads, for a filtered block in column *bx*, line-buffer word
*bx* + 1 of lines 8\ *m* to 8\ *m* + 8 and keeps its luma in a store of three
words. Column 16 of the block is column 0 of that word, and the word is also
the next block's own word, so each word is read once. Word *bx* is read as
well when the block on the left was not filtered. The output stage reads
word *bx* of lines 8\ *m* to 8\ *m* + 7 again for the luma and chroma it
blends, and writes the filtered word back.

.. list-table::
   :header-rows: 1

   * - Line buffer traffic of a filtered block
     - Words
   * - Luma fetch (nine, or eight without row 8, and twice as many after a
       pass block)
     - 9
   * - Current words for the blend
     - 8
   * - Write-back
     - 8
   * - Total
     - 25

The port takes one request per clock from a request register, writes first,
then the output stage's reads, then the fetch stage's reads. ``req_valid``,
``req_slot`` and ``req_col`` come from that register. A read's destination
and tag move through a two-stage delay beside the line buffer latency. The
write of a row is counted when the line buffer grants it.

Error row buffer
----------------

The errors of row 7 of each filtered block, columns 0 to 15, are written to
the error row buffer for the block row below. It is one ``tsh_ram_1r1w`` of
``MAX_LINE_WIDTH``/4 words of four 12-bit errors, so a block writes four
words. Before a block's rows start, the fetch stage reads the five words
that hold columns 0 to 16 of row −1, or four words for the last block of a
row. Column −1 is taken from the previous block's read, whose column 15 it
is, because the previous block may already have overwritten that word with
its own row 7. When the previous block was not filtered it wrote nothing,
and the word is read directly.

Pass blocks write nothing. A PASS map of one bit per block column records
for the row above which blocks passed, and the fetch stage substitutes 4095
for the columns of such a block. The map bit of column *bx* is rewritten as
block *bx* is fetched, after its old value has been read for this block and
kept for the next one's column −1. The first block row of a frame uses
neither, because row −1 repeats row 0 there.

Row engine
----------

The row engine takes one prediction row per clock once the current luma of
that row has arrived.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - *e* = \|\ *cur* − *p*\| at columns 0 to 16, column −1 from the left
       column store, 4095 after a pass block, or column 0 at the left edge
       and for *Z*, and column 16 from column 15 in the last block of a row.
       The signed *d* = *cur* − *p* at the same columns, with column −1 from
       column 0
   * - 2
     - Vertical sum *e*\ (*r* − 1) + 2\ *e*\ (*r*) + *e*\ (*r* + 1) over the
       18 columns, with row −1 from the error row buffer (from row 0 in the
       first block row and for *Z*) and row 8 copied from row 7 when the
       frame has no line 8\ *m* + 8. The same sum of *d*, with row −1 from
       row 0
   * - 3
     - Horizontal sums, (Σ + 8) >> 4 for columns 0 to 15 of both errors

Rows of *M* produce rows 0 to 7 of *M* with *s* and *ŝ* into a ring of 12
rows. Rows of *Z* produce *Z* with *s*\ :sub:`0` into a queue of four rows,
and their *ŝ* is dropped. Stage 2 also keeps column 15 of *e* for the next block's column −1
and sends row 7 to the error row buffer. A row is taken only when its result
will find room, which is counted from the rows in flight.

The signed error takes no value from a neighbouring block, so it needs no
store across blocks. A second error row buffer of signed errors would not
fit in the SRAM budget of the default build.

The ring is as deep as it is because a FALLBACK block cannot start its
output before its *Z* rows, which come after all of its *M* rows. While the
output stage works through a FALLBACK block, the *M* rows of the next block
must already be stored behind the rows still in use, or the output stage
would wait about nine clocks at every block.

Output stage
------------

The output stage handles a filtered block as 8 rows of four groups of four
pixels, one group per clock. A row starts when its current word, its ring
row, for FALLBACK its zero row, and a place in the four-entry write queue
are there. Each lane of the group then runs through ten stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ρ and *τ* from the table of the block's frame at *cur* >> 6
   * - 2
     - *s* · ρ and *s*\ :sub:`0` · ρ, *s*\ :sub:`0` < *s*, *cur* − *M* in luma
       and *ŝ* cored by *τ*
   * - 3
     - *t* and *t*\ :sub:`0`, the choice of *Z* or *M*, clamp(*t* − 256, 0,
       512), *cur* − *p* in luma and chroma, and for a half-pel block the
       correction *c*, which is the cored *ŝ* limited to lie between 0 and
       *cur* − *M*
   * - 4
     - (*k*\ :sub:`hi` − *k*\ :sub:`lo`) times the clamped *t*, and *M* + *c*
       and *cur* − *M* − *c* in luma
   * - 5
     - *k*\ (*t*) and 128 − *k*\ (*t*), with *t*\ :sub:`0` in place of *t*
       where the pixel takes *Z*
   * - 6
     - (128 − *k*\ (*t*)) · (255 − γ), with γ the gain confidence of the
       prediction the pixel takes, *q* for *M* and *q*\ :sub:`0` for *Z*
   * - 7
     - *k* = *k*\ (*t*) plus the product >> 8, or 128 for a FALLBACK pixel
       whose *t* and *t*\ :sub:`0` both reach 768
   * - 8
     - *k* · (*cur* − *p*) in luma, *k* · CHROMA_GAIN
   * - 9
     - Luma output, *k*\ :sub:`c` and *k*\ :sub:`c` · (*cur* − *p*) in chroma
   * - 10
     - Chroma output

No stage holds a multiply and the add after it. The frame's *k*\ :sub:`lo`,
*k*\ :sub:`hi` − *k*\ :sub:`lo` and CHROMA_GAIN and the block's mode,
half-pel flag and gain confidences travel in a control pipeline beside the
lanes. Each lane carries its own choice of *Z* or *M* from stage 3 to the
gating product.
The half-pel flag is set by the gate for a FILTER block whose record vector
has an odd component. The four groups of
a row are gathered into one word and written back to the row's slot.

Blocks retire in order. A filtered block retires once all its writes have
been granted, a pass block once every write before it has been. After the
last block of a row, ``processed`` grows by the row's ``lines``, so every
line is counted once, in pass frames and partial rows as well, and the
writer never reads a line before its filtered pixels are in. Every other
block that retires increments ``processed_cols``, which returns to zero in
the clock that ``processed`` grows, so the writer can tile a row's columns
while its later blocks are still being filtered. The retirement of a
frame's last block frees its noise scale table.

Noise scale tables
------------------

ρ = min(65535, floor(2^20 / max(1, σ))) is computed once per entry of
NOISE_LUT and frame, without a divide operator, and *τ* = σ >> 5 is kept
beside it. When a context's live bit
rises, that is at the frame's commit, the table for its tag is computed from
the tag's NOISE_LUT through ``lut``: a restoring divider produces two
quotient bits per clock, starting from remainder 16 (σ ≤ 16 gives 65535
directly), so an entry takes eight clocks and a table 514 clocks. The next
entry's σ is read while the current one divides.

There are two tables. The table of tag *t* is table *t* mod 2. Tables are
computed one frame at a time in commit order, and a table is written only
after the frame it was last computed for has retired in the filter, so a
table is never rewritten while a block still reads it. A frame that has
retired before its turn comes is passed over, and a computation is
abandoned when its frame retires or its tag commits again, because no block
can read that table any more. The divider therefore waits only for frames
older than the one it serves. Waiting for the retirement of tag *t* − 2
instead is not safe, because after a run of frames that are not filtered
that tag can already belong to a younger frame, which waits for its own
table.

A frame commits at least eight lines before its first block row can start,
about 4,700 clocks at the 1080p480 raster, so the gate waits for a table
only with very short lines or frames.

Decisions
---------

The specification leaves one case open, which the filter resolves as
follows.

* A frame in bypass is not written back, because *k* = 128 leaves every
  pixel unchanged.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Kind
   * - Error row buffer
     - ``MAX_LINE_WIDTH``/4 × 48 bits
     - ``tsh_ram_1r1w``
   * - PASS map
     - ``MAX_LINE_WIDTH``/16 bits
     - flip-flops
   * - Luma store, column 0
     - 3 words × 9 rows × 12 bits
     - flip-flops
   * - Luma store, columns 1 to 15
     - 27 rows × 180 bits
     - ``tsh_ram_1r1w``
   * - Row above
     - 2 × 18 errors
     - flip-flops (``tsh_fifo``)
   * - Left column
     - 9 errors
     - flip-flops
   * - Prediction ring
     - 12 rows × 784 bits (*M*, *s* and *ŝ*)
     - ``tsh_ram_1r1w``
   * - Zero queue
     - 4 rows × 576 bits (*Z* and *s*\ :sub:`0`)
     - flip-flops
   * - Current words and write queue
     - 3 and 4 words of 384 bits
     - flip-flops (``tsh_fifo``)
   * - Noise scale tables
     - 2 × 64 × 23 bits (ρ and *τ*)
     - flip-flops

The error row buffer holds 23,040 bits at ``MAX_LINE_WIDTH`` 1920, which the
wrapper maps onto four ``fakeregfile_128x64`` macros. At every build the
prediction ring is mapped onto 18 ``fakeregfile_32x46`` macros and the upper
columns of the luma store onto four.

A ring row is written from the sums of stage 3 in the clock before it is
counted, and the ring reads the address of the next clock's head in every
clock. The registered read therefore shows each row as the head in the same
clock in which a ring of flip-flops would, and the output stage sees no
difference. The luma store is read in the same way at the head word and row
of the next clock. Column 0 stays in flip-flops because the next word's
column 0 is read beside it. A row that is filled in the clock in which its
address is read comes from a holding register in the next clock, because
the register file returns the old word.

Throughput
----------

A filtered block occupies the output stage for 32 clocks, against the 39.5
clocks of a block at the 1080p480 raster. The row engine needs 9 clocks for
a FILTER block and 18 for a FALLBACK block, and the fetch stage about 10, and
the buffers between them let both overlap the output of the previous block.
In a unit simulation fed at full rate, streams of FILTER blocks took 32
clocks per block and streams of FALLBACK blocks 33. The line buffer port
carries 25 accesses per filtered block. A pass block costs each stage a
clock or two.

Checker
-------

``tsh_filter_chk`` is bound to every ``tsh_filter``. It watches the ports
and, inside the output stage, the lane inputs at issue, the lane outputs ten
clocks later and the luma and chroma gains.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - Reset
     - ``records.valid`` and ``req_valid`` low and ``processed`` zero after
       reset
   * - ``records_stable``
     - A record holds while refused
   * - ``output_convex``
     - Every output sample lies between *cur* and *M* in luma and chroma,
       or for a FALLBACK block between *cur* and *Z*, also in a half-pel
       block
   * - ``half_only_filter``
     - A block with the half-pel flag is a FILTER block
   * - ``correction_range``
     - The half-pel correction lies between 0 and *cur* − *M*, and is zero
       outside half-pel blocks
   * - ``luma_gain_range``, ``chroma_gain_range``
     - *k* and *k*\ :sub:`c` never above 128
   * - ``descriptor_confidences``
     - The two confidences of a block at issue are those of its job's
       record, or 255 for a FALLBACK block with the zero test bit set
   * - ``luma_gain_model``
     - The luma *k* of every lane equals the specification's gain, computed
       in the checker from the smoothed errors and ρ at issue, K_MIN and
       K_MAX of the block's frame and the confidences of its job's record,
       with the choice of *Z* or *M* made by the checker
   * - ``output_model``
     - Every output sample of a block without the half-pel correction equals
       the blend of the checker's prediction with the checker's *k* and
       *k*\ :sub:`c`
   * - ``processed_monotonic``, ``processed_behind_written``
     - ``processed`` grows by at most eight per clock and never passes
       ``written``
   * - ``write_in_block_row``
     - Every write-back goes to a line of a block row whose jobs have
       arrived and that is not yet processed
   * - ``write_in_line``
     - Every write-back lies inside the frame's width
   * - ``jobs_in_order``
     - Jobs arrive with sequence numbers stepping by one
   * - ``record_of_job``
     - Records leave in block order, one per block of a frame with EN set,
       equal to the job's record
   * - ``pred_for_its_block``
     - Prediction rows arrive only for blocks that read, in block and row
       order, with ``last`` on the final row
   * - ``table_progress``
     - Once every older frame has retired in the filter, a filtered block
       waits at the gate for its noise scale table for fewer than 1,028
       clocks, which is two table computations

The line buffer checker covers the port rules: reads and writes only of
held lines, no write to a released slot, and responses two clocks after
each read.
