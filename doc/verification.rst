Verification plan
=================

Topshell-TNR is verified at its top level by a self-checking SystemVerilog
testbench under Verilator. The testbench drives ``tsh_top`` through models of
its three buses and compares everything the block produces with the
reference model, which is called over DPI. Assertions in bound checker
modules watch every port and every built unit while the tests run. Smaller
testbenches cover the memory wrappers and the FIFOs, the C model has its own
self-test, and the read half of the AXI arbiter has a SymbiYosys proof.
The cache protocol is model-checked in Murphi ahead of its RTL.

The tests and the model are written from the Topshell-TNR interface
specification. Expected values come from the model or from an independent
computation in the test, never from the design.

Testbench
---------

The top module ``tsh_tb_top`` (``dv/tb``) holds the block, one model per bus,
the scoreboard, the watchdog and the test module ``tsh_tb_tests``. The clock
runs at 320 MHz. The stream source and the APB model drive on the falling
edge, and the sink and the DDR model update at the rising edge with
nonblocking assignments, so no update races the design.

Reference model
~~~~~~~~~~~~~~~

The C model (``dv/model``, described in the Reference model document) is
linked into the simulator and called over DPI. The scoreboard passes it
every beat accepted at ``s_axis`` and every completed APB write, with the
byte strobes already merged, in the order in which the block sees them. When
both happen in one clock the beat goes first, because the block commits in
that clock and the write applies from the next commit. The model returns the
expected ``m_axis`` beats, the memory image the block must leave in DDR and
the expected register values at a quiescent point. The model is reset with
the block.

Bus models
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Behaviour
   * - ``tsh_tb_axis_src``
     - Sends queued frames on ``s_axis``. Each frame is a shape (beats and
       ``tlast`` per line, with or without ``tuser``) and a picture. Frames
       can be cut, extended, given off-length lines or sent without a start
       of frame. Pictures are a value-noise texture with a pan offset per
       frame, moving rectangles, a scene change that moves and inverts the
       texture, and added noise whose sigma is given in codes, or random,
       ramp or flat pixels. Timing is back to back, random gaps, or a raster
       with a programmed line period and blanking. The default raster is the
       1080p480 one, with a line period of 16,000/27 clocks and 45 blank
       lines. The source records per frame the start and end clock, the
       clocks it was held off and the wait of its first beat.
   * - ``tsh_tb_axis_sink``
     - Takes ``m_axis`` with ``tready`` always high, high at a random
       percentage, or random with long stalls (200 to 3,000 clocks at a
       programmed rate per million clocks). It records every beat and the
       first and last clock of every frame.
   * - ``tsh_tb_apb``
     - Issues one transfer at a time with optional idle clocks between
       them, and drives random ``pwdata`` on reads. It fails the test if
       ``pready`` stays low for 16 clocks, if ``pslverr`` differs from the
       address map on any transfer, or if an errored read returns data other
       than zero.
   * - ``tsh_tb_ddr``
     - Sparse memory of 32-byte beats with a byte mask of everything
       written since the last reset. Read latency, latency jitter and the
       ready percentages of AR, AW and W are programmable. Read bursts of
       different IDs return in random order with their beats interleaved.
       Reads of an address range can be set to return SLVERR or DECERR, and
       the same range is passed to the model. Write bursts that touch a
       programmed range get SLVERR or DECERR and store nothing, and that
       range is passed to the model as well. The number of times each
       refused beat was offered is counted. Unwritten memory reads as a
       hash of its address, so a use of it shows. Bytes read and written
       are counted per named region (ref, dec, spec, vec).

Scoreboards
~~~~~~~~~~~

The scoreboard ``tsh_tb_scoreboard`` checks the output stream two ways. Every
``m_axis`` beat, with its ``tuser`` and ``tlast``, is compared bit-exact with
the next beat of the model. Independently of the model, the scoreboard applies
the length checks of the specification to the input and builds the raster it
expects. It checks that every output beat has ``tuser`` and ``tlast`` where
that raster has them, that an unchanged frame leaves exactly as the length
checks made it, and that no start of frame is accepted while four frames are
inside the block. It follows the restart rule as far as the ports show it,
which leaves out scene cuts.

Every test ends the same way. The test waits until the source is idle and
every expected beat has left, and fails after 400,000 clocks without an
output beat. It then waits for 512 quiet clocks on the AXI port and fails if
traffic is still running after 200,000 clocks. The following checks apply to
every test.

* No beat is missing or extra against the model or the expected raster, and
  at least one beat was compared.
* Every byte of the model's memory image was written with the model's value,
  and no byte outside the image was written.
* Every accepted read burst completed and every accepted write burst got
  its response.
* Every mapped register reads as the model expects. FRAME_IN and FRAME_OUT
  also match the frames counted by the scoreboard, ERROR bits 3 to 0 match
  the input errors the scoreboard found (unless the test wrote ERROR), and
  ``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE.
* Reads of six unmapped addresses complete with ``pslverr`` and zero data.

Two tests also read the reference tiles, the decimated luma and the vector
records back from the DDR model and check them against the output pixels by
the layouts of the specification, without the model.

Checkers
~~~~~~~~

Every checker in ``dv/checkers`` is compiled into every testbench build with
``--assert``. Port checkers are bound to ``tsh_top``. ``tsh_axi_chk`` covers
the AXI rules (handshakes held, burst shape and 4 KiB boundary, attributes,
write data against its address, one read per ID, responses matched to
requests, ``rready`` and ``bready`` high). ``tsh_axis_chk`` covers both video
streams and, on the output, the frame and line structure. ``tsh_apb_chk``
covers the APB protocol, no wait states, zero data on an error and ``irq``.
Unit checkers are bound by module name to ``tsh_ingress``, ``tsh_linebuf``,
``tsh_writer``, ``tsh_ctrl``, ``tsh_axi_arb``, ``tsh_fifo`` and ``tsh_skid``.
The control checker keeps its own copy of the restart rule and the buffer
rotation and checks every commit against it. A failed assertion raises a
simulator error, and the watchdog ends the test on the first one.

Cover properties are written in the line buffer checker (``ring_full``,
``shared_ports_collide``, ``refused_for_stream``) and the writer checker
(``c_axis_backpressure``, ``c_frame_closed_late``, ``c_tile_waits``,
``c_incomplete_row``, ``c_write_error``, ``c_retire_waits_for_response``).
The testbench is built without coverage collection, so whether they are
reached is not yet reported.

Watchdog
~~~~~~~~

``tsh_tb_watchdog`` fails a test that runs past 4,000,000 clocks
(``+TIMEOUT_CYCLES``) or whose input is held off for 200,000 clocks without an
output beat (``+STALL_CYCLES``). The test runner kills a test after 900 s of
wall-clock time (``TB_TEST_TIMEOUT``). A test passes only on its ``PASS``
line with exit code zero. A kill, a crash, a missing result line, a missing
build or a non-zero exit after ``PASS`` is a failure.

Builds, seeds and initial state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench is built for three parameter sets.

.. list-table::
   :header-rows: 1

   * - Build
     - ``MAX_LINE_WIDTH``
     - ``CACHE_KB``
     - ``MAX_OUTSTANDING_READS``
   * - default
     - 1920
     - 64
     - 24
   * - min
     - 640
     - 16
     - 8
   * - max
     - 4096
     - 128
     - 32

Each line of ``dv/tests/tests.list`` names a test, a build, a fixed seed and
optional plusargs. The seed sets the SystemVerilog random generator, the
texture and noise of the pictures, and ``+verilator+seed``. The design is
built with ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``, so every register without a reset and every X
starts from a value drawn from the seed. A failure is reproduced by running
the same line again, for example::

   build/tb/default/Vtsh_tb_top +TEST=random +SEED=101 +verilator+seed+101 +verilator+rand+reset+2

A test in ``dv/tests/known_failures.list`` still runs and is reported as a
failure, but it does not fail ``make test``.

Runs
----

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - In CI
     - Content
   * - ``make test-model``
     - yes
     - Self-test of the C model, 15 cases against values worked out by hand
       or computed independently in the test
   * - ``make test-ram``
     - yes
     - ``tsh_ram_sp`` and ``tsh_ram_1r1w`` in 21 shapes against a reference
       array, including read and write collisions, once as behavioural
       arrays and once tiled from the macro models (``TSH_USE_MACROS``).
       ``tsh_fifo`` in six depths and ``tsh_skid`` in two widths with their
       checkers bound, random push, pop and reset.
   * - ``make test-top``
     - yes
     - The three testbench builds and every line of the test list
   * - ``make model``
     - no
     - The Murphi message and pipeline models of the cache protocol
       (rumur, five-minute limit each) and the cache replacement trace
   * - ``sby -f tsh_axi_arb.sby``
     - no
     - Run by hand in ``dv/formal``. The ``prove`` task proves the read half
       of the AXI arbiter by k-induction at depth 4 with
       ``MAX_OUTSTANDING_READS`` = 8, and the ``cover`` task looks for a
       full ID pool, a full pixel class and the wait limit within 16 steps.
   * - ``make synth``
     - no
     - Synthesis of the default build with cell and macro area per unit

The formal properties are also written as concurrent assertions in the
arbiter checker, so they run in every top-level test. The protocol models,
their sizes and what they leave out are described in the Reference tile
cache document, section Protocol models.

Tests
-----

The common checks above apply to every test. The last column names the
cover point of the next section that the test drives. Frame sizes are
width by height in pixels.

.. list-table::
   :header-rows: 1
   :widths: 13 13 30 22 22

   * - Test
     - Builds and seeds
     - Stimulus
     - Further checks
     - Covers
   * - ``en_clear``
     - default 1
     - 128 x 128 with EN clear, three frames, random input gaps and output
       ready
     - No AXI read or write is accepted
     - Frame processing with EN clear
   * - ``first_frame_layout``
     - default 1 (128 x 128), min 22 (640 x 136), max 23 (4096 x 128),
       default 24 (1920 x 200)
     - One frame with EN set, size from ``+WIDTH`` and ``+HEIGHT``
     - Every tile sample, decimated sample and vector record read back
       against the output pixels
     - Memory layouts, tile pitches of 8 to 256 tiles, windows cut at a
       height that is not a multiple of 128
   * - ``restart_layout``
     - default 2, min 20, max 21
     - 256 x 128, three frames with EN set, RESTART written at line 40 of
       frame 1
     - Layout of the third frame in buffer 2 and slot 0, read back as above
     - Buffer rotation and slot parity, restart by RESTART
   * - ``bypass``
     - default 3
     - 256 x 128 with EN and BYPASS, four frames, random timing, busy
       memory
     - none
     - BYPASS processing and BYPASS_ACTIVE
   * - ``filter_pan``
     - default 4
     - 256 x 128 at the 1080p480 line ratio, five frames of a (3, 1) pixel
       pan with noise of sigma 32 codes, busy memory
     - none
     - Stimulus for the noise target only. No filter is built, so every
       frame leaves unchanged.
   * - ``short_lines``
     - default 5
     - 128 x 128, lines of 5, 1, 31 and 12 beats in frame 1 and ten random
       short lines in frame 3
     - none
     - Short lines, restart after an errored frame
   * - ``long_lines``
     - default 6
     - 128 x 128, lines of 33 to 72 beats, a 31-beat line, and lines of 32
       and 10 beats without ``tlast``
     - none
     - Long lines and their dropped tails
   * - ``truncated_long``
     - default 7
     - 128 x 128 at the 1080p480 line ratio. One frame cut after 40 lines,
       one after 60 lines and 10 beats, one 24 lines too long, with no
       blanking after the cut frames.
     - The input is never held off, except in the frame after the cut line
       for at most its padding plus 4 clocks. Waits are reported per frame.
     - Truncated frame followed by a long one, early start of frame
   * - ``reg_midframe``
     - default 8
     - 256 x 128, output ready 60% with long stalls, busy memory.
       STRENGTH, MOTION, SCENE and one NOISE_LUT entry written at line 64 of
       four frames, FMT changed during frame 2.
     - none
     - Register write mid-frame with backpressure, restart on a format
       change
   * - ``base_midframe``
     - default 9
     - 128 x 128, busy memory. REF_BASE1 and DEC_BASE moved during frame 1,
       a start of frame between the LO and HI writes of REF_BASE2, and
       VEC_BASE_HI written without a new LO.
     - The LO write lands before the fifth start of frame
     - Base rewritten mid-frame, split base pair
   * - ``ctrl_toggle``
     - default 10, 110
     - 128 x 128, ten frames with one to three CTRL writes each at random
       lines, random EN, BYPASS and RESTART
     - none
     - Restart rules, rotation across frames with EN clear
   * - ``reset_traffic``
     - default 11, 111
     - Reset at line 70 of frame 1 with frames queued, then a frame without
       ``tuser``, three frames, a second reset and a wider format
     - Memory image checked from the last reset
     - Reset under traffic, beats before the first start of frame
   * - ``throughput``
     - default 1, ``+TIMEOUT_CYCLES=3000000``
     - 1920 x 1080 at the 1080p480 raster, three frames of a (4, 2) pan,
       read latency 128, output always ready
     - ``s_axis_tready`` never low within a frame, and no output frame
       takes more than 16 line periods longer than its input frame. Clocks,
       latency, reads in flight and bytes per region are reported.
     - Throughput target on the pass-through path
   * - ``read_error``
     - default 12
     - 256 x 128, five frames, SLVERR on 8 KiB of reference buffer 0 and
       DECERR on the first 2 KiB of DEC slot 1
     - none
     - Stimulus only. No unit reads memory yet, so no error response is
       ever returned.
   * - ``scene_cut``
     - default 13
     - 256 x 128, six frames, the content changing at frame 3
     - none
     - Stimulus only. The statistics unit is not built, so no cut is
       declared.
   * - ``fast_pan``
     - default 14
     - 256 x 128, five frames of a (70, −30) pixel pan
     - none
     - Stimulus only, for the vector range and vectors off the frame edge
   * - ``objects``
     - default 15
     - 256 x 128, five frames of a (2, 0) pan with two moving rectangles
     - none
     - Stimulus only, for multi-object traffic
   * - ``short_frames``
     - default 16
     - 128 x 128, output ready 30% with long stalls, nine frames of at most
       three lines between full frames
     - No start of frame is accepted while four frames are inside
     - Four-frame limit
   * - ``registers``
     - default 17, min 18, max 19
     - APB transfers, then one frame
     - Reset values, FMT limits and rounding, base pair staging, read-only
       and reserved bits, byte strobes, RESTART cleared by the commit
     - Register map and APB errors
   * - ``random``
     - default 101 to 105, min 201, max 301
     - Random format from 128 x 128 to 256 x 160 and eight frames with a
       random pan and noise, each frame cut, extended, given an off-length
       line or random pixels with 10% probability, then one full frame.
       Four random writes per frame, among them ERROR and IRQ_STATUS clears,
       unmapped and read-only addresses and random strobes. A format change
       at frame 4, random timing on every port.
     - none
     - Input checks, shadow commit and restart rules under random traffic
   * - ``write_error``
     - default 25
     - 512 x 128, six frames with EN set, random timing, busy memory,
       IRQ_ENABLE with MEMORY_ERROR only. SLVERR on tiles 8 to 15 of tile
       row 3 in reference buffer 1, DECERR on windows 2 and 3 of DEC slot 0,
       SLVERR on block rows 4 to 7 of VEC slot 1, each range one 4 KiB page.
       ERROR and IRQ_STATUS are checked and cleared at a quiet point after
       frame 2.
     - ``irq`` rises after the first error response, is low after the
       clear and rises once more. Every frame completes, ERROR reads WRITE
       only and IRQ_STATUS MEMORY_ERROR and FRAME_DONE. Every refused beat
       was offered once per frame that writes its range, so no burst is
       retried.
     - WRITE and MEMORY_ERROR, no retry after an error response

Cover points
------------

A cover point is covered when a test drives it and a check decides it in
full. A property that is checked whenever its case occurs, in a test that
does not force the case, is listed as checked but not forced. Checker
properties are named as checker module and label.

Invariants and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Cover point
     - Test or property
     - State
   * - Every output is a convex combination of cur and mc
     - Every frame leaves unchanged today, which the scoreboard checks
     - Not yet covered (filter)
   * - Each pixel leaves exactly once per frame, in raster order
     - Scoreboard raster and model comparison in every test.
       ``tsh_axis_chk.first_is_start``, ``start_on_line``, ``line_bound``,
       ``line_length_same``, ``tsh_writer_chk.a_axis_line_length``,
       ``a_axis_tuser``, ``a_axis_line_written``. Backpressure that reaches
       the input in ``reg_midframe``, ``short_frames`` and ``random``.
     - Covered on the pass-through path
   * - No cache line survives buffer rotation
     - Murphi message model, invariant "no line of another frame". Pipeline
       model, error "fill rows left over at rotation".
     - Not yet covered in RTL (cache)
   * - No AXI response is lost or consumed twice
     - For writes ``tsh_axi_chk.b_matches``, ``tsh_axi_arb_chk.b_for_burst``,
       ``b_in_order``, ``b_only_from_port``, ``tsh_writer_chk.a_tile_b_count``,
       ``a_vec_b_count``, ``tsh_ingress_chk.b_not_ahead`` and the burst
       counts at the end of every test. For reads ``tsh_axi_chk.r_matches``,
       ``ar_unique``, ``r_last``, ``tsh_axi_arb_chk.r_to_issuer``,
       ``r_only_from_port``, ``busy_count`` and the formal proof.
     - Covered for writes. Reads have the formal proof of the arbiter at 8
       IDs only, because no unit reads yet (cache).
   * - A scene cut in mid-sequence
     - ``scene_cut`` drives the content change.
       ``tsh_ctrl_chk.commit_restart`` includes the cut in its rule.
     - Not yet covered (statistics)
   * - A truncated frame followed by a long one
     - ``truncated_long``
     - Covered
   * - Vectors pointing off the frame edge
     - ``fast_pan`` drives the motion
     - Not yet covered (matcher, MC fetch)
   * - SLVERR on a reference read degrades the affected blocks without a
       hang
     - ``read_error`` drives the error range
     - Not yet covered (cache, filter)
   * - A register write mid-frame, with output backpressure and misses in
       flight
     - ``reg_midframe``, ``random``
     - Partly covered. Misses in flight arrive with the cache.

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

The rows follow the table of the Design review document.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Finding
     - Test or property
     - State
   * - The input stalls on every block row with 18 line slots
     - ``throughput`` (``s_axis_tready`` never low within a frame at the
       1080p480 raster),
       ``tsh_linebuf_chk.no_slot_overrun``, cover ``ring_full``
     - Partly covered. The minimum slot slack is reported (9 lines on the
       pass-through path), and the slack becomes tight only with the
       matcher and the filter.
   * - The predictor chain exceeds the 34-clock budget
     - none
     - Not yet covered (matcher)
   * - The shared band of lines was undercounted
     - ``make model``, replacement trace on pans at the four vertical phases
       and on a multi-object sequence
     - Partly covered. The trace model estimates the traffic, and the RTL
       traffic test arrives with the cache and the matcher.
   * - Fills and tag lookups collide at 2.5 times the frame size
     - none
     - Not yet covered (cache)
   * - Three-beat fills need more reads in flight than there are IDs
     - ``tsh_axi_arb_chk.pixel_within_limit`` and the formal proof of the
       same property
     - Partly covered. The ID limit is proved at 8 IDs. Reads in flight and
       the six-beat share arrive with the cache.
   * - A base rewritten mid-frame, and a start of frame between the halves
       of a base
     - ``base_midframe``, ``tsh_ctrl_chk.commit_write_addresses``,
       ``commit_read_addresses``
     - Covered for the writes and for the read bases in every context. The
       reads themselves arrive with the cache.
   * - The MC fetch reads a tile column that no footprint pinned
     - none
     - Not yet covered (cache, MC fetch)
   * - SLVERR on a footprint line reaches the neighbours and the next frame
     - ``read_error`` drives the error range
     - Not yet covered (cache, filter)
   * - An early start of frame padded to full height holds off the next
       frame
     - ``truncated_long``
     - Covered
   * - The temporal candidate leaves the vector range on a fast pan
     - ``fast_pan`` drives the pan
     - Not yet covered (matcher)
   * - Side lobes pass the range check and pull in a second band
     - none
     - Not yet covered (correlation)
   * - Fallback and seam need data that no unit holds
     - none
     - Not yet covered (MC fetch, filter)
   * - The FFT engine load is about 77%, not 37%
     - none
     - Not yet covered (FFT)

Specification errors and special cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Case
     - Test or property
     - State
   * - Beats before the first start of frame, or after a long frame's last
       line, are dropped
     - ``reset_traffic``, ``truncated_long``, ``random``,
       ``tsh_axis_chk.first_is_start``
     - Covered
   * - Short line (SHORT_LINE)
     - ``short_lines``, ``long_lines``, ``random``,
       ``tsh_ingress_chk.lb_line_length``
     - Covered
   * - Long line (LONG_LINE)
     - ``long_lines``, ``random``
     - Covered
   * - ``tuser`` while a line is incomplete
     - ``truncated_long``, ``short_frames``, ``random``
     - Covered
   * - Short frame (SHORT_FRAME)
     - ``truncated_long``, ``short_frames``, ``random``
     - Covered
   * - Long frame (LONG_FRAME)
     - ``truncated_long``, ``random``
     - Covered
   * - The frame after an errored frame is restarted
     - ``short_lines``, ``long_lines``, ``truncated_long``,
       ``tsh_ctrl_chk.commit_restart``
     - Covered
   * - A fifth start of frame waits until the oldest frame has left
     - ``short_frames``, ``tsh_ctrl_chk.no_start_while_full``,
       ``tsh_ingress_chk.start_not_full``
     - Covered
   * - Write response other than OKAY (WRITE)
     - ``write_error``, ``tsh_writer_chk.a_write_error``, cover
       ``c_write_error``
     - Covered for reference tiles, decimated luma and vector records
   * - Read error on a reference line (REF_READ)
     - ``read_error`` drives the error range
     - Not yet covered (cache, filter)
   * - Read error on decimated luma, spectra or vectors (AUX_READ)
     - ``read_error`` drives the DEC error range
     - Not yet covered (correlation, matcher)
   * - More than 16 errored reference lines (ERROR_TABLE_FULL)
     - Murphi message model, with a one-entry table
     - Not yet covered in RTL (cache)
   * - APB transfer to an unmapped address
     - ``registers``, ``random``, every test at its end,
       ``tsh_ctrl_chk.apb_error_decode``, ``apb_error_reads_zero``,
       ``tsh_apb_chk.error_reads_zero``
     - Covered
   * - APB transfer with ``paddr`` bits 1 and 0 not zero
     - ``tsh_ctrl_chk.apb_error_decode``
     - Not yet covered. No test issues such an address, and the model
       ignores the two bits.
   * - Outputs low after reset
     - ``reset_traffic`` and the reset of every test,
       ``tsh_axi_chk.reset_idle``, ``tsh_axis_chk.reset_idle``,
       ``tsh_apb_chk.irq_reset``, ``tsh_writer_chk.a_axis_reset``
     - Covered

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Case
     - Test or property
     - State
   * - APB write in the clock of a commit
     - ``tsh_ctrl_chk.commit_fields``, model self-test
     - Checked but not forced
   * - Start of frame between the LO and HI writes of a base
     - ``base_midframe``
     - Covered
   * - HI written again without a new LO
     - ``base_midframe``
     - Covered
   * - RESTART with EN in one write, or written twice before a commit
     - ``registers``, ``ctrl_toggle``, ``tsh_ctrl_chk.restart_kept``,
       ``restart_consumed``, ``commit_restart``
     - Covered
   * - RESTART written while EN is clear
     - ``ctrl_toggle`` at random, ``tsh_ctrl_chk.commit_restart``
     - Checked but not forced
   * - Hardware sets an ERROR or IRQ_STATUS bit as software clears it
     - ``tsh_ctrl_chk.error_w1c``, ``irq_status_w1c``
     - Checked but not forced
   * - Read in the clock in which a status register changes
     - none
     - Not yet covered
   * - A counter register wraps
     - none
     - Not yet covered. It needs 65,536 frames.
   * - Buffers or slots that overlap in memory
     - Not tested, because the order of the writes is free
     - Excluded

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Measured by
     - State
   * - Throughput of a sustained four pixels per clock with 128 clocks of
       read latency and no output backpressure
     - ``throughput``
     - Measured on the pass-through path only. Nothing reads memory yet, so
       the read latency has no effect.
   * - Reference read traffic of at most 1.35 times the frame size on
       global pans and at most 2.5 times on a multi-object sequence
     - ``make model`` (replacement trace)
     - Not yet measured in RTL (cache, matcher). The trace model estimates
       it. Its figures are in the Reference tile cache document, section
       Replacement trace, where the (+40, −20) pan misses the pan target.
   * - Output PSNR at least 6 dB above the input after eight frames of a
       textured pan with Gaussian noise of sigma 32 codes
     - none
     - Not yet measured (filter, matcher, correlation). The testbench has no
       PSNR computation yet, and ``filter_pan`` runs five frames.
   * - At least 95% of vectors within half a pixel of the true motion
     - none
     - Not yet measured (matcher, correlation)
   * - Total SRAM at most 1.75 Mbit in the default build, standard-cell area
       per unit
     - ``make synth``
     - Not yet measured. The synthesis report gives cell and macro area per
       unit but not SRAM bits, and the cache is not built.
   * - FFT at least 60 dB SQNR against double precision, checked with NumPy
     - none
     - Not yet measured (FFT). The NumPy check of the model's correlation
       peaks does not exist yet either (correlation).

Not verified yet
----------------

* The cache, matcher, MC fetch, filter, FFT engine, correlation and
  statistics are not built, and the model passes every frame through. The
  tests ``filter_pan``, ``read_error``, ``scene_cut``, ``fast_pan`` and
  ``objects`` drive their stimulus but check only the pass-through result.
* No unit issues reads, so the AXI read channel, read reordering and
  interleaving and every read error are not exercised in simulation. The
  read half of the arbiter has a formal proof at 8 IDs only. ``CACHE_KB`` and
  ``MAX_OUTSTANDING_READS`` change nothing that the top-level tests observe,
  and only the corners of each range are built.
* With no reads issued, no test sets a MEMORY_ERROR bit other than WRITE,
  and no spectrum write meets a write error because no unit writes spectra.
* No test issues an APB address with bits 1 and 0 set, reads a status
  register in the clock it changes, or wraps a counter.
* Coverage is not collected. There is no line, branch or cover-point
  report, and the cover properties above are not known to be reached.
* No make target runs the formal proof. The write half of the arbiter and
  every other unit have no formal proof.
* The mutation run left three test weaknesses and five mutants argued
  equivalent without a proof. There is no cache unit testbench (so the directed tests
  of the protocol counterexamples are not written) and no gate-level test
  of the synthesized netlist.
* None of the targets of the requirements other than throughput on the
  pass-through path is measured in RTL.
