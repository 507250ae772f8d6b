Reference model
===============

The reference model is a transaction-level C model of the whole block,
written from the Topshell-TNR interface specification without reference to
the RTL. It takes the accepted input beats and the completed APB writes in
the order in which the block sees them, and it produces the expected
``m_axis`` beats, the memory image that the block must leave in DDR and the
expected register values. The testbench calls it over DPI and compares the
block against it. Where the two disagree, the specification decides which
one is fixed.

The model is plain C99 in ``dv/model``. Every ``.c`` file directly in that
folder is compiled into the testbench, which builds them as C++, so the code
is also valid C++. The only outside header is ``svdpi.h`` from the Verilator
include path.

Stages
------

Each stage of the block is one function that works on a line or a block row
of the frame at the input. The frame context is taken at commit and carries
the committed registers and the resolved addresses, as in ``frame_ctx_t``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Function
     - Present behaviour
   * - Ingress
     - ``tsh_frame_beat``
     - Length checks, padding of short lines, cut of long lines, frame
       start and end, input ERROR bits
   * - Decimation
     - ``decimate_line``
     - Box sums of 4 × 4 luma samples, written per decimated row of every
       whole window
   * - Candidate matcher
     - ``match_block_row``
     - The zero record for every block
   * - Recursive filter
     - ``filter_block_row``
     - The current pixels unchanged
   * - Statistics
     - ``scene_cut``
     - No scene cut is declared
   * - Writer
     - ``write_line``, ``write_block_row``
     - Output beats per line, then tiles and vector records per complete
       block row
   * - Control
     - ``tsh_regs_write``, ``tsh_regs_commit``
     - Shadow registers, base pairs, restart rule, buffer rotation and
       slot parity, status and interrupt bits

A frame with EN set is processed as a restarted frame, because the motion
estimation and the filter are not built. Its ``process`` field in the
context is ``TSH_PROCESS_RESTART``, while the restart rule alone decides the
RESTARTED bit. A frame with EN clear is ``TSH_PROCESS_UNCHANGED`` and makes
no memory traffic.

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
     - One completed APB write, with the byte strobes already merged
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

The block commits its shadow registers in the clock in which it accepts a
beat with ``tuser``, and an APB write of that clock applies from the next
commit. The testbench therefore calls ``tsh_model_input_beat`` before
``tsh_model_apb_write`` when both happen in one clock. Padding beats of a
short line are made by the model and are never passed in.

An output line becomes available once it is complete. A line cut at beat
*W*/4 is complete at that beat, and a line ended by ``tuser`` is completed by
padding when the ``tuser`` beat arrives. Tiles and vector records of a block
row enter the image when its eighth line is complete, and a decimated row
when its fourth line is complete.

Register values are those of a quiescent point, at which every input beat
has been handled, every expected output beat has left and every write has
its response. The model sets the ERROR and IRQ_STATUS bits of a frame while
it handles the beats that cause them, and FRAME_DONE when the frame's last
line is complete. CONFIDENCE, PEAK_LATE and HIST read their reset values
until the statistics are modelled.

Memory image
------------

The image holds the final content of every byte that the block must write.
A later frame replaces the bytes of an earlier one at the same address, and
the strobe of a beat is the union of the bytes ever written to it. The image
starts empty at every ``tsh_model_init``, because the memory system is reset
with the block. The read and write error ranges are kept across a reset,
because they describe the memory. No stage reads memory yet, so the read
ranges have no effect on the present results.

A store of the model (one plane of a tile, one decimated row of a window or
one row of vector records) that touches a write error range sets WRITE in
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

The self-test was run with gcc 12 and passed all 15 cases. It was also run
built with the address and undefined-behaviour sanitizers, with no report.
