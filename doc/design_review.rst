Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no
part in it and worked from the requirements and the plan alone. They worked
concrete cases through it and recomputed its budgets, and reported only
faults they could show with a failing case. Each fault was fixed in the plan
before the design started. The table keeps the result. Where the test that
covers a row belongs to a unit that is not yet built, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - With 18 line slots at the 1080p480 raster a block row needs 5,940
       clocks after line 8m+8 begins, but the ingress wants the slot of line
       8m at 5,926 clocks, so the input stalls on every block row without any
       output backpressure.
     - high
     - 20 line slots, giving a deadline of 7,111 clocks, and the matcher
       starts block row m at line 8m+7.
     - ``throughput`` (input never stalled at the 1080p480 raster) and the
       slot overrun assertion of the line buffer checker. The slack only
       becomes tight once the matcher and filter are built, and its report
       arrives with them.
   * - The smoothness predictor used the left block's final vector, so the
       next block could not decide before the last half-pel step of the one
       before. The decision chain then needs 16 + 3L clocks (L about 7),
       beyond the 34-clock budget.
     - high
     - The predictor is the median of the above-left, above and above-right
       vectors, which are final one block row earlier, and two blocks are
       interleaved.
     - Matcher occupancy per block in the throughput test, at most 34 clocks.
       Arrives with the candidate matcher.
   * - The band of reference lines that consecutive block rows share was
       undercounted. A footprint with refinement and MC margins is about 14
       rows, so block rows share two or three half-tile rows, and with LRU
       the reuse distance is a whole block row, about 1.75 times the frame on
       an (+8, +4) pan.
     - high
     - Victims are chosen by position, luma gets about three quarters of the
       cache, and a trace model of the policy is run before the cache RTL.
     - ``make model`` (cache trace model on pans at all four vertical phases
       and on a multi-object sequence). The reference traffic test arrives
       with the cache and matcher.
   * - At 2.5 times the frame size, fills into the data banks collide with
       every 20x5 read, and one tag access per clock cannot serve up to 48
       footprint lookups plus releases in 39.5 clocks.
     - high
     - Fill rows go through a small buffer into the three row banks that each
       read leaves idle, tags are banked like the data, and pins are kept as
       the newest user's block number so that a release costs nothing.
     - Cache unit testbench at full load. Arrives with the cache.
   * - At 0.76 beats per clock and 128 clocks of latency, three-beat fills
       need about 33 reads in flight against 24 IDs shared with the spectrum
       and decimated-luma readers.
     - medium
     - Six-beat whole-tile reads at the band's leading edge, and two IDs held
       for the other readers.
     - Throughput test on the multi-object sequence with reads in flight and
       the six-beat share reported. Arrives with the cache. The arbiter's ID
       limit is proved in ``dv/formal``.
   * - REF_BASE1 is rewritten during frame 7, so frame 8 reads the buffer that
       frame 7 wrote at the new address, where nothing was written. A start
       of frame between the two halves of a 40-bit write commits a torn
       address.
     - high
     - Each buffer and slot remembers the base at which it was written and
       previous-frame data is read from there. A base enters the shadow set
       as a pair on its high-word write.
     - ``base_midframe`` top-level test (a base rewritten mid-frame, and a
       start of frame between the low and the high word).
   * - The MC fetch at a refined final vector reads a tile column that no
       footprint pinned. If the set is full of younger pins the pipeline
       hangs, and the chroma for the seam and the fallback was never
       requested.
     - high
     - The footprint is the union of the MC region over every refinement
       offset, plus the seam and zero-vector regions in luma and chroma, and
       the chroma at the final and zero vectors is requested at the decision.
     - The assertion that every cache read hits a line pinned for its block,
       and cache and top-level tests with every way pinned. Arrives with the
       cache.
   * - With SLVERR on a line in block B's footprint, B passes through, but
       B's extended read feeds its neighbour's seam, its errors feed its
       neighbours' smoothing, its vector enters predictors and the next
       frame, and after an eviction a clean refetch makes the affected set
       depend on timing.
     - high
     - The marked block gets a zero vector marked invalid, its neighbours
       blend no seam from it and see saturated errors, and a per-frame table
       of errored lines is checked at every lookup, with overflow passing the
       rest of the frame through.
     - Top-level SLVERR test checked bit-exact against the model, with no
       hang. Arrives with the cache and filter.
   * - An early start of frame after line 100. Padding 980 lines through the
       output at four pixels per clock takes about 470,000 clocks and holds
       the input off for most of the next frame, which is lost.
     - high
     - A short frame ends at the output after its last received line and is
       flagged, and the next frame is accepted at once and restarted.
     - ``truncated_long`` top-level test, with the input stall measured.
   * - On a steady 60-pixel pan the peaks beyond the range are dropped, but
       the temporal candidate refines by up to 1.5 pixels a frame and passes
       the range in about eight frames, voiding the associativity bound.
     - high
     - Every candidate is clamped to ±96 x ±48 half-pel and refinement steps
       outside the range are skipped. The associativity and the protocol
       model are sized on that range.
     - Assertions on the vector range at the VEC write and at lookup, and a
       directed test with a pan faster than the range. Arrives with the
       matcher.
   * - A pan gives one true peak per window. The other three maxima are side
       lobes, and about one of them passes the range check and pulls in a
       second band of lines 20 rows away.
     - medium
     - Peaks are stored with their heights and kept only above a programmed
       fraction (PEAK_FRAC) of the window's top peak, and candidates within
       refinement reach of a better one are merged.
     - Pan traffic test and the NumPy peak check with the height rule. Arrive
       with the correlation unit.
   * - A fallback block needs the zero-vector error one row above and one
       column left of itself, which no unit holds. The left seam needs two
       columns of the left block's prediction but its read covered one, and
       the seam chroma was not requested.
     - medium
     - The zero-vector error beyond the block's top and left edges is
       replicated from inside the block, the extended read covers 19 + 1
       columns, and an extra chroma pair and the above-vector chroma are
       requested.
     - Directed seam and fallback cases compared bit-exact with the model.
       Arrive with the MC fetch and filter.

The reviewers also recomputed the FFT engine's load. The requirements'
estimate of 37% counts one pass per 2D transform, but each 2D transform is
two passes of 1,024 points through the single core, so the load is about 77%.
That still fits a frame, and the plan carries the corrected figure.

Second review
-------------

A later reading of the plan found three more faults. The first two were
fixed in the specification before the units concerned were written. The
third is not yet fixed. The fourth row comes from the change that lets the
tile writer follow the filter through a block row, and was fixed in the
specification with that change. The last two rows come from the change that
lets the line buffer hold 40 or 80 lines of a narrow frame.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A textured pan of 12 pixels a frame after a restart. The restarted
       frame leaves no peaks, so the next frame has only the zero and
       temporal candidates, most blocks have low confidence and a scene cut
       is declared. The cut discards the first useful peaks and restarts
       again, and filtering never starts until the pan slows.
     - high
     - A scene cut is declared only in a frame whose windows hold at least
       one valid peak. The low-confidence blocks of such a frame pass
       through one by one, and its spectrum and peaks are kept.
     - Top-level scene-cut and fast-pan tests against the model. They
       depend on the statistics unit, whose state is given in the Release
       notes, section Known issues.
   * - A nine-way chroma set. The oldest block is still searched while the
       five younger ones have pinned their seam chroma in that set, and the
       oldest block's final chroma then finds no way it can evict. No older
       block can retire, so the pipeline hangs.
     - high
     - Prefetch covers luma only. All of a block's chroma is looked up at
       the decision, in block order, and each block's chroma lookups finish
       before the next block's begin.
     - Cache unit testbench test ``m2`` and ``set_full``, the matcher
       checker's lookup-order assertion and the cache checker.
   * - A vertical pan of 24 lines. The zero-vector region and the pan region
       lie 24 rows apart, the band the cache must hold grows to about 960
       luma lines against 512, and luma is read about twice.
     - high
     - The zero vector is a candidate only where the window admits the
       fallback, so its region is looked up and read only there. The first
       searched frame after a restart has no peaks and finds only vectors
       near zero, and the next frame still reads the zero-vector band
       through those temporal candidates. A run of three frames from reset
       therefore still misses the figure (``make test``, test ``traffic``,
       seed 55, 1.719 frame sizes).
     - Top-level ``traffic`` tests on vertical and diagonal pans of 24
       lines, listed with the known issues.
   * - Tiling a block row only after its last block has retired takes
       about 1,930 clocks, and in row 0 line 8\ *m* is then released after
       line 8\ *m* + 20 asks for its slot. The tile writer therefore starts
       on a row while the filter is still working through it. A tile read
       that waits only for the row to reach ``processed`` then reads word
       *bx* of the row's lines before the filter has written block *bx*
       back, and unfiltered pixels enter the next reference.
     - high
     - The filter counts the retired blocks of the row at ``processed`` in
       ``processed_cols``, which returns to zero whenever ``processed``
       grows. A block retires only after all its write-backs are granted,
       and blocks retire in column order. The writer reads tile column *bx*
       of that row only once ``processed_cols`` is above *bx*.
     - ``throughput`` top-level test (default build, seed 1) and the writer
       checker's assertion that a tile read of the row at ``processed`` is
       in a column below ``processed_cols`` (``a_tile_processed``).
   * - A 640-pixel frame follows a 1920-pixel one in the default build. The
       new frame's slots map two lines to each bank, so its first line lands
       in the bank and words of a 1920-pixel line that the writer has not
       yet tiled, and that line's right half is overwritten.
     - high
     - The layout is taken from the width of the frame whose line is
       offered, and a line whose layout differs from the buffer's waits
       with ready low until every held line has been released.
     - The line buffer checker's ``layout_changes_empty`` and its per-word
       copy of every slot, ``random`` on the min build and
       ``reg_midframe``. No listed test measures the length of the wait.
   * - In the 40- and 80-line layouts, slots 20 apart share a bank, so the
       ingress writing slot *s* + 20 and the raster reading slot *s* meet on
       one single-port bank.
     - low
     - The ingress write wins and the raster read waits one clock. At the
       widths that use these layouts a line takes at most half of the
       full-width line time, so the output has the clocks to spare.
     - Not measured. The bubbles are not counted by any test.

Cache lookup and run reads
--------------------------

The stepped cache lookup and the reads of runs of lines, with the page
layout of the reference tiles that they need, were reviewed before their
RTL by a reader who had no part in them and worked from the requirements
and the changed plan alone. Its findings follow.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A luma read waits in the bank stage on pending line A, and the next
       read, held in the tag stage, was probed while its line B was
       pending. B completes first, so the held read enters the bank stage
       waiting for a completion that has already passed, and the port
       hangs. A chroma read over two half-tile rows reaches the same state
       with its second access.
     - high
     - A read held in the tag stage is probed again every clock, so the
       bank stage gets the probe of the clock in which the read moves on,
       with a completion of that clock counted as done.
     - Cache unit test ``held_probe`` (luma and chroma, every build) and
       rule P6 of the pipeline model.
   * - A read waits on a line whose fill then completes with SLVERR. The
       bank stage clears the wait by set and way and returns the rows
       without the error mark, so the block is filtered with data from an
       errored beat.
     - high
     - The errored bit of the completion that clears a wait joins the
       read's error mark, and so does that of a completion in the probe
       clock, whose table entry is not yet visible.
     - Cache unit test ``wait_error`` (luma and chroma, every build).
   * - The sweep reads a lapsed pin in the clock in which a hit raises the
       same pin, and its clear would unpin a line the new block still
       needs. An allocation into a victim way meets the sweep the same way.
     - medium
     - A lookup write to an entry wins over the sweep in the same clock,
       and the sweep clears only entries that no tag write touches.
     - Rule of the lookup pipeline. The pipeline model clears pins at
       retirement, so it does not check the sweep (see Protocol models in
       the cache document). The cache checker's pinned-read and
       sweep-release assertions run in every cache unit test, and no
       directed test places the sweep on a written entry.
   * - A chroma lookup at 32 KiB stalls on a set half pinned by the block
       before it. When that block retires, the pins still read as pinned
       for the few clocks before the sweep clears them, so the three-clock
       count could end and the block fall back.
     - medium
     - The count runs only in clocks in which the stalled block is already
       the oldest, with the sweep parked on the set, so the pins have been
       cleared before it ends. The RTL counted this way, and the text now
       says so.
     - Cache unit test ``set_full`` at 16, 64 and 128 KiB (both groups).
       There is no 32 KiB test build.
   * - At CACHE_KB 16 the chroma bound was given as 20 lines in a set, so
       real footprints were said to fall back. The zero-vector region is
       aligned to the block and places at most 3 lines in a set, which
       gives 15 within the 16 ways.
     - low
     - The bound table and the text are corrected. The fallback stays as a
       guard for larger client regions.
     - None. No cache unit test looks up a region large enough to fall
       back.
   * - The 18-bit block count follows ``oldest`` a clock late. If a port's
       8-bit distance were taken from the current ``oldest``, a lookup in
       the clock in which ``oldest`` advances would pin its lines for the
       block before its own.
     - medium
     - The distance is taken from the copy of ``oldest`` registered beside
       the count, as the RTL already did, and the cache document says so.
     - Cache unit test ``block_numbers``.
   * - The lookup budget was stated against 41 clocks, and overlapping
       candidate regions were not shown to reach the worst case of 26
       steps. Eight candidates 3 half-pels apart that start on an odd
       half-tile row take 3 steps each.
     - low
     - The cache document states the 39.5-clock budget, that the zero
       vector is one of the candidates, that overlapping regions reach the
       35-clock worst case, and the clocks a missing region adds.
     - Cache unit test ``full_load`` reports the lookup clocks per block.
   * - The cache document still described comparing every set, and its
       list of the sets read in a clock left out the re-read of a stalled
       step.
     - low
     - The text and the cell figures are updated.
     - None (documentation).
   * - In the reference tile layout with 256-byte plane slots, two tiles of
       one plane are 512 bytes apart with 64 unused bytes and the other
       plane between them, so a run of adjacent tiles cannot be one burst
       without fetching bytes that no footprint holds.
     - high
     - The planes of eight tile columns are packed in each 4 KiB page of a
       tile row, luma from byte 0 and chroma from byte 2048.
     - Cache unit tests ``m3`` and ``m5`` (runs of whole tiles, data of
       every line compared) and every top-level test, which compares the
       memory image with the model.
   * - One MSHR per line caps the fill rate whatever the burst length. A
       line is held for about 140 clocks, so 24 entries carry 0.171 lines a
       clock, 1.69 frame sizes, and 2.5 frame sizes would need 35.5.
     - high
     - An MSHR per read (MAX_OUTSTANDING_READS of them) and a separate pool
       of 3 x MAX_OUTSTANDING_READS fill lines, at most 64. The default
       build then sustains at least 3.7 frame sizes.
     - Cache unit test ``full_load`` (clocks per block and fill beats per
       clock) and ``m5`` (every fill line in use).
   * - With reads closed 4 clocks after the last join, each new tile column
       of a pan arrives one block time after the last and is read alone. On
       a (0, +24) pan the new lines are a lower and an upper half of two
       tile rows, so every read is 3 beats, a ceiling of about 1.63 frame
       sizes.
     - medium
     - An open luma read waits up to 8 clocks for a join and 32 in all, so
       it takes the rest of its block's lookups while the first line still
       lands in time. A wait for the next block's column (about 40 clocks)
       does not fit beside the 128-clock latency, so those columns and lines
       split across tile rows stay short reads. A page order with the lower
       halves after the upper halves was not evaluated.
     - Cache unit test ``full_load`` (lines per fill reported). The
       top-level traffic tests report reads and the input held off.
   * - An open read waits for an empty request queue, so luma reads closed
       later overtake a chroma read and delay the MC fetch by about 120
       clocks in row 0.
     - medium
     - The close limits count clocks only and do not depend on the queue,
       which keeps the issue order.
     - Cache unit test ``full_load`` and the top-level ``throughput`` test.
   * - The message model reads every looked-up line, so a rotation that does
       not wait for outstanding fills passes it, although a block can retire
       without reading a refinement offset's line.
     - medium
     - Blocks in the model may retire with unread lines. Rotating without
       the wait now fails the model.
     - ``make model-tsh_cache_msg`` and the cache unit test ``rotation``.
   * - A read is defined as errored when it touches a tile plane with an
       errored byte, but the cache marks half-tile lines. SLVERR on the
       lower half and a read of the upper half alone is filtered by the
       cache and passed by the model.
     - medium
     - The specification defines the errored read on half-tile planes of
       96 bytes, and the model follows it.
     - Top-level ``read_error`` tests and the cache unit test
       ``error_table``.

Search and statistics rules
---------------------------

Four later changes to the search and statistics rules come from failing
cases seen in the top-level runs. They were written into the specification
before the RTL was changed, and have not had a review by readers outside
the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A vertical pan of 24 lines from reset. The restarted frame writes
       zero vectors and the next frame, which has no peaks, finds vectors
       near zero. The third frame takes them as temporal candidates and
       pins the zero-vector band beside the pan band, so the three-frame
       run reads 1.54 to 1.77 frame sizes.
     - high
     - A frame has temporal candidates only when the two frames before it
       were both searched, and a frame without them reads no previous
       vector field.
     - ``traffic`` seeds 50 to 58 against 1.35 and 2.5 frame sizes.
   * - A static flat scene at sigma 32. A half-pixel vector lowers the SAD
       of pure noise by more than LAMBDA 255 costs, so the final vector is
       not zero, no block counts as still and the histogram is empty. The
       windows of pure noise fail the zero test at random, so ZERO_SAD is
       often not even evaluated.
     - high
     - A block is still when ZERO_SAD was evaluated and is at most SAD
       + 5σ, and a window whose first peak is below 8,192 admits the
       zero-vector fallback. A limit of 4,096 left half the windows of pure
       noise without the zero candidate, because their first peaks reach
       5,900.
     - ``hist_sigma`` seeds 73 to 78 at sigma 16, 32 and 48 on static flat
       and textured scenes, HIST against the model and the sigma from its
       spread.
   * - A scene cut in frame *N*. Frame *N* + 1 is restarted, but it still
       reads the previous vector rows, asks for its peaks and requests a
       cache rotation. A vector read error in it sets AUX_READ in the
       design and not in the model.
     - medium
     - The matcher reads the restart mark at the first block of a searched
       frame, after the reference of the frame before it is written and
       before any vector read or peak request, and a marked frame reads
       nothing and does not rotate the cache.
     - ``cut_errors`` seed 72, with a cut, a vector read error in the
       restarted frame and SLVERR on a reference read in the frame after
       it.
   * - Ten searched frames of 128-pixel lines. A block row has eight
       blocks, and the first block of a row waits for the final record of
       the second block above, so the row above's search latency is not
       hidden and the matcher needs about 56 clocks per block against
       39.5. The line buffer's lag grows by about 180 clocks a row.
     - medium
     - The specification states the narrowest width and the blanking at
       which the rate is sustained (640 pixels at the 1080p480 ratio in the
       default build) and that narrower frames hold the input off without
       loss or error. A build of 640-pixel lines is held off for a few
       hundred clocks at that width, which is listed as a known issue.
     - ``narrow`` seeds 70, 71 and 79, ten searched frames at 640 pixels
       with the input never held off, and runs below it with every pixel
       checked and no ERROR bit.

Correlation flow control
------------------------

The change that bounds the correlation's backlog and holds the input off
before its event queue can fill was reviewed in the same way, and every row
below but the last was fixed in the specification before its RTL was
written. The last row was found by a top-level test of the first RTL. The
covering runs are those of the ingress and correlation checkers in the
top-level tests named.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1920 × 128 or 128 × 128 frames back to back. With one window row a
       frame, three owed events allow frame *k* to write its decimated luma
       into the DEC slot of frame *k* − 2, whose windows the correlation has
       not read yet.
     - high
     - A row event retires when the DEC reads of its last window end, the
       ingress keeps the owed events of each DEC slot apart, and a start of
       frame waits while the slot it will write owes an event.
     - ``back_to_back`` seeds 401 and 402, ``narrow`` seed 79 and
       ``short_frames``, with the slot assertion of the ingress checker
   * - 128 × 128 frames back to back with SPEC writes stalled for 2,000
       clocks. The fit of frame *N* ends first, the next frame's only job is
       dispatched and its SPEC load reads the window that frame *N* is still
       writing.
     - high
     - The change of frame also waits for an empty write-out queue and for
       every SPEC write response.
     - Frame change assertion of the correlation checker in ``narrow`` seed
       79, ``back_to_back`` and ``write_stall``
   * - Waiting for every fit at each change of frame drains the engine, so
       one-window frames take about 1,200 clocks more than the stated
       engine rate.
     - medium
     - The wait is narrowed to what each hazard needs, the frame two back
       for the bank and a one-job frame before for the marks, and the rate
       of one-window frames is stated as below the engine rate.
     - ``narrow`` seeds 70, 71 and 79
   * - A frame cut in mid window row. When its ``frame_end`` event leaves
       the queue was open to three readings with different retire times.
     - medium
     - It leaves in the clock in which it reaches the head when its frame
       has a dispatched job, and a row of Requests that meet says so.
     - ``truncated_long``
   * - Frame *N* + 1 with EN clear between two frames with EN set. The
       bank that frame *N* + 2 takes was given three ways.
     - medium
     - Bank and parity flip once for every frame the scheduler starts,
       whatever the tag.
     - ``en_clear``
   * - A one-window row event and the ``frame_end`` of its frame leaving
       in one clock would give one retire for two events, and the count
       would stay high until the input stopped for good.
     - low
     - Events retire in order, at most one a clock, and the checker
       compares the events taken less those retired with the events still
       held.
     - Event assertions of the correlation checker in every top-level test
   * - The bound of four owed events rested on a premise about 32 beats
       that was not tied to the format.
     - low
     - The argument is made over the last four beats emitted, with every
       line at least 32 beats (WIDTH of 128 or more).
     - Owed-event assertions of the ingress checker
   * - The release point, the engine time per window and the lag behind the
       input were given differently in different places.
     - low
     - One release point (the end of the last DEC reads), one range of
       4,387 to 4,472 clocks a window, and a lag of four window rows and
       three windows.
     - None needed
   * - A 128 × 128 frame, then frames cut at 40 and 60 lines without
       blanking. The end of the first cut frame waits at its change of frame
       for the window before it, and the start of the next frame of its slot
       was held for that end, 1,431 clocks.
     - medium
     - Window rows are counted for each slot and frame ends on their own.
       Only a window row of its slot holds a start.
     - ``truncated_long``

Half-pel correction
-------------------

The correction of the luma prediction in half-pel blocks was reviewed from
its written rule and the requirements alone, by a reader who had no part in
it. The rule was changed for the first two rows before the RTL was tested,
and the others were settled in its text.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The first rule took the gain from *s* − \|\ *ŝ*\|, which is zero
       wherever the error has one sign over the window. A bright line moving
       against a half-pel pan (*cur* − *M* = 3,000 codes) then got
       *k* = K_MIN and kept 1,312 codes of error, and its chroma took the
       background's colour, where the unchanged rule passes *cur*.
     - high
     - The gain is the unchanged gain from *s*, so a large error still
       drives *k* to K_MAX.
     - ``band_pan`` and ``objects`` bit-exact with the model, and
       ``tracked_player`` 85, an object moving by (+3, +1) pixels a frame
       against a (2.5, 1.5) pixel pan. Its object gains 5.79 dB and its
       background 5.62 dB with every vector right, a known failure
   * - The correction passes the smoothed noise of *cur* into the
       prediction, so a flat static picture whose blocks take half-pel
       vectors gained 6.6 dB instead of 12.6 dB.
     - high
     - *ŝ* is cored by half of σ before the limit. In the prototype of the
       rule the flat picture gains 10.8 dB, 1.8 dB less than without the
       correction, which is the remaining cost.
     - ``flat_still`` 89, a still flat picture at sigma 32, gains
       10.72 dB with 83.2% of its blocks corrected. It is a known failure,
       because only 19.9% of its vectors lie within half a pixel of zero,
       where flat content leaves the vector free
   * - At K_MAX = 0 the correction still moves the luma towards *cur*, so
       STRENGTH no longer bounds the output.
     - medium
     - None in the logic. The interface specification states that STRENGTH
       bounds *k* only.
     - ``strength_pan`` 86 to 88, K_MIN, K_MAX and CHROMA_GAIN at the ends
       of their fields on a half-pel pan. At K_MIN = K_MAX = 0 the pan
       still gains 3.72 dB, and at a gain of 128 no sample changes
   * - With the first rule the lower luma gain also lowered the chroma gain,
       while the chroma prediction is not corrected.
     - medium
     - Fixed with the first row, because *k* and *k*\ :sub:`c` are the
       unchanged ones.
     - ``band_pan`` bit-exact with the model
   * - The storage of *ŝ* in the prediction ring was not budgeted.
     - low
     - The ring holds 12 rows of one block in flip-flops, so *ŝ* adds 2,496
       flip-flops and no SRAM, whatever MAX_LINE_WIDTH is.
     - None needed
   * - The rule did not say which level ρ takes, nor which value the other
       users of the prediction take.
     - low
     - ρ and *τ* are taken at the level of *cur*, and every use other than
       the luma blend takes *M*.
     - None needed

Zero candidate of blocks at rest
--------------------------------

The rule that gives a block at rest the zero vector as a candidate was
reviewed from its written text, the requirements and the plan, by a reader
who had no part in it and did not see the RTL. The first row is the case
that started the change, and the last comes from the RTL design. The rule
was changed for the rows in between before the RTL was tested, except
where a row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A 96 × 64 textured object standing still at the centre of 512 × 256,
       with the background panned by (4, 2) pixels a frame. Every window of
       the object has a first peak of 14,700 to 19,100 and fails the zero
       test, and the second searched frame has no temporal candidates, so
       35 object blocks have no zero candidate. They take the pan vector
       and walk back by about two half pixels a frame, and two never reach
       zero.
     - high
     - A block at rest, decided from its record in the previous vector
       field, has the zero vector as a candidate whatever its window
       admits.
     - ``tracked_player`` seeds 83 and 84, ``static_pan`` seed 90 and the
       cover ``tsh_matcher_chk.c_rest_zero``
   * - The first rule put every block of a frame without temporal
       candidates at rest. On a (+24, −24) pixel pan of 1920 × 256 the
       second searched frame then pins the zero-vector band three tile rows
       from the pan band, and the two searched frames read 1.480 frame
       sizes against 1.35 (1.152 before).
     - high
     - In that frame rest is decided from the records of the frame before,
       which searched without peaks, and a record must also have a
       confidence of at least 128. Every frame with peaks therefore reads
       the previous vector field, with its AUX_READ rule.
     - ``traffic`` seeds 50 to 58. The figure of the first rule was
       measured once on a build of it (``traffic`` seed 57, 256 lines) and
       is not kept
   * - A candidate at a difference of (±2, ±2) from an earlier kept one was
       dropped, although the refinement around a vector cannot reach those
       four points. On a (1, −1) pixel pan the zero test passes, the zero
       vector drops the peak and the temporal candidate at (2, −2), and
       the blocks end at (2, −1) or (1, −2), a half-pel prediction for an
       integer motion, in every frame.
     - medium
     - The merge keeps a later candidate at a difference of (±2, ±2).
     - ``pan`` seed 91, a (1, −1) pixel pan of 512 × 256
   * - A static object in a frame with temporal candidates whose records
       were read with an error, or carry ERROR from a read error of the
       frame before. The blocks have no temporal candidate and no zero
       vector, end near the pan with low confidence and write the pan
       vector, so the object stays unfiltered until the next restart.
     - medium
     - A block whose record is not usable is at rest.
     - None. No test injects an error on the vector field under a static
       object
   * - The term still was also the statistics unit's term for its
       histogram test, with another meaning.
     - low
     - The new term is at rest.
     - None needed
   * - ZERO_SAD was defined for a block whose zero vector is a candidate,
       which left open the case of a neighbour's first peak at exactly
       (0, 0).
     - low
     - ZERO_SAD is taken when any kept candidate or the final vector is the
       zero vector, as the RTL and the model did before.
     - Every top-level test against the model
   * - A flat static block whose search moves to (3, ±1) by noise is not at
       rest in the next frame, so it loses the zero vector and ZERO_SAD and
       leaves the histogram.
     - low
     - None. The bound stays at two half pixels, because a bound of three
       would also put 1.5-pixel motion at rest.
     - None
   * - A confidence bit per record makes a store entry 18 bits and the
       store 4,320 bits in the default build, above the 4,096 bits that the
       RAM wrapper keeps in flip-flops, so it would become a macro.
     - low
     - The vertical component is stored clamped in 7 bits, which keeps the
       entry at 17 bits and the store at 4,080 bits.
     - ``make lint`` on every build

Half-pel confidence
-------------------

The rule that judges a half-pel match against the texture the search
measured was reviewed from its written text, the requirements and the plan,
by a reader who had no part in it and did not see the RTL, and the reference
model was written from the same text. The first row is the case that
started the change. The rule was changed for the rows after it before the
RTL was tested.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A textured pan of (3.5, 0.5) pixels a frame at sigma 32, its
       half-pixel frames made by 2 × 2 averaging of a texture on a grid of
       twice the resolution. The bilinear prediction leaves an
       interpolation error above the noise, so every right half-pel match
       is low. Each frame with peaks is declared a scene cut, the next is
       restarted, and the output gains −0.03 dB with no vector of the last
       frame right.
     - high
     - The excess of a half-pel block is min(*x*, 4 max(0, *x* − (9\ *y* >>
       4))), with *y* the excess of the SAD at a reference vector next to
       the final vector. No cut is declared, every vector is right and the
       gain is +0.12 to +0.17 dB on four motions, which the known bilinear
       attenuation still keeps below 6 dB.
     - ``halfpel_pan``, and reference-model runs of the four motions at
       three seeds
   * - A filter gain taken from the new confidence filters the
       interpolation error into the output, and the same pan then loses
       0.2 dB against its input.
     - high
     - The filter gain takes the gain confidence, which is the old
       formula, so a FILTER block is filtered exactly as before.
     - ``halfpel_pan``, ``band_pan`` and ``filter_pan`` against the model
   * - The first rule took the reference at *c*. In a frame that searches
       without peaks, a smooth texture panned by (3.5, 0.5) pixels sends
       the search from the zero vector down a long cost slope to a wrong
       half-pel vector far below the SAD at *c*. The wrong vector is rated
       confident, becomes FILTER and can put its block at rest in the next
       frame (190 and 223 of 256 blocks on two band-limited textures).
     - medium
     - The reference vector is the best vector after the integer steps
       when a half step moved it, and the vector of max(*K*, min(*L*, *R*,
       *U*, *D*)) only otherwise. The same frames now rate 4 and 7 of 256
       wrong vectors confident.
     - Reference-model runs of ``band_pan`` textures 71 and 72 panned by
       (3.5, 0.5) pixels. No top-level test counts the blocks at rest
   * - The first rule took the reference as a cost, which carries the
       LAMBDA term that *x* leaves out. At LAMBDA 255 a cut between
       independent textures rated 88 to 119 of 256 blocks low, so no cut
       was declared at CUT_FRAC 128, and the cut of ``scene_cut`` 44
       (CUT_FRAC 255) was lost.
     - medium
     - The reference is the SAD at the reference vector.
     - ``scene_cut`` 13 and 44 at the reset LAMBDA, and reference-model
       runs of both at LAMBDA 255
   * - A cut at CUT_FRAC 255 needs every block but one to be low, so any
       block that the half-pel rule lifts at a real cut loses it.
     - low
     - None. The old rule already loses such a cut on some sequences
       (``scene_cut`` at seed 14 in a reference-model run), and the rule
       lifts a block only where its final vector removed most of the
       excess of its neighbour.
     - ``scene_cut`` 44
   * - The tracker pan still misses the 6 dB noise target, and the
       documents of the rule did not say so.
     - medium
     - The pan is a top-level test, listed as a known failure with its
       figure.
     - ``halfpel_pan``
   * - The table of the decision stage put the add of *E* and the two
       subtracts in one step against its own rule, and gave 11 clocks for
       steps that counted 10.
     - low
     - The table shows the add of *E* ahead of the subtracts in the first
       step, as the RTL has it, and the stage takes 11 clocks.
     - None needed
   * - The microarchitecture's search interface did not list the new
       result field.
     - low
     - It lists ``rsp_reference``.
     - None needed

Writer frame ends
-----------------

The late close of a row that a short frame left open, and the frame scanner
that gives FRAME_DONE apart from the row-job ring, were reviewed from the
writer document, the interface specification and the requirements by a
reader who had no part in them and did not see the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The writer's State table gave the new ``last_slot`` and
       ``frame_slot`` 5 bits, like the older slot registers, for a ring of 80
       slots. A frame scanner built from it reads slot 0 at line 32 and
       closes the frame at line 31, and a 5-bit ``last_slot`` watches the
       wrong line for the mark of a short frame whose last line sits in slot
       67, which deadlocks at the next layout change.
     - high
     - Every slot register of the writer is ``lb_slot_t``, 7 bits
       (``LB_SLOT_BITS``), and the table gives that width.
     - Every top-level test with frames taller than 32 lines, the frame order
       assertions of ``tsh_writer_chk``, and ``short_relayout`` 120 to 125
       and 127
   * - The frame done assertion allowed one clock after the end of a short
       frame is known, but the frame scanner closes it in the clock after
       the next frame's line 0 is written and ``frame_done`` follows two
       clocks later. The row also left open whether a late ``eof`` mark
       counts as the known end.
     - medium
     - The checker takes a frame end from the meta of a line in the clock in
       which ``written`` counts it, when no late mark can be present, and
       allows ``frame_done`` up to two clocks after the later of the last
       beat and that clock.
     - ``a_frame_done_prompt`` in ``short_frames``, ``short_relayout`` and
       ``done_latency``
   * - A frame of 9 lines filtered while the output holds off the last line
       of the frame before it publishes CONFIDENCE, PEAK_LATE and HIST
       before that frame's FRAME_DONE, so a read at FRAME_DONE returns the
       later frame's values.
     - low
     - None in the RTL, because a held copy per frame would be needed. The
       writer document and the interface specification (Shadow registers
       and commit) state that these registers can hold a later frame's
       values at FRAME_DONE, and when.
     - None
   * - STATUS OUT_FRAME stays set after the last beat of a frame that the
       input ended early, until the next frame's line 0 is written, while
       the interface specification gives it only up to the frame's last
       beat.
     - low
     - None in the RTL, because the frame's end is not known at that beat.
       The writer document and the interface specification's exception
       for short frames state it.
     - None

FALLBACK gain
-------------

The gate of the FALLBACK gain by the gain confidences of its two
predictions was reviewed twice from its written text, the requirements and
the plan, each time by a reader who had no part in it and did not see the
RTL. The reference model was written from the same text. The first review
took the rule that gated every FALLBACK block, and the second the amended
rule that gates only the blocks of a window without a valid peak or
without a passed zero test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The first frame after a restart on a detailed textured half-pel pan
       is searched without peaks, so every block is FALLBACK, and its
       output is 0.02 to 0.03 dB noisier than its input, because a
       misregistered prediction of the texture is blended in at K_MIN
       wherever its smoothed error is below one sigma.
     - high
     - Each side of a gated FALLBACK block is raised by the gain confidence
       at its own vector, *q* for *M* and the new zero gain confidence
       *q*\ :sub:`0` for *Z*. The frame now leaves at 0.00 dB against its
       input.
     - ``halfpel_pan`` 130 to 133, whose floor check covers every frame
   * - Gating every FALLBACK block turns the occlusion fallback into nearly
       a PASS. A FALLBACK block has *q* below 128 and, because its final
       cost is at most the cost at zero, *q*\ :sub:`0` of at most 145, so
       every pixel has *k* of 64 or more. A still textured background
       beside a receding object fell from 6.93 dB to 0.03 dB in one frame
       of the reviewer's model.
     - high
     - The blocks of a window that has a valid peak and passes the zero
       test keep the plain gains. Only the other FALLBACK blocks are gated.
     - ``occlusion`` 140, whose FALLBACK blocks at the edge of a receding
       object in a zero-test window keep their gain
   * - The zero test also passes where the first entry lies at or next to
       the zero vector, as on pans below about 2 pixels a frame, and at
       PEAK_FRAC 0 in every window with a valid peak, so the reason first
       given for leaving such windows ungated, that their content is at
       rest, was false. In the reviewer's model the later frames of the
       restarted half-pel pan stay 0.12 to 0.16 dB below their input.
     - high
     - The specification gives the true reason and states where the test
       passes. A gate per 8 × 4 quadrant at the zero and final vectors,
       which both reviewers prefer, would cover these blocks. It needs
       quadrant sums from the SAD datapath and is not built, and the case
       stands among the weaknesses of the release notes.
     - ``halfpel_pan`` 130 to 133 show no frame below its input. No test
       builds a slow pan whose FALLBACK blocks take a misregistered *Z*
   * - A checker that takes the Z or M side from the RTL's own carried
       choice, or the confidences from the descriptor, cannot catch a
       swapped multiplexer, a choice taken one stage early or *q*\ :sub:`0`
       filled from *q*, because *q* = *q*\ :sub:`0` = 0 in every block of
       the restart frame.
     - medium
     - The filter checker makes its own Z or M choice from *s*\ :sub:`0`
       < *s* and computes the gain of that side, and a second assertion
       compares the descriptor's confidences with its job's record. Five
       cover points mark gated and ungated blocks, *q* ≠ *q*\ :sub:`0` and
       0 < *q*\ :sub:`0` < 255.
     - ``tsh_filter_chk`` in every top-level run, the cover points in
       ``occlusion`` 140
   * - The plan counted ZERO_SAD as known only for a kept zero candidate,
       where the specification also counts a final vector of zero, and its
       checker conditions read "and" where "or" was meant.
     - low
     - ZERO_SAD is known when the zero vector is a kept candidate or the
       final vector. *q*\ :sub:`0` of a block without it is 0, and the
       matcher checker's orderings against *q* hold only where it is known.
     - ``tsh_matcher_chk`` in every top-level run
   * - The choice of *Z* or *M* follows the errors alone, so a pixel can
       take the side with the higher gain.
     - low
     - None in the rule. The specification states that the choice is
       deliberate.
     - None
   * - The specification named the first peak where the window's first
       entry was meant, left the frame after a DEC or SPEC error out of the
       windows without a valid peak, and did not say which PEAK_FRAC the
       zero test takes.
     - low
     - The text names the first entry, lists those frames and says that the
       gate reads the same answer of its own window as the admission.
     - None

Candidate merge
---------------

The rule that drops only a candidate equal to an earlier kept one was
reviewed from its written text and the requirements by a reader who had no
part in it and did not see the RTL. The reference model was written from the
same text. The first row is the case that started the change.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A textured pan of (−1.5, −1.5) pixels a frame at sigma 32. Both
       windows pass the zero test, so the zero vector is the first
       candidate, and the first peak, about (−2, −1), lies within 2 of it
       and is dropped. From (0, 0) an integer step moves one component by 2
       and a half step by 1, so no final vector lies within half a pixel of
       (−3, −3). Frames 2, 5 and 8 are cut and no vector of the last frame
       is right.
     - high
     - A candidate is dropped only when it equals an earlier kept one. In
       reference-model runs of 40 motions on 100 textures every run reaches
       the motion by its last frame.
     - ``halfpel_vectors`` at (−3, −3), the model self-test case of the
       merge, and ``pan`` raster 32 at (−3, −3) on 512 × 256
   * - More candidates are kept on slow pans (about 5.5 a block against 3.2
       in the review's count), each with its own luma lookup.
     - medium
     - None needed. The worst case stays 8 candidates, 14 evaluations and 9
       lookups. The lookups of the range-limit objects take 31.8 clocks a
       block against 31.3 before, of the 39.5 a block gets.
     - ``throughput`` 1 and ``traffic`` 59 with ``+PERF``
   * - The half step from *b* = *c* ± 2 steps back towards *c* on every
       strictly convex cost curve, because *K* − *R* is then below
       *L* − *K*. With the motion 2 pixels from *c* the final vector stays a
       pixel off. This predates the change and limits it where the best
       candidate is more than 2 half pixels off in an axis.
     - medium
     - None in this change. A test at the vertex of the parabola through
       *L*, *K* and *R* is proposed and listed as a weakness.
     - None
   * - A peak off the motion by (±2, ±2) ends at the edge of half a pixel,
       because an integer step moves one axis only, and about 5% of such
       blocks end a pixel off under noise.
     - low
     - None. The next frame's temporal candidate lies within reach.
     - ``halfpel_vectors``
   * - The text called a candidate at (2, 1) next to the zero vector.
     - low
     - It says near.
     - None needed

Half-pel confidence against the integer steps
---------------------------------------------

The rule that also judges a half-pel match against the largest SAD of the
integer steps was reviewed twice from its written text and the
requirements, each time by a reader who had no part in it and did not see the
RTL. The reference model was written from the same text. The first review
took the rule that used that SAD alone with the factor 7/16, and the second
the amended rule that takes the smaller of the two excesses for blocks given
a valid peak. The figures of the model runs are of 256 × 128 frames of the
half-pel construction of ``halfpel_pan``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A textured pan of (−2.5, 1.5) pixels a frame at sigma 32. In the first
       frame with peaks the best candidate lies a pixel off the motion in
       both axes, the refinement ends half a pixel from it and *F* only half
       a pixel further, so *x* is 0.57 to 0.82 of *y*. 134 to 174 blocks
       with every vector right are low and a scene cut is declared.
     - high
     - The excess is also limited by 4 max(0, *x* − ((6 *g*) >> 4)), with
       *g* from the largest SAD of the integer steps. The same frames have 43
       to 57 low blocks, and 32 motions on 10 textures at most 64.
     - ``halfpel_vectors`` at (−5, 3), and reference-model runs
   * - With that SAD alone, the steady state of a once-smoothed texture
       (*c* at the motion, every step a pixel off) rated most right matches
       low in the review's own model, where the old rule did not.
     - high
     - The smaller of the two excesses is taken, so no block is rated lower
       than under the old rule. The model's once-smoothed runs cut 2 of 40
       pans in their first frame with peaks, against 10 under the old rule.
     - Reference-model runs of four motions on 10 textures
   * - With that SAD alone, a wrong vector reached down a cost slope in a
       frame that searches without peaks was rated confident (4,370 of 7,680
       blocks of 30 band textures panned by (3.5, 0.5) pixels, against 195).
     - medium
     - The largest step SAD counts only for a block given a valid peak. The
       same blocks give 195 again.
     - Reference-model runs of ``band_pan`` textures
   * - With the factor 7/16 the cut of ``scene_cut`` 44 at CUT_FRAC 255 came
       only at the last block, and 5 of 12 textures lost their cut there.
     - medium
     - The factor is 6/16. ``scene_cut`` 44 keeps its cut, and 11 of 12
       textures keep theirs against 12 under the old rule. The lost cut has
       254 low blocks and is listed.
     - ``scene_cut`` 44 and reference-model runs of 12 textures
   * - The text claimed that a step always lies a pixel from the motion,
       which fails where *c* lies at a corner of the vector range.
     - low
     - The text no longer claims it.
     - None needed
   * - At 6/16 the motivating case still rates most blocks low on textures of
       other contrast in the second review's own model (a twice-smoothed
       texture of standard deviation 400 codes, 94% to 98% low against
       100% under the old rule).
     - high
     - None. A factor of 7 or 8 loses the cut of ``scene_cut`` 44 at
       CUT_FRAC 255. Listed as a weakness with the margin.
     - None
   * - Texture with detail at the half-pixel scale is rated low at the right
       vector under every rule.
     - medium
     - None, not a regression. Listed.
     - None
   * - The reference-vector term rates a wrong vector confident where the
       current block is smoother than the reference, as the old rule did.
     - low
     - None, not a regression. Listed.
     - None

Half-pel confidence against the block's detail
----------------------------------------------

The detail term was reviewed from its written text and the requirements by
a reader who had no part in it and did not see the RTL or the model, with a
model of the textures and SADs of its own. The rule it read weighed the
detail at 7/16. The figures of the reference-model runs are of 256 × 128
frames of the grid construction of ``texture_pan`` over 24 pans and several
seeds of each texture.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A cut between two independent textures with detail at the half-pixel
       scale and of the same contrast (scale 0.32 to 0.67) is often not
       declared, 53 to 151 low blocks in the review's model, where the rule
       before declared it. An unrelated half-pel prediction of such a texture
       has *x* at 0.27 to 0.43 of *d*, and 40% to 60% of such blocks pass
       the gate.
     - high
     - The factor is 13/32. In the reference-model runs 269 of 276
       detectable cuts are declared (266 at 7/16), with the lowest declared
       cut frame at 145 low blocks. The cuts at scales 0.23 to 0.32 and
       between two textures at 0.67 stay undeclared (62 to 113 low blocks),
       because right and unrelated blocks there share the same ratio. A
       factor of 12/32 cuts one pan (128 low blocks) and 11/32 cuts 11.
       Listed, and the text says so.
     - ``texture_cut`` lines and reference-model runs
   * - A block a pixel or more off the motion is rated confident when its
       surface shows a minimum, 143 of 256 such blocks of the grid texture
       and nearly all of such blocks on detailed textures in the review's
       model. Such a block is FILTER rather than FALLBACK.
     - medium
     - The factor 13/32 reduces them little. On the reference model the
       grid and twice-smoothed textures end fewer than 10 blocks off the
       motion in all frames with peaks, and a two-motion scene of the grid
       texture has 2 confident wrong blocks on the object (14 at 7/16). On
       detailed textures the confident wrong blocks stay, about 60% of them
       in the first frame with peaks. The filter gain takes the gain
       confidence and is not raised by them. Listed, and the text says so.
     - Reference-model runs
   * - Cuts of low contrast, to a flat picture from a texture of scale 0.32
       to 0.5 or between two textures at 0.23, are not declared under either
       rule, because *x* stays below the 4,096 at which CONF_GAIN 32 gives
       low confidence.
     - low
     - None, not a regression. Listed.
     - None
   * - The count (CUT_FRAC × *B*) >> 8 is 0 for frames of fewer than
       256 / CUT_FRAC blocks, so every frame with peaks is cut.
     - low
     - None in this change. Listed.
     - None
   * - At CUT_FRAC above 220 some cuts between once-smoothed textures of
       scale 1.0 are lost (220 low blocks, 256 before).
     - low
     - None. Listed.
     - Reference-model runs
