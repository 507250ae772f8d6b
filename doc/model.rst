Reference model
===============

The reference model is a transaction-level C model of the whole block,
written from the Topshell-TNR interface specification without reference to
the RTL. It takes the accepted input beats and the completed APB writes in
the order in which the block sees them, and it produces the expected
``m_axis`` beats, the memory image that the block must leave in DDR and the
expected register values. It models the pixel path, the motion estimation
and filter, the correlation path and the statistics. The testbench calls it over DPI and compares the
block against it. Where the two disagree, the specification decides which
one is fixed.

The model is plain C99 in ``dv/model``. Every ``.c`` file directly in that
folder is compiled as C and linked into the testbench, and the code is also
valid C++. The only outside header is ``svdpi.h`` from the Verilator
include path. A 1920 x 1080 frame that is searched takes about a second.

Stages
------

Each stage of the block is one function that works on a line or a block row
of the frame at the input. The frame context is taken at commit and carries
the committed registers and the resolved addresses, as in ``frame_ctx_t``.
Its ``process`` field says how the frame is handled: ``TSH_PROCESS_UNCHANGED``
for EN clear, ``TSH_PROCESS_RESTART`` for a restarted frame and
``TSH_PROCESS_SEARCH`` for a frame that is searched, with BYPASS set or
clear. The restart rule alone decides the RESTARTED bit.

.. list-table::
   :header-rows: 1

   * - Stage
     - Function
     - Behaviour
   * - Ingress
     - ``tsh_frame_beat``
     - Length checks, padding of short lines, cut of long lines, frame
       start and end, input ERROR bits
   * - Decimation
     - ``decimate_line``
     - Box sums of 4 × 4 luma samples, written per decimated row of every
       whole window
   * - Reference
     - ``tsh_motion_begin_frame``
     - At the commit of a searched frame, the reference tiles at the read
       base are read from the memory image, and every tile plane is marked
       when it touches a read error range
   * - Correlation
     - ``tsh_peaks_window_row``
     - When the last decimated row of a window row is in the image, each
       window's samples are read from the DEC slot and its previous spectrum
       from the SPEC read slot, ``tsh_corr_window`` transforms and
       correlates them, and the stored spectrum is written to the SPEC slot.
       The window's peak entry and zero test go into the peak table of the
       frame, together with its DEC and SPEC read errors and SPEC write error.
   * - Peaks
     - ``tsh_peaks_block``
     - The entries that a block gets for its own window and its two nearest
       windows, from the table that the frame before it filled, after the
       late-window rule has been applied to the readiness of each answer
   * - Candidate matcher
     - ``match_block_row``
     - The rows of previous vector records that the block row reads, when
       the frame has temporal candidates, with AUX_READ for every errored
       beat. Current luma and mean, the clamped candidate list without
       repeated vectors, predictor, search with the SAD at the reference
       vector (*F*) and the largest SAD of its integer steps (*G*),
       confidence and gain confidence, mode, and the reads of every block
       with their errors. Where the final vector is half-pel the confidence
       takes the half-pel excess against *F*, and also against *G* when the
       block was given a window entry with a valid peak. The gain
       confidence, the zero gain confidence and whether the own window gates
       the FALLBACK gain are kept for the filter.
   * - MC fetch and recursive filter
     - ``filter_block_row``
     - Predictions *M* with seams and *Z*, errors with their neighbours and
       frame edges, smoothing, ρ, *t*, *k*, gating by the gain confidence,
       fallback, with *Z* gated by the zero gain confidence and *M* by the
       gain confidence where the window gates it, the correction of half-pel
       blocks, chroma gain and output.
       PASS blocks and frames with BYPASS set leave unchanged.
   * - Statistics
     - ``tsh_stats_block``, ``tsh_stats_end_frame``
     - Activity, flat and still blocks, histogram, confidence statistics,
       scene-cut count and declaration per block, and publication of HIST,
       CONFIDENCE and PEAK_LATE at the end of the frame
   * - Writer
     - ``write_line``, ``write_block_row``
     - Output beats per line, then tiles and vector records per complete
       block row
   * - Control
     - ``tsh_regs_write``, ``tsh_regs_commit``
     - Shadow registers, base pairs, restart rule, buffer rotation and
       slot parity, status and interrupt bits

A restarted frame passes through and writes zero records. A frame is
restarted by the commit rule or, when a scene cut was declared in the frame
before it, when it is searched. The model knows of the cut when it commits
the next frame, so both kinds are restarted at the commit
(``TSH_PROCESS_RESTART``), and ``cut_restart`` in the context marks the
second kind, whose correlation still reads the previous spectra. A restarted
frame reads no reference, no vector record and no peak. The context's
``temporal`` field is set when the two frames before a searched frame were
both searched, and only then are previous records read. A searched frame holds the lines of two
block rows. Block row *m* is matched and filtered when
line 8\ *m* + 8 is complete, or when the frame ends after line 8\ *m* + 7, and
its eight output lines, its tiles and its records follow at once. The lines
of a partial last block row leave unchanged when the frame ends.

The arithmetic of each rule is a small function declared in
``tsh_model_motion.h`` (for example ``tsh_predict_luma``, ``tsh_search``,
``tsh_gather_errors`` and ``tsh_blend``), so the self-test can check the
rules one at a time. The correlation arithmetic is in
``tsh_model_fft.c`` and ``tsh_model_corr.c``, whose entry point
``tsh_corr_window`` is declared in ``tsh_model_corr.h``. ``tsh_model_peaks.c``
calls it for every window and holds the peak tables, and
``tsh_model_stats.c`` holds the statistics and their publications.

Two peak tables are kept. The frame at the input fills one with the peaks
of the pair it forms with the frame before it, and searches with the other,
which that frame filled. A window's entry holds no valid peak when the frame
that filled it was restarted, when its DEC read or its SPEC read returned an
error, or when the spectrum it was correlated with is marked. A spectrum is
marked when its window's DEC read returned an error or its SPEC write was
refused.

The fixed-point types follow the widths of the specification.

.. list-table::
   :header-rows: 1

   * - Type
     - Holds
   * - ``tsh_sample_t``
     - A 12-bit luma or chroma code
   * - ``tsh_dec_sample_t``
     - A 16-bit decimated sample
   * - ``tsh_mv_t``
     - One vector component in half pixels
   * - ``tsh_vec_record_t``
     - A 32-bit vector field record
   * - ``tsh_addr_t``
     - A 40-bit byte address, held in 64 bits

Calling interface
-----------------

The functions are declared in ``tsh_model.h``. Vectors are passed as
``svBitVecVal`` arrays of little-endian 32-bit words.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``tsh_model_init``
     - Sets the parameters and resets the model, as ``rst_n`` resets the
       block. Parameters outside their range stop the simulation.
   * - ``tsh_model_apb_write``
     - One completed APB write with its byte strobes. A byte without its
       strobe keeps its value, and in ERROR and IRQ_STATUS clears nothing.
   * - ``tsh_model_input_beat``
     - One beat accepted at ``s_axis``
   * - ``tsh_model_read_error``
     - Declares that reads touching the byte range [lo, hi) return the
       given response
   * - ``tsh_model_write_error``
     - Declares that writes touching the byte range [lo, hi) get the given
       response and store nothing
   * - ``tsh_model_output_pop``
     - Returns 1 and the next expected ``m_axis`` beat, or 0 while the
       model has none
   * - ``tsh_model_mem_count``
     - Number of 32-byte beats in the expected memory image
   * - ``tsh_model_mem_get``
     - One beat of the image by index, in address order, with a strobe bit
       for every defined byte
   * - ``tsh_model_reg_read``
     - Expected value of a register at a quiescent point
   * - ``tsh_model_undefined_reads``
     - Number of bytes of reference tiles, previous vector records,
       decimated luma and previous spectra that the model read from the
       image but that were never written
   * - ``tsh_model_correlation``
     - With 0, models the block without its correlation unit, as the
       interface specification describes it until that unit is built: no
       SPEC slot is written and no window has a valid peak. A reset keeps
       the setting.
   * - ``tsh_model_output_count``
     - Number of expected ``m_axis`` beats not yet popped
   * - ``tsh_model_peak_answer``
     - One answer of the peak table, in request order: frame *f* (counted
       from 0 at reset), window (*x*, *y*) and whether the entry was complete.
       Answers may come before the model reaches the frame.
   * - ``tsh_model_peak_reporting``
     - With 1, the testbench reports every answer and the model takes the
       readiness of each request from the reports. With 0, every entry is
       taken as complete. A reset keeps the setting.
   * - ``tsh_model_bad_peak_answers``
     - Number of answers that the model could not apply: an answer for
       another window than the block asks for, a missing answer, an answer
       for a frame already searched, an answer for a frame that is not
       searched, an answer that no searched block asked
       for, and a not-ready answer for a window whose first block found it
       complete
   * - ``tsh_model_publications``, ``tsh_model_published``,
       ``tsh_model_published_frame``
     - The statistics published since reset, in order, the reset values
       first: the value of CONFIDENCE, PEAK_LATE or a HIST entry in
       publication *n*, and the frame that published it (−1 for the reset
       values)
   * - ``tsh_model_status_ever``
     - The OR of every value that ERROR or IRQ_STATUS has held since reset
   * - ``tsh_model_commit_status``
     - RESTARTED, EN_ACTIVE and BYPASS_ACTIVE as committed for frame *f*
       (the first 4,096 frames), or −1 for a frame not yet committed

The block commits its shadow registers in the clock in which it accepts a
beat with ``tuser``, and an APB write of that clock applies from the next
commit. The testbench therefore calls ``tsh_model_input_beat`` before
``tsh_model_apb_write`` when both happen in one clock. Padding beats of a
short line are made by the model and are never passed in.

An output line of an unchanged or restarted frame becomes available once it
is complete. A line cut at beat *W*/4 is complete at that beat, and a line
ended by ``tuser`` is completed by padding when the ``tuser`` beat arrives.
Tiles and vector records of a block row enter the image when its eighth line
is complete, and a decimated row when its fourth line is complete. In a
searched frame the lines, tiles and records of a block row become available
together when the block row is filtered.

Register values are those of a quiescent point, at which every input beat
has been handled, every expected output beat has left and every write has
its response. The model sets the ERROR and IRQ_STATUS bits of a frame while
it handles the beats that cause them, and FRAME_DONE when the frame's last
line is complete. REF_READ, ERROR_TABLE_FULL and PEAK_LATE are set while
the block row that makes the errored read or holds the late window's first
block is processed, and AUX_READ for DEC and SPEC reads and WRITE for SPEC
writes while the window row is correlated. A scene cut is counted at the block that
declares it. HIST, CONFIDENCE and PEAK_LATE change when the frame ends.

The model cannot know whether a window's entry was complete when a block
asked for it, so the testbench reports the answer to every peak request,
and the model searches a block row only after the block has had every
answer of that row. Every block of a complete block row of a searched
frame, also after a scene cut and once the error table is full, takes the
next three answers of its frame, which must be for its own window, the
horizontally nearest and the vertically nearest, and the model applies the
late-window rule to them. A frame whose predecessor was restarted has no
valid peak, so its answers are checked for their windows but make no window
late.

Memory image
------------

The image holds the final content of every byte that the block must write.
A later frame replaces the bytes of an earlier one at the same address, and
the strobe of a beat is the union of the bytes ever written to it. The image
starts empty at every ``tsh_model_init``, because the memory system is reset
with the block. The read and write error ranges are kept across a reset,
because they describe the memory.

A searched frame reads its reference and the previous vector field from the
image as the previous frame left it, and every frame with EN set reads its
own decimated luma and, when it correlates, the previous spectra. A byte
whose last write was refused keeps the value written before, as the
testbench DDR model does. A byte that was never written reads as zero and is
counted by ``tsh_model_undefined_reads``. The block reads whatever the
memory holds there, so the testbench fails a test in which the count is not
zero. A read
range marks the tile planes and records it touches, and the model decides
from the marks which block reads are errored.

A store of the model (one plane of a tile, one decimated row of a window,
one row of vector records or one window spectrum) that touches a write error range sets WRITE in
ERROR and MEMORY_ERROR in IRQ_STATUS while the beat that completes it is
handled. The bytes of the store inside the range leave the image and are not
compared, while the rest of the store is expected as usual. The model does
not know how the block cuts its stores into bursts, and the DDR model
refuses a whole burst, so a test must program ranges that no burst crosses.
Whole 4 KiB pages are safe because no burst crosses a 4 KiB boundary.

Decisions
---------

The specification leaves the following cases open. The model takes the
choice shown, and each one is also noted beside the code.

.. list-table::
   :header-rows: 1

   * - Case
     - Choice
   * - A short frame whose last block row is complete
     - That block row is tiled and its records are written, as every
       complete block row is.
   * - Pixels made by padding a short line
     - They count as received, so they are decimated, tiled and output
       like any other pixel.
   * - When LONG_FRAME is set
     - At the first accepted beat without ``tuser`` after line
       HEIGHT − 1. That frame has already ended and counts as errored.
   * - Lines dropped after a long frame or before the first start of frame
     - They get no length checks and set no ERROR bit.
   * - CTRL written with RESTART clear while a request is pending
     - The request stays pending.
   * - RESTARTED of a frame with EN clear
     - The restart rule applies unchanged, so the first frame after reset
       reads RESTARTED whatever EN is.
   * - BYPASS_ACTIVE of a frame with EN clear
     - It reports the committed BYPASS bit.
   * - An input event whose ERROR bit is already set
     - INPUT_ERROR is set again.
   * - ERROR or IRQ_STATUS cleared while an event is in progress
     - The calls carry no clock, so a clear applies to the bits set by the
       beats passed in so far. Tests clear these bits only at quiescent
       points.
   * - STATUS while a frame is still open at the input
     - IN_FRAME is set and FRAMES is 1, and OUT_FRAME is set once a line of
       the frame is complete.
   * - ``paddr`` bits 1 and 0 not zero
     - The write changes nothing and the read returns zero, as for an
       unmapped address.
   * - K_MIN and K_MAX above 128
     - They are kept as written.
   * - Addresses past 2^40
     - They wrap.
   * - Overlapping buffers or slots
     - The later write in the model's order stands. The block may write in
       another order, so tests must not program overlapping stores.
   * - Read base of the first frame with EN set after reset
     - Buffer 2 and slot 1 at address 0. The frame is restarted, so nothing
       is read.
   * - Reads of a frame with BYPASS set
     - The same as in a filtered frame, MC, seam and fallback reads
       included, so a read error gives the same records.
   * - A SAD read with an error
     - The block is PASS and makes no MC, seam or fallback read.
   * - The bytes of a tile plane that a read error range must touch
     - The 192 used bytes of the plane. The 64 unused bytes of its slot do
       not count.
   * - Errored lines counted against the table of 16
     - The distinct 96-byte half-tile lines that the frame's reads touch and
       that touch a read error range, counted in block order. The block
       that brings the count above 16, and every later block of the frame,
       is a PASS block with a zero record and ERROR set and makes no reads.
       ERROR_TABLE_FULL is set. Tests keep every error range within 16
       lines, because the block also counts lines that its prefetch fetches
       and no read touches.
   * - An errored read beat of the previous vector field
     - AUX_READ is set while the block row that reads the beat is matched,
       and every block whose record lies in the beat has no temporal
       candidate.
   * - The first peak of the horizontally or vertically nearest window
     - It is taken when it is valid, with no height test.
   * - A block whose previous record was never written
     - The record reads as zero, so it gives no temporal candidate, and the
       bytes are counted as undefined.
   * - A block with no neighbouring window on either side (one window
       column or one window row)
     - The block asks for its own window in that place, and the answer
       gives no candidate.
   * - ZERO_SAD when a later candidate, such as the temporal candidate,
       is the zero vector
     - The zero vector is then a candidate, so ZERO_SAD is its SAD.
   * - Blocks after a scene cut, and blocks passed after the error table
       filled
     - They are not searched and count in CONFIDENCE with confidence 0, so
       they are low-confidence blocks.
   * - RESTARTED of the frame after a scene cut
     - The cut is not part of the commit rule, so RESTARTED shows only the
       other conditions, however early the cut was declared.
   * - The low-confidence count of CONFIDENCE above 65535
     - It saturates, like a histogram count.
   * - CONFIDENCE of a searched frame without a complete block row
     - Zero
   * - The SPEC read of a previous spectrum that is marked
     - It is made, so an error response sets AUX_READ, but its data is not
       used and the entry holds no valid peak.
   * - Decimated samples read with an error response
     - The data as the memory holds it, which the spectrum is computed from.
   * - Blocks after a scene cut
     - Their rows of previous records are still read, so an errored beat
       sets AUX_READ, as after the error table filled. Their peak requests
       are answered and taken, so a window can still become late.
   * - When a window is correlated
     - When the last decimated row of its window row is in the image, so a
       window row that a short frame did not complete is not correlated.

Self-test
---------

``make test-model`` builds a standalone self-test into ``build/model-c`` and
runs it. Each case checks the model against values worked out by hand or
by an independent computation in the test, such as unpacking every 12-bit
sample from the image bit by bit.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - Tile packing
     - Every sample of a 144-pixel frame (9 tiles, 8192-byte pitch) and of a
       1920-pixel frame (65,536-byte pitch), hand-packed bytes, unused slot
       bytes, and a partial strobe on the last vector beat
   * - Decimation at window edges
     - Every sample of a 272 × 136 frame against its closed form, the
       samples on both sides of a window edge, and the cut columns and rows
   * - Short line padding
     - The padded output line and tile, SHORT_LINE, and the restart of the
       next frame
   * - Long line cut
     - The cut output line, LONG_LINE, and a start of frame during the
       dropped tail
   * - Truncated frame then full frame
     - Output, FRAME_OUT, SHORT_FRAME, STATUS while open, and the block
       rows and decimated rows of 20-line and 16-line frames
   * - Start of frame inside a line
     - Padding and SHORT_FRAME, and a stop in the last line that makes no
       short frame
   * - Long frame
     - Dropped lines before the first start of frame, FRAME_DONE at line
       127, LONG_FRAME, and a long last line followed by more lines
   * - EN clear
     - No memory image, and no change of rotation or slot parity
   * - Rotation over five frames
     - Write and read bases of every frame with REF_BASE1 and DEC_BASE
       rewritten mid-frame, and the final image of every buffer
   * - Base pair and start of frame
     - A start of frame between the LO and the HI write, HI written again
       without LO, and a LO write alone
   * - Restart rule
     - RESTART with EN, RESTART twice, RESTART with EN clear, EN after a
       frame with EN clear, a format change, and a write in the clock of the
       commit
   * - ERROR and IRQ_STATUS write one to clear
     - Clearing single bits, writes of zero, read-only registers, and bits
       set again by later events
   * - FMT limits
     - Rounding and limits at 640-pixel and 4096-pixel line widths
   * - Register map
     - Reset values, reserved bits, unmapped addresses, and the shadow copy
       taken at commit
   * - Read error ranges
     - The response of reads at and across the range edges
   * - Luma and chroma prediction
     - Bilinear luma at the four half-pixel fractions and chroma at the
       four quarter-sample fractions, positive and negative vectors, and the
       rounding of each formula on hand-picked samples
   * - Prediction at the frame edges
     - Luma clamped on every side, chroma columns −4 to −1 and *W* to
       *W* + 3 keeping their parity, and Cb and Cr predicted across both
       edges
   * - Search order and half steps
     - The evaluation order on cost bowls, the half-step direction towards
       +1 and −1, a tie that keeps the earlier vector, integer and half
       steps skipped at both ends of the range, and the smoothness penalty
   * - Candidate merge
     - Equal candidates dropped, also two that become equal only after
       clamping to the vector range. Neighbours at differences (1, 0),
       (2, 1), (2, 2) and (0, 2) and their mirror images kept. A block whose
       zero candidate and first peak (2, 1) are both evaluated, in eight
       evaluations that end at (3, 3)
   * - Predictor median
     - Block row 0, the first and last block of a row, an invalid or
       errored block above, and an invalid neighbour replaced by the block
       above
   * - Temporal candidate
     - A valid and an invalid previous record, one next to the zero vector
       that is kept, a zero one that is dropped, a clamped one and an
       errored one, which sets no AUX_READ by itself
   * - Confidence and mode
     - The gain confidence at and around *E* and the low-confidence
       threshold, the confidence of integer vectors equal to it whatever
       *F*, *G* and the peak are, and every mode of the search
   * - Half-pel confidence
     - The half-pel test of a vector. Without a valid peak, with *y* =
       4,000, the excess is zero one below and at (9\ *y*) >> 4 = 2,250,
       rises with slope 4 above it with the floor of 9\ *y* / 16, and equals
       *x* from 3\ *y* / 4 on, also where *F* lies below *E* or below the
       final SAD, while *G* is ignored however large. With a valid peak each
       of *x*, the term of *F* and the term of *G* decides in turn, and the
       term of *G* alone with *F* at zero is zero up to (6\ *g*) >> 4 =
       1,500 at *g* = 4,000, with the floor of 6\ *g* / 16 at *g* = 4,002
       and 4,003, and equals *x* from 4/3 of that floor on. An integer final
       vector keeps *x*. A block with confidence 168 (FILTER) and gain
       confidence 93. *F* at *c* when a step costs less than *K* and at the
       first step of the lowest cost otherwise, also on ties, at *b* after a
       half step that moves it, and without the smoothness penalty. *G* as
       the largest of four steps, whichever step holds it, without the
       penalty and after a half step. Neither counts a step skipped at the
       limits of the range. One half-pel search worked by hand, where the
       term of *F* decides, and 100,000 random blocks with and without a
       peak against a piecewise closed form of each term.
   * - Seams
     - The blend of each seam and of the corner, rows 0 and 1 and columns 0
       and 1 in luma and chroma, and the unblended column 16 and row 8
   * - Errors at the block edges
     - Every position of the ring around the block with neighbours, at each
       of the four frame edges and at the four corners, and the zero-vector
       errors
   * - Filter arithmetic
     - Smoothing weights and rounding, ρ, *t*, *k*\ (*t*) with K_MIN and
       K_MAX out of order or above 128, gating by the gain confidence and
       the chroma gain
   * - Fallback gain
     - The choice of *Z* and *M*, *k*\ (*t*\ :sub:`0`) and *k*\ (*t*), the
       noise bound at and below 768 at any confidence, in a gated block *Z*
       raised by *q*\ :sub:`0` and *M* by *q* at 0, 127, high values and 255,
       each with the other confidence at the opposite end, and the plain
       gains of an ungated block at confidence 0
   * - Half-pel correction
     - Which modes and vectors are corrected, the floor of the signed
       smoothing at both signs and at ±4095, the coring by *τ* at, one past
       and beyond the threshold on both sides and at the ends of σ, the
       correction clamped to each side of the pixel's own error, and the
       positions of *d* around the block and at the last column and row
   * - Output rounding
     - *k* = 0, 1, 64, 127 and 128 with the current sample above and below
       the prediction
   * - Convex combination
     - 200,000 random predictions, samples, errors and gains, each output
       between the current sample and the prediction
   * - Integer pan
     - A random picture moved by one pixel, so that every block but the
       last column finds (2, 0) with SAD 0 and leaves unchanged, and no
       undefined byte is read
   * - Half-pel pan
     - A luma ramp whose current frame lies six codes above its half-pixel
       prediction, with σ of 6 codes. Every block but the last column finds
       (1, 0), the luma prediction is lifted by the error cored by 3 codes
       and blended with K_MIN, and chroma moves from *M* with K_MIN. The
       same ramp six codes above an integer prediction at (2, 0) keeps *M*
       in luma.
   * - Half-pel pan confidence
     - The half-pel ramp at CONF_GAIN 255 in the frame after a restart, so
       no block has a valid peak. A half step moves the best vector from
       (2, 0) to (1, 0), and *F* is the SAD at (2, 0). At σ of 4 codes every
       record and the mean in CONFIDENCE show 255, while the gain takes the
       gain confidence 208 (luma 32\ *x* + 21, chroma 2094). At σ of 1 code
       the gain confidence is 100 or less, and every block stays FILTER,
       with confidence 255 in the first seven columns and 197 in the last,
       whose prediction is clamped at the edge. CONFIDENCE shows 247.
   * - Fallback gain gating
     - Vertical stripes whose current frame keeps columns 0 to 5 of every
       block and moves the others by one pixel, in the frame after a
       restart, so that every block searches the zero vector alone and
       ends at (−2, 0) in FALLBACK mode, gated because no window has a valid
       peak. The kept columns take *Z* and the
       moving ones *M*. At LAMBDA 4 the ZERO_SAD lies above the SAD and
       *q*\ :sub:`0` is 0 against *q* of 99. At LAMBDA 255, below a block row
       whose content all moves, the predictor (−2, 0) holds the blocks on
       that vector although ZERO_SAD lies below their SAD, and
       *q*\ :sub:`0` is 176 against *q* of 100. Luma and chroma of both
       kinds of pixel are checked against the gains worked out by hand.
   * - Read error blocks
     - One errored tile on flat frames. Exactly the eight blocks whose
       search reads touch it pass with ERROR records, and the pixels next
       to them, the diagonal corner included, get *k* = 1 from the
       saturated errors while the rest get K_MIN.
   * - Error table full
     - Three errored tile rows. The first block row is filtered, and every
       later block passes through with an ERROR record once more than 16
       lines have failed, also below the errored rows.
   * - Write error ranges
     - Refused tile and record bytes leave the image, WRITE and
       MEMORY_ERROR are set by the store that touches the range
   * - Half-step direction
     - Every branch of the half-step rule, horizontal and vertical: the best
       vector at *c* + 2, at *c* − 2 and elsewhere with each outcome and the
       tie, a vertical position taken after the horizontal step moved the
       best vector, integer steps skipped at each limit of the range and at
       a corner, and half steps skipped at +96 and +48
   * - Window spectra and peaks
     - Every stored spectrum word of two frames and the peak entries of the
       pair against ``tsh_corr_window`` called on samples summed here from
       the picture, a pan of 8 pixels found at (16, 0), no peak after a
       restarted frame, and no SPEC write and no peak without the
       correlation unit
   * - DEC and SPEC read errors
     - A DEC error removes the window's peaks for two frames and a SPEC read
       error for one, over five frames, with AUX_READ
   * - SPEC write error
     - The refused spectrum leaves the image, the peaks of the frame that
       wrote it stand, the next frame's entry for the window has no peak, and
       no refused byte is read
   * - Late peaks
     - Answers before the frame starts, a neighbour not ready before its
       first block that gives nothing and is not late, a window late at its
       first block that gives nothing from then on, also as a neighbour,
       counted once, ERROR and IRQ_STATUS, no late window after a restarted
       frame, publication at the end of the frame, and answers for another
       window, missing, for a past frame, left over, or not ready after
       the window was found complete
   * - Zero-vector candidate
     - The zero vector first and the FALLBACK gain gated where the window
       has no peak, no zero candidate and the gain gated where a pan fails
       the zero test, the temporal candidate or
       the first peak first instead, a temporal candidate at (1, 1) kept
       after the zero vector, a zero temporal candidate dropped, and ZERO_SAD
       not known where the zero vector is not a candidate, also when an
       integer step evaluates it, and the SAD of a final zero vector. A
       block is given no valid peak where no window has peaks and in the
       frame after a restart, and is given one in the next frame.
   * - Previous records per read beat
     - Frames 1 and 2 after a restart read no record, although an error
       range lies in the slot that frame 2 would read. In frame 3 an error
       range on one four-byte record makes all eight records of its beat
       unusable and leaves the next beat and row usable, with AUX_READ.
   * - Statistics
     - Histogram entries of flat still blocks at two differences, the mean
       confidence at a noise sigma of 1/16, low-confidence blocks that
       declare no cut without a valid peak, zero statistics of a restarted
       frame and none of a frame with EN clear
   * - Scene cut
     - A new scene during a pan with CUT_FRAC 64: the cut at block 63, zero
       records after it, SCENE_CUTS and SCENE_CUT, the next frame restarted
       with RESTARTED clear, its spectrum stored, and no cut in the frame
       after it, which has no peak and, with a window not ready everywhere,
       no late window
   * - Late window after a scene cut
     - A cut at block 3 with CUT_FRAC 4, window 1 not ready for every
       request, its first block after the cut, PEAK_LATE 1 and every answer
       taken
   * - Restarted frame after a cut
     - Read error ranges on the whole reference buffer, the whole VEC slot
       and one window of the SPEC slot that the frame after a cut would
       read. Only AUX_READ is set, from the spectrum, no undefined byte is
       read, and every answer reported for the restarted frame is counted
       as bad.
   * - Still block and low first peak
     - ZERO_SAD at and one past SAD + 5σ, a final zero vector, a ZERO_SAD
       not known and a known one of 65535, PASS and FALLBACK blocks, and the
       fallback of a window with no valid peak, a first peak at 8,191 and
       8,192, and a zero test passed. The FALLBACK gain is left ungated by a
       valid peak, the first or a later one, with the zero test passed at a
       high or a low first peak, and gated without the zero test or without
       a valid peak.
   * - Byte strobes
     - ERROR and IRQ_STATUS cleared byte by byte, CTRL keeping a pending
       RESTART, FMT limited after the merge, and a HI base write without
       strobes forming the pair

The self-test was run with gcc 12 and passed all 50 cases. It was also run
built with the address and undefined-behaviour sanitizers, with no report,
and built and run as C++.
