Release notes
=============

This version of Topshell-TNR contains every unit of the microarchitecture,
built and wired into ``tsh_top``. The block filters 12-bit 4:2:2 YCbCr video
at four pixels per clock on one 320 MHz clock. It takes its motion vectors
from phase-plane correlation of decimated luma and keeps its reference frame
in DDR as 16 x 8 tiles. The known issues at the end of this chapter list
what is not yet complete, every target that is missed or not measured, and
every test that still fails.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Function
   * - Ingress
     - ``tsh_ingress``
     - Checks the video input against the programmed format. Short lines
       are padded and long lines cut. A short frame is ended after its last
       line and the next frame is accepted at once, and a long frame is cut
       at the programmed height. The luma is decimated by 4 and written to
       the DEC slot of the frame.
   * - Pixel line buffer
     - ``tsh_linebuf``
     - Holds 20, 40 or 80 lines by frame width in 20 single-port SRAM
       banks, written and read at four pixels per clock. Backpressure from
       the output reaches the input and no pixel is lost.
   * - Candidate matcher and SAD search engine
     - ``tsh_matcher``, ``tsh_search``
     - Searches every 16 x 8 block over up to eight candidates, then runs a
       four-point integer refinement and two half-pel steps, with a
       smoothness penalty to the median of the vectors above. The
       candidates are the zero vector where the window admits the static
       fallback or has only a weak first peak and for every block at rest,
       the previous frame's vector once two searched frames precede, the
       window's phase-correlation peaks and the best peaks of the nearest
       windows. A block is at rest when its record in the previous vector
       field is not usable or holds a vector within two half pixels of
       zero. Two blocks are searched interleaved, 64 absolute differences
       per clock.
   * - Reference tile cache
     - ``tsh_cache``
     - Holds 640 half-tile lines in SRAM macros (``CACHE_KB`` 64, 60 KiB of
       line data). Region lookups are walked a few sets per class bank a
       clock, and repeated lines of a block are dropped. The read ports
       probe only the sets of their lines, pins are kept as block numbers
       and victims are chosen by position. A read covers a run of up to
       eight lines that are contiguous in DDR (24 beats) with one MSHR per
       read. A fill buffer writes into idle banks, a per-frame table keeps
       the errored lines, and all lines are invalidated at each buffer
       rotation.
   * - MC fetch
     - ``tsh_mcfetch``
     - Forms the motion-compensated prediction with bilinear half-pel luma
       and quarter-sample chroma, clamping at the frame edges, and blends
       two-pixel seams from the vectors of the neighbours above and on the
       left. It also forms the zero-vector prediction of the
       static-background fallback.
   * - Recursive filter
     - ``tsh_filter``
     - Computes out = mc + k(cur - mc), with k from the 3x3-smoothed error
       normalized by the noise table, K_MIN, K_MAX, the block confidence
       and the chroma gain, so that every output is a convex combination of
       cur and mc. In blocks with a half-pel vector the luma prediction is
       first moved towards cur by the smoothed signed error, cored by half
       of sigma.
   * - FFT engine
     - ``tsh_fft``
     - One radix-2\ :sup:`2` single-delay-feedback core with a 32 x 32
       transpose buffer, raised-cosine window and block floating point,
       shared by the forward and inverse transforms of every 32 x 32
       window of decimated luma.
   * - Correlation and peak unit
     - ``tsh_corr``
     - Normalizes the window spectra by a table-seeded reciprocal square
       root and stores them in DDR, forms the cross-power with the previous
       frame's spectra, and refines four phase-plane peaks per window by a
       parabolic fit on a serial divider into a double-buffered peak table.
   * - Noise and scene statistics
     - ``tsh_stats``
     - Counts a temporal-difference histogram of flat, still blocks, where
       still means a zero-vector SAD within five noise sigmas of the best
       SAD, and the confidence statistics of the frame, both published
       atomically per frame. A detected scene cut passes the rest of the
       cut frame through and restarts the next frame however late in the
       cut frame the cut is found.
   * - Writer
     - ``tsh_writer``
     - Writes the reference frame to DDR as 16 x 8 luma and chroma tiles of
       packed 12-bit samples, rotating over three buffers, each read back
       from the address at which it was written. The decimated luma, the
       spectra and the vector field have two slots each.
   * - Control
     - ``tsh_ctrl``
     - APB4 register file with every register shadowed and committed at
       the input start of frame, 40-bit bases entered as pairs, restart
       rules, sticky error flags and one interrupt line.
   * - AXI arbiter
     - ``tsh_axi_arb``
     - One AXI4 master with an ID pool for reads, pixel-path priority with
       a bounded wait for the other readers, and in-order writes on one ID.

Tree and builds
---------------

``rtl/tsh.f`` lists the RTL sources in compile order, and
``rtl/lint/waivers.vlt`` holds the lint waivers with their reasons. The
testbench, the C reference model, the unit testbenches, the NumPy checks,
the formal harnesses, the mutant table, the coverage lists, the Murphi
models, the gate-level runs and the test lists are placed in ``dv/``.
``syn/`` contains the synthesis and layout configuration (``syn/config.mk``,
``syn/constraint.sdc``) and the report scripts, and ``sw/tsh_regs.h`` is the
register header for software. ``.ci/run`` installs what CI needs and calls
``make ci``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
   * - ``MAX_LINE_WIDTH``
     - 640 to 4096
     - 1920
   * - ``CACHE_KB``
     - 16 to 128
     - 64
   * - ``MAX_OUTSTANDING_READS``
     - 8 to 32
     - 24

The min build has 640 pixels, ``CACHE_KB`` 16 and 8 reads, and the max
build 4096 pixels, ``CACHE_KB`` 128 and 32 reads. The raster build has the
default parameters without the coverage instrumentation, which makes a run
about 1.5 times slower. The instrumented default build runs only the 19 lines
that the coverage merge needs, and every other line of the default
parameters, the known failures among them, runs on the raster build.

Make targets
------------

``make ci`` runs ``lint``, ``elab``, ``test``, ``coverage``, ``formal`` and
``mutants``. At the end it prints its own processor time (user and system
time of every sub-target), the processor and wall time of ``pan`` seed 32 in
the same run and their ratio. A ratio above 100 is reported as missed,
because it is a listed known issue, and does not fail the run. ``pan`` 32
runs first and alone in ``test-top``, and its wall time also sets the
wall-clock stop of the other top-level tests at 40 times (see the
Verification plan, section Watchdog).

.. list-table::
   :header-rows: 1

   * - Target
     - In ``make ci``
     - What it runs
   * - ``lint``
     - yes
     - Verilator ``-Wall`` and slang on the default build and the builds
       at the edges of every parameter range. Every waiver in
       ``rtl/lint/waivers.vlt`` has its reason.
   * - ``elab``
     - yes
     - Yosys with read_slang on the same builds, failing on any latch,
       combinational loop, undriven or multiply driven net.
   * - ``test``
     - yes
     - The C model's self-test (``test-model``), the RAM wrapper and FIFO
       tests (``test-ram``), the cache unit testbench on three builds
       (``test-cache``), the FFT unit testbench against the C model
       (``test-fft``), the NumPy checks of the model's transform and peaks
       against double precision (``test-numpy``), and the top-level tests
       against the C model (``test-top``, ``dv/tests/tests.list``). The
       top-level tests run on the default build instrumented for coverage,
       the min and max builds, and the raster build, which runs the lines of
       the default parameters that the coverage merge does not need.
   * - ``coverage``
     - yes
     - Line and branch coverage of ``rtl/`` and the cover points of
       ``dv/coverage/cover_points.list``, merged from the ``test-top`` runs
       of the instrumented default build, with the figures per unit. It
       fails below 90% of the lines or of the branches of ``rtl/`` (macro
       simulation models and the functions of
       ``dv/coverage/exclusions.list`` left out), on a missed cover point
       that the list does not mark as missed, and on a missing data file
       or an unparsed line. ``coverage-report`` gives the figures of the
       last run.
   * - ``formal``
     - yes
     - One make target per SymbiYosys task (``formal-<name>``), so the
       tasks run in parallel. They prove at small sizes the AXI arbiter's
       read ID pool and routing at 8 IDs and its write ordering, the line
       buffer's word ownership, the raster output order, the filter lane's
       convex output, the statistics queue and the clearing of every cache
       line at rotation, and, bounded, the cache's MSHR ownership and fill
       placement, with their cover runs. The arbiter's read properties
       also run from reset for 32 clocks (``formal-bmc``). See the
       Verification plan, section Formal proofs.
   * - ``mutants``
     - yes
     - The 38 test mutants of ``dv/mutants/mutants.tsv`` (30 drawn by unit
       shares and the eight returned survivors of the first table), each
       against its own test in one switched copy of the tree, or in a copy
       of its own where the line is fixed at elaboration, with the proofs
       of the proved survivors. It prints the counts of the whole table and
       fails on a result that differs from the table's outcome, on more
       than two waived rows, on more than two rows that are neither killed
       nor proved (waived and survived together) and on a row that could
       not run.
   * - ``test-long``
     - no
     - Top-level tests too long for ``make ci`` (``dv/tests/long.list``).
       These are the 1080-line frames of the 1080p480 raster tests, whose
       CI lines run 256 active lines (``throughput``, ``traffic`` 50, 53,
       55, 58 and 59, ``write_stall``, ``fft_busy`` 61 and 63,
       ``pan_reads``), the pans ``traffic`` 51, 52, 56 and 57, which have
       no 256-line line in CI, 30 frames of ``back_to_back`` 401, which CI
       runs for 12, 1920 x 1080 back to back for 12 and 48 frames (402 and
       404) and the 2160p120 engine load (``fft_busy`` 62).
   * - ``model``
     - no
     - The Murphi models of the cache protocol (``model-<name>``) and the
       cache trace model. It needs the rumur package.
   * - ``synth``
     - no
     - OpenROAD-flow-scripts synthesis of every unit as its own top at the
       default parameters and 320 MHz, with area, cells, flip-flops, macro
       bits and the worst setup path at the slow corner per unit.
       ``synth-unit-<unit>`` runs one unit, ``synth-top`` the whole design,
       ``synth-top-min`` the whole design at the min build, and
       ``synth-summary`` prints the table.
   * - ``synth-cache``
     - no
     - Yosys generic synthesis of the cache alone, cells per instance
       (``dv/unit/cache/cache.mk``).
   * - ``pnr``
     - no
     - The stock OpenROAD flow on ASAP7 with ``syn/config.mk`` and
       ``syn/constraint.sdc``, at 320 MHz with the port timing budget of
       the interface specification (section Ports) and the WC and BC
       corners. It runs the units below
       50,000 cells as their own tops at the default parameters
       (``PNR_UNITS``, one ``pnr-run-<unit>`` each), to the end of routing
       or to ``PNR_UNIT_STAGE``. ``pnr-min`` runs the larger units with
       parameters at the min build (``PNR_MIN_UNITS``).
       ``syn/pnr_report.tcl`` reads the last stage of each, and the summary
       gives the stage, setup and hold WNS and TNS at both corners, core
       area, utilization, macros and router violations. It fails on a
       missing report, an unparsed line or a unit not closed.
   * - ``pnr-top``
     - no
     - The same flow on the whole design, as far as ``PNR_TOP_STAGE``
       (global route by default), because at about 1.3 million cells the
       design cannot be routed in this machine's memory. Its 285 macros are
       placed in shelves by unit by ``syn/macro_place.tcl``.
   * - ``gate-x``
     - no
     - The netlist of ``synth-top-min`` in Icarus Verilog from X, with the
       platform's ASAP7 cell models and the macro models of
       ``rtl/common/macros``, held in reset for 16 clocks with idle peers
       (``dv/gate``). It fails when a valid or ready of either bus,
       ``pready`` or ``irq`` is unknown in the 256 clocks after reset, or
       when an output that the interface specification gives as low after
       reset is not low.
   * - ``gate-test``
     - no
     - One top-level test (``GATE_TEST``, by default ``pan`` seed 39, four
       frames of 640 x 128 panned by (7, -1) half pixels) on the same
       netlist under Verilator, against the model. The testbench is the
       top-level one with the port checkers of the AXI, stream and APB
       ports and without the unit checkers, which bind into RTL modules.

The gate-level targets simulate the standard cells from the ASAP7 models
that OpenROAD-flow-scripts installs in
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. These are the unmodified
Verilog models of the asap7sc7p5t_28 library
(github.com/The-OpenROAD-Project/asap7sc7p5t_28, folder ``Verilog``) with
the flow's own ``empty.v`` and ``dff.v``. Icarus reads every ``*RVT*.v``
file and ``empty.v``. Verilator reads the same files without
``asap7sc7p5t_SEQ_RVT_TT_220101.v`` and takes the flip-flops from ``dff.v``
instead, because it does not run the UDP tables of the sequential cells.
The macros are simulated from ``rtl/common/macros``. No cell model is kept
in the repository.

Measured results
----------------

Every figure was measured on the default parameters (1920 pixels,
``CACHE_KB`` 64, 24 reads) unless its row says otherwise, by the make target
named in its row. The 1080p480 runs use the raster build. Unless its row
names another tree, a figure was measured on this tree. The 1,080-line
figures were measured on earlier trees, those other than ``traffic`` 59
when those lines were part of ``make test``. They now run unchanged in
``make test-long`` and were not run again, and ``make test`` runs the same
sequences on 256 active lines. The figures of ``make ci`` (coverage,
mutants, the processor time ratio and the time of ``.ci/run``) are the last
measured ones, of main at 7f34674, and the run of this tree is given in the
README. A missed target is described under Known issues.

Rate
~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Input held off at the 1080p480 raster (2200 x 1125 samples, 480
       beats per 592.6-clock line), 128-clock read latency, no output
       backpressure
     - never, four pixels per clock sustained
     - On 256 active lines, never in the three frames of the (+4, +2)
       pan of ``throughput`` and of ``traffic`` 50 to 53 and 55 to 58,
       nor in the three frames of the still object on a (+24, -12) pixel
       pan (``static_pan`` 90), and at full size never on the
       multi-object sequence (``traffic`` 54). On ``throughput`` the line
       buffer held at most 16 of 20 slots, with 7.56 reads in flight on
       average and 24 at most
     - ``make test`` (tests ``throughput`` with ``+PERF``, ``traffic``
       50, 53, 55 and 58 on 256 lines, ``traffic`` 54 and ``static_pan``
       90). ``traffic`` 51, 52, 56 and 57 were run by hand on 256 lines
       before they moved to ``make test-long``
   * - The same on the range-limit objects, 256 active lines, five
       frames
     - never, four pixels per clock sustained
     - held off for 47,409, 67,477 and 64,394 clocks in frames 2 to 4,
       missed (see the known issues). 49.9 clocks per block in frame 3
       against 39.5, of which 30.7 search, 8.2 luma fill and 8.9 luma
       fill behind the read limit (Reference tile cache document, section
       Clocks by cause)
     - ``make test`` (test ``traffic``, seed 59, ``+PERF``)
   * - The same on 1,080 active lines
     - never, four pixels per clock sustained
     - never in the three frames of each of these sequences, the (+4,
       +2) pan of ``throughput``, the (+8, +4), (+8, +5), (+8, +6) and
       (+8, +7) pans (``traffic`` 50 to 53), the multi-object sequence
       (54) and the (0, +24), (0, -24), (+24, -24) and (-16, +24) pans
       (55 to 58). Missed on the range-limit objects (``traffic`` 59),
       held off on an earlier tree for 300,468, 286,133 and 254,824 clocks in
       frames 2 to 4, at 49.8 clocks per block in frame 3, 16.15 cache
       reads in flight on average and 3.97 beats a read (see the known
       issues). On ``throughput`` the line buffer held at most 16 of 20
       slots, with 8.43 reads in flight on average and 24 at most
     - ``make test-long`` (tests ``throughput`` with ``+PERF`` and
       ``traffic`` 50 to 59)
   * - Input held off on ten searched frames of the narrowest sustained
       width, 640 x 256 at the 1080p480 line period and blanking scaled
       to the frame
     - never
     - never, ERROR 0
     - ``make test`` (test ``narrow``, seed 70)
   * - Input held off below that width, 128 x 256 and 128 x 128
     - allowed, no pixel lost, no ERROR bit from the hold-off
     - 73,412 clocks at 128 x 256 with ERROR 0, and at 128 x 128
       PEAK_LATE alone, whose one window row leaves the peaks to their
       own timing. Every beat matched the model
     - ``make test`` (test ``narrow``, seeds 71 and 79)
   * - Cache unit testbench, full-load stream of a pan with four moving
       objects at 128-clock fill latency
     - 41 clocks per block or less
     - 52.5 clocks per block, missed (see the known issues), of which
       20.2 wait on luma fills, 20.5 on chroma fills, 5.4 on search reads,
       3.1 on chroma lookups, 2.4 on MC reads and 0.8 on others. 0.465
       fill beats per clock, 2.03 frame sizes, 1.55 lines a read and
       13.64 reads in flight on average. 50.4 clocks per block on the
       large build, missed, and 176.7 on the small build, which has no
       target
     - ``make test-cache`` (test ``full_load``, seeds 110 to 112)
   * - FFT engine busy share at the 1080p480 raster (30 windows a frame
       of 1920 x 256, 120 of 1920 x 1080)
     - fits the frame time
     - 85.1% of the 157,630-clock frame of 256 lines, 4,473 clocks per
       window, and 80.5% of the 666,667-clock frame of 1,080 lines,
       about 129,700 clocks to spare, 4,475 clocks per window at most on
       average
     - ``make test`` (test ``fft_busy``, seed 61, 256 lines) and
       ``make test-long`` (1,080 lines)
   * - FFT engine busy share at 2160p120 (480 windows a frame,
       4096-pixel build)
     - fits the frame time
     - 79.9% of the 2,666,667-clock frame, about 536,610 clocks to
       spare, 4,438 clocks per window. Not run again on the current RTL
     - ``make test-long`` (test ``fft_busy``, seed 62)
   * - Longest memory write stall absorbed at the 1080p480 raster
       without holding off the input
     - stated by the specification
     - 4,480 and 4,520 clocks pass, from line 131 of 256 lines (at 4,480
       at most 69 of 128 decimated luma beats queued and the line buffer
       at most 18 of 20 slots) and from line 515 of 1,080. The longest
       has not been measured again
     - ``make test`` (tests ``write_stall``, seeds 60 and 61, 256 lines)
       and ``make test-long`` (1,080 lines)

Reference read traffic
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Reference read traffic on global pans at the four vertical phases
       mod 4
     - at most 1.35 frame sizes
     - 1.231, 1.177, 1.175 and 1.310 frame sizes on the (+8, +4) to (+8,
       +7) pans of 1920 x 256, and 1.240, 1.188, 1.187 and 1.328 on 1920
       x 1080 (an earlier tree)
     - ``make test`` (tests ``traffic``, seeds 50 and 53, 256 lines, 51
       and 52 run by hand) and ``make test-long`` (1,080 lines)
   * - Reference read traffic on vertical and diagonal pans of 24 lines
     - at most 1.35 frame sizes
     - 1.207, 1.158, 1.153 and 1.301 frame sizes on the (0, +24), (0,
       -24), (+24, -24) and (-16, +24) pans of 1920 x 256, and 1.232,
       1.197, 1.208 and 1.283 on 1920 x 1080 (an earlier tree)
     - ``make test`` (tests ``traffic``, seeds 55 and 58, 256 lines, 56
       and 57 run by hand) and ``make test-long`` (1,080 lines)
   * - Reference read traffic of a 96 x 64 still object on a (+24, -12)
       pixel pan of 1920 x 256 at the 1080p480 raster, three frames
     - at most 1.35 frame sizes
     - 1.226 frame sizes
     - ``make test`` (test ``static_pan``, seed 90)
   * - Reference read traffic on a multi-object sequence
     - at most 2.5 frame sizes
     - 1.393 frame sizes
     - ``make test`` (test ``traffic``, seed 54)
   * - Reference read traffic on twelve objects moving by the vector
       range limits, five frames
     - at least 2 and at most 2.5 frame sizes
     - 2.250 frame sizes and 3.99 beats a read on 1920 x 256. On 1920 x
       1080, 3.97 beats a read and 16.15 cache reads in flight on
       average, and 2.290 frame sizes with 16.51 reads in flight and 24
       at most on an earlier tree. With three frames the 256-line run
       reaches only 1.909 frame sizes
     - ``make test`` (test ``traffic``, seed 59, 256 lines) and
       ``make test-long`` (1,080 lines)
   * - Reference reads of a whole tile plane or more (six beats or more)
     - reported
     - On 1920 x 1080, 37.0%, 24.4%, 21.7% and 15.3% of the reads
       (54.6%, 39.5%, 35.8% and 26.7% of their beats) on ``traffic`` 50
       to 53, 30.2% (47.0%) on the multi-object sequence, 11.6% to 16.6%
       (21.0% to 28.6%) on the 24-line pans and 30.2% (47.2%) on the
       range-limit objects. On 1920 x 256, 36.9% (54.5%) on ``traffic``
       50 and 15.7% (27.3%) on 53
     - ``make test-long`` (tests ``traffic``, seeds 50 to 59) and
       ``make test`` (256 lines)

Filter, vectors and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - PSNR gain after eight frames at sigma 32, 256 x 128 textured pan
       of (3, 1) pixels a frame
     - at least 6 dB
     - 7.10 dB (42.28 dB in, 49.38 dB out)
     - ``make test`` (test ``filter_pan``, seed 4)
   * - The same on a half-pel pan of (2.5, 1.5) pixels a frame of the
       same texture, half-pixel frames made by 2 x 2 averaging
     - at least 6 dB
     - 1.92 dB with the half-pel correction (1.55 dB without it), missed
       (see the known issues)
     - ``make test`` (test ``filter_pan``, seed 43)
   * - The same on a band-limited texture (luma up to 1/8 of the
       sampling rate) panned by (3, 1), (2.5, 1.5), (0.5, 0.5) and
       (-1.5, 2.5) pixels a frame on 256 x 128, by (7.5, -3.5) on 512 x
       256, and by (4.5, 0), (-1, 2.5) and (-3.5, -1.5) on 256 x 128
     - at least 6 dB
     - 7.10 dB on the integer pan. With the half-pel correction 4.90,
       5.11, 5.53 and 4.64 dB on the half-pel pans, missed, and 5.26,
       6.24 and 4.85 dB on the last three, of which only the (-1, 2.5)
       pan meets the target. Without the correction 2.57, 2.47, 3.14,
       2.41, 3.36, 4.55 and 2.54 dB (see the known issues)
     - ``make test`` (test ``band_pan``, seeds 70 to 74 and 80 to 82)
   * - The same and the vectors within half a pixel, counted apart for a
       96 x 64 textured object standing still at the centre of 512 x 256
       and for the band-limited background panned by (3.5, 1.5) or (4,
       2) pixels a frame
     - at least 6 dB and 95% in each region
     - On the (4, 2) pan the object 7.52 dB and 100%, the background
       6.74 dB and 100%, met. On the (3.5, 1.5) pan the object 6.83 dB
       and 100%, the background 5.58 dB and 100%, missed on the
       background (see the known issues)
     - ``make test`` (test ``tracked_player``, seeds 84 and 83, raster
       build)
   * - The same with the object moving by (+3, +1) pixels a frame
       against a (2.5, 1.5) pixel pan
     - at least 6 dB and 95% in each region
     - the object 6.10 dB and the background 5.62 dB, every vector
       right, missed on the background (see the known issues)
     - ``make test`` (test ``tracked_player``, seed 85)
   * - A 96 x 64 still object on a (+24, -12) pixel pan of 1920 x 256,
       three frames, frame 0 restarted
     - at least 95% of vectors in each region
     - the object 100% in frames 1 and 2, the background 100% in frame
       2. The 300 background blocks whose source leaves the frame are
       reported (57.3%) and not judged
     - ``make test`` (test ``static_pan``, seed 90, raster build)
   * - Vectors within half a pixel on a (1, -1) pixel pan
     - at least 95%
     - 100% of the blocks of the fifth frame
     - ``make test`` (test ``pan``, seed 91)
   * - Gain and vectors of a flat, still, noisy picture at sigma 32
     - at least 6 dB and 95%
     - 10.68 dB with 87.9% of the blocks corrected, but only 21.1% of
       the vectors within half a pixel of zero, missed (see the known
       issues)
     - ``make test`` (test ``flat_still``, seed 89)
   * - STRENGTH at the ends of its fields on a half-pel pan (K_MIN,
       K_MAX and CHROMA_GAIN)
     - no output sample changed where every gain is 128, 95% of the
       vectors within half a pixel, no PSNR target
     - passed. A gain of 4.05 dB at K_MIN = K_MAX = 0, no sample changed
       at 128/128, and a gain of 4.97 dB at 0/255/255
     - ``make test`` (test ``strength_pan``, seeds 86 to 88)
   * - The same, pan with peaks taken after a restart and after a cut
     - at least 6 dB
     - 6.52 and 6.53 dB
     - ``make test`` (test ``pan_restart``, seed 45)
   * - Vectors within half a pixel of the true motion after eight frames
     - at least 95%
     - 100% on both ``filter_pan`` pans and on ``band_pan`` 70 to 74 and
       80 to 82, 99.1% and 98.8% on ``pan_restart``
     - ``make test`` (tests ``filter_pan``, ``band_pan``,
       ``pan_restart``)
   * - Scene cuts, vectors within half a pixel and the PSNR floor on
       half-pel pans of 256 x 128 grid textures not smoothed (scale 0.32
       to 1.0), smoothed once (2.33 to 4.0) and twice (2.5 to 3.75)
     - no scene cut, at least 95%, no frame below its input
     - no scene cut on any pan, at most 18 low blocks in the first frame
       with peaks, 96.5% to 100% of the vectors of the last frame (98.8%,
       96.5%, 98.8%, 98.4%, 98.8% and 98.8% without smoothing, 100% on the
       others). Frames 0.00 dB below their input on the textures of scale
       0.85 and 1.0 not smoothed and on every texture smoothed once,
       missed (see the known issues)
     - ``make test`` (test ``texture_pan``, seeds 160 to 165, 170 to 175
       and 180 to 182)
   * - Real cuts between grid textures, to and from a flat picture, in
       frame 3, 4 or 5 of a half-pel pan
     - declared in the frame of the change
     - declared on 14 of 15, with 174 to 256 low blocks in the cut frame.
       Missed between two textures of scale 0.5 not smoothed, 106 low
       blocks against 128 (see the known issues)
     - ``make test`` (test ``texture_cut``, seeds 190 to 200 and 202 to
       205)
   * - Noise sigma from the spread of the published histogram, static
       flat and 25%-contrast textured scenes at sigma 16, 32 and 48
     - the input sigma within the tolerance of the test (2.57, 3.37 and
       4.17 codes)
     - 15.81, 31.57 and 48.02 (flat), 15.70, 31.82 and 47.77 (textured),
       every block counted, HIST equal to the model
     - ``make test`` (test ``hist_sigma``, seeds 73 to 78)
   * - A scene cut, a vector read error in the restarted frame and
       SLVERR on a reference read in the frame after it
     - the restarted frame reads no reference, vectors or peaks
     - 0 bytes read from the errored vector slot, 0 peak requests, 14
       blocks of the next frame degraded, ERROR shows REF_READ alone
     - ``make test`` (test ``cut_errors``, seed 72)

Transforms
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - FFT SQNR against double precision, lowest window of each stimulus
       class
     - at least 60 dB
     - 69.4 dB (impulse), 74.2 dB (textured), 77.3 dB (low level), 78.8
       dB (random), 80.9 dB (full scale), exact (constant). The inverse
       path reaches at least 74.9 dB
     - ``make test`` (``test-numpy``)
   * - First phase-correlation peak against double precision on clean
       integer and sub-pixel shifts
     - within half a pel
     - within 0.5 half pel on every clear peak
     - ``make test`` (``test-numpy``)

Implementation
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - SRAM macro capacity
     - at most 1.75 Mbit, read as 1,835,008 bits (1.75 x 2\ :sup:`20`)
     - 1,835,008 bits in 307 macros on main at db34e8d, exactly the
       budget, which the table of the Memories document gives as well
     - ``make synth-top``, and the Memories document
   * - Worst setup slack of the whole design at the slow corner, before
       placement, 320 MHz, data pins only
     - at least 0
     - +1,067.3 ps over 43 logic levels on main at db34e8d, from the
       cache's frame width register (``u_cache/width``) to the luma port's
       error flag (``u_cache/u_luma_port/u_wait.errored``), with every
       unit met. Mapped with the ABC speed script
     - ``make synth-top``
   * - Worst setup slack of the filter with its register files, slow
       corner, before placement
     - at least 0
     - +1,648.1 ps (+1,616.8 ps before the register files)
     - ``make synth-unit-tsh_filter``
   * - Layout of the whole design, 320 MHz, WC and BC corners
     - no negative setup or hold slack at either corner
     - floorplan only, not placed. Without wires and with only the
       drivers of overloaded nets sized, setup +1,266.8 ps (WC) and
       +1,845.7 ps (BC), hold +47.9 ps (WC) and -1.9 ps (BC, 384.5 ps in
       all, see the known issues), core 596,835.0 um\ :sup:`2` at 40.5%
       utilization, 285 macros
     - ``make pnr-top``
   * - Layout of every unit, whole below 50,000 cells, at the min build
       or by sub-modules above, 320 MHz, slow (WC) and fast (BC) corners,
       port timing budget of the interface specification
     - routed, no DRC, no negative setup or hold slack
     - the statistics unit, the writer and the AXI arbiter (4ef7d5b) and
       the ingress and control (48c7e26) routed with no DRC and no
       negative slack: setup +759.9 / +1,610.5, +482.4 / +1,604.8,
       +965.6 / +1,419.7, +640.7 / +1,289.8 and +588.5 / +1,277.2 ps, hold
       +74.9 / +11.8, +75.1 / +33.5, +77.0 / +15.3, +96.3 / +2.8 and
       +99.9 / +23.5 ps (WC / BC). The larger units have no layout, missed
       (see Layout and Known issues)
     - ``make pnr``

Verification and CI
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Line and branch coverage of ``rtl/``
     - at least 90% each
     - 98.7% of 1,054 line points and 97.2% of 1,994 branch points,
       every unit at 91.6% or more, 63 of the 68 cover points then listed
       hit, on main at 7f34674 (see the known issues). The run of this
       tree is given in the README
     - ``make coverage``
   * - Test mutants of ``dv/mutants/mutants.tsv`` killed or proved
       equivalent
     - every mutant, at most two waived
     - 33 killed, 3 proved equivalent, 2 waived, 0 survived and 0 not
       run of 38, on main at 7f34674. The run of this tree is given in
       the README
     - ``make mutants``
   * - Processor time of ``make ci`` against ``pan`` seed 32 of the same
       run
     - at most 100 times
     - 213.8 times on main at 7f34674, missed. 13,427.3 s against 62.8 s
       for ``pan`` 32, of which the testbench builds 2,588.7 s,
       ``test-top`` 5,609.8 s, ``mutants`` 2,397.2 s, ``formal`` 974.4 s
       and ``elab`` 891.9 s (see the known issues). The run of this tree
       is given in the README
     - ``make ci``
   * - ``.ci/run`` on a clean clone, empty HOME
     - at most 35 minutes on 8 cores, and under 100 minutes on 2
     - Passed in 41.0 minutes on 6 cores (``taskset -c 0-5``) on main at
       7f34674, with a layout and two syntheses running on the other two
       cores. Not timed on 2 cores, and at 13,427 s of processor time it
       cannot take less than about 112 minutes, missed (see the known
       issues). The run of this tree is given in the README
     - ``.ci/run``

Synthesis
---------

The table gives the standard-cell area per unit at the slow corner, before
placement, from one run of ``make synth-top`` on main at db34e8d, whose RTL
differs from main only in the decision stage of the matcher, which there
formed the detail gate with one more register. That run synthesizes the whole design with the unit
hierarchy kept and maps it with the ABC speed script, in 50 minutes at two
threads. Every unit met 320 MHz, and the worst setup slack is +1,067.3 ps
over 43 levels, from ``u_cache/width`` to the luma port's
``u_wait.errored``. The flow flattens a unit whose own logic is below its
keep size into the top, so the rows of the filter, the matcher, the
ingress, control, the writer and the arbiter add up the rows of their
sub-units in the report (``syn/summary.py --instances``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Area (um\ :sup:`2`)
     - Cells
     - Flip-flops
     - Macros
     - Macro bits
   * - tsh_cache
     - 51,659.5
     - 435,798
     - 37,704
     - 78
     - 500,352
   * - tsh_filter
     - 17,238.2
     - 126,361
     - 18,483
     - 26
     - 65,152
   * - tsh_corr
     - 14,348.0
     - 108,829
     - 14,141
     - 34
     - 155,648
   * - tsh_mcfetch
     - 12,434.1
     - 91,368
     - 13,528
     - 7
     - 28,672
   * - tsh_matcher
     - 11,179.0
     - 79,129
     - 13,646
     - 4
     - 5,888
   * - tsh_linebuf
     - 8,504.9
     - 85,718
     - 2,961
     - 120
     - 983,040
   * - tsh_search
     - 7,297.3
     - 56,385
     - 5,757
     - 0
     - 0
   * - tsh_fft
     - 6,580.0
     - 52,818
     - 4,023
     - 32
     - 47,104
   * - tsh_ingress
     - 4,318.7
     - 30,644
     - 5,738
     - 5
     - 40,960
   * - tsh_ctrl
     - 3,753.9
     - 27,081
     - 4,279
     - 0
     - 0
   * - tsh_writer
     - 3,671.7
     - 28,023
     - 4,094
     - 0
     - 0
   * - tsh_stats
     - 1,727.1
     - 13,259
     - 1,769
     - 1
     - 8,192
   * - tsh_axi_arb
     - 1,218.9
     - 9,408
     - 1,375
     - 0
     - 0
   * - top's own logic
     - 284.7
     - 1,789
     - 441
     - 0
     - 0
   * - Total
     - 144,216.1
     - 1,146,610
     - 127,939
     - 307
     - 1,835,008

Synthesized alone at the slow corner (``make synth-unit-tsh_matcher``,
RTL of main), the matcher has 11,168.8 um\ :sup:`2` and 13,643
flip-flops, with a worst setup slack of +1,297.4 ps on the path through
``u_above/final_col``. Its decision stage takes 1,634.6 um\ :sup:`2`. The search alone
(``make synth-unit-tsh_search``, RTL of main) has 7,383.1 um\ :sup:`2`,
57,035 cells and 5,758 flip-flops, with +1,418.1 ps.

The 307 macros hold 1,835,008 bits, which is the SRAM budget read as
1.75 × 2\ :sup:`20` bits. The filter's 26 macros include its prediction ring
and luma store in register-file macros (18 and 4 ``fakeregfile_32x46``).
The correlation unit's DEC staging buffer (16 x 256, exactly 4,096 bits)
stays in flip-flops, about 21,800 cells, because the RAM wrapper keeps
arrays of at most 4,096 bits in flip-flops and the SRAM budget has no room
left. The tiling run of ``make test-ram`` checks the shapes of the filter's
macros.

Layout
------

Every unit is laid out as its own top with ``syn/config.mk`` and
``syn/constraint.sdc``, at 320 MHz with the WC and BC corners and the port
timing budget of the interface specification (section Ports), by
``make pnr-run-<unit>`` of ``make pnr``. Units below 50,000 cells are run
whole at the default parameters. The larger units are to be run at the min
build, and those still past 50,000 cells there by their sub-modules as their
own tops. The slacks are in ps and are taken at the last stage reached, after
global routing with its parasitics or from the detailed route. Cells are the
standard cells of the layout without tap cells, hold buffers included. DRC is
the number of router violations left after detailed routing. The tree is the
commit whose RTL and scripts were laid out.

Because an input may change right after the clock edge, every flip-flop
that an input reaches needs about the clock tree's insertion delay in hold
buffers. After the clock tree of the arbiter this delay is 133 ps to 269 ps
at WC, and before repair its hold slack from the inputs is -215.5 ps (WC)
and -164.5 ps (BC). The repair after the clock tree and after the global
route takes the platform's hold buffers (HB1xp67 to HB4xp67) and may insert
as many buffers as the design has instances (``syn/hold_repair.tcl``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Tree
     - Stage reached
     - Cells
     - Cell area (um\ :sup:`2`)
     - Setup WNS WC / BC
     - Hold WNS WC / BC
     - Hold buffers
     - DRC
   * - tsh_ingress
     - whole, default, placement density 0.45
     - 48c7e26
     - finish, every net routed. Global route without overflow at 15.8% of
       the resource
     - 32,382
     - 4,647.5
     - +640.7 / +1,289.8
     - +96.3 / +2.8
     - 1,478, hold repaired
     - 0
   * - tsh_axi_arb
     - whole, default
     - 4ef7d5b
     - finish, every net routed. Global route without overflow at 13.3%
       of the resource
     - 15,817
     - 1,843.7
     - +965.6 / +1,419.7
     - +77.0 / +15.3
     - 4,364, hold repaired
     - 0
   * - tsh_writer
     - whole, default, 15% utilization
     - 4ef7d5b
     - finish, every net routed. Global route without overflow at 8.9% of
       the resource
     - 37,106
     - 4,625.0
     - +482.4 / +1,604.8
     - +75.1 / +33.5
     - 7,016, hold repaired
     - 0
   * - tsh_ctrl
     - whole, default, 25% utilization
     - 48c7e26
     - finish, every net routed. Global route without overflow at 16.0% of
       the resource. At 40% it stopped at pin placement (2,000 positions
       for 2,385 pins)
     - 27,156
     - 3,819.6
     - +588.5 / +1,277.2
     - +99.9 / +23.5
     - 375, hold repaired
     - 0
   * - tsh_stats
     - whole, default
     - 4ef7d5b
     - finish, every net routed. Global route without overflow at 9.5% of
       the resource
     - 14,123
     - 1,879.3
     - +759.9 / +1,610.5
     - +74.9 / +11.8
     - 1,141, hold repaired
     - 0
   * - tsh_search
     - sub-modules (55,529 cells at every size)
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_fft
     - sub-modules (52,836 cells at every size)
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_linebuf
     - min build
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_matcher
     - min build
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_mcfetch
     - sub-modules (91,426 cells at every size)
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_corr
     - min build
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_filter
     - min build
     -
     - not run
     -
     -
     -
     -
     -
     -
   * - tsh_cache
     - min build
     -
     - not run
     -
     -
     -
     -
     -
     -

The RTL of the statistics unit, the writer and the arbiter is the same at
4ef7d5b and on main, and that of the ingress and control at 48c7e26 and on
main, whose later changes are in the matcher. The setup TNS is 0.0 at both
corners in every run listed, and so is the hold TNS. The flow's own finish
report, timed after parasitic extraction, gives a worst setup slack at WC of
+670.0 ps for the ingress and +632.1 ps for control. The detailed route of
the ingress took about 32 minutes and 11.3 GB at three threads, and the
whole flow of control 55 minutes.
The core utilization of the writer, the statistics unit and the arbiter is
lowered because their pins need a wider die perimeter than their cells do.
The ingress and control place their pins four tracks apart, and the writer
at the default spacing (see Known issues). The search
engine, the FFT engine and the MC fetch have no parameter of the build, so
their size is the same at the min build. The search engine's earlier global
route (75,478 cells then) ended unfinished in detailed routing and is not
repeated whole.


Known issues
------------

Each entry is a feature not yet complete, a target not yet met or measured,
or a weakness found and left, with its reason. The top-level tests that fail
for these reasons are listed in ``dv/tests/known_failures.list``, and the
cache unit tests in ``dv/unit/cache/known_failures.list``, so they run in
every ``make test`` and are reported as failures without failing it.

Targets missed
~~~~~~~~~~~~~~

* Most half-pel pans miss the 6 dB PSNR gain although every vector is right,
  because the bilinear half-pel prediction attenuates the texture and the
  loss builds up in the recursion (``filter_pan`` 43, ``band_pan`` 71 to 74,
  80 and 82). These are known failures. The band-limited pans (``band_pan``
  seeds 71 to 74) gain 4.90, 5.11, 5.53 and 4.64 dB, two pans of further
  textures (``band_pan`` seeds 80 and 82) 5.26 and 4.85 dB, and the pan
  whose half-pixel frames are 2 x 2 averages of a texture with pixel-scale
  detail (``filter_pan`` seed 43) 1.92 dB. The third new pan (``band_pan``
  seed 81) gains 6.24 dB, and the integer pans 7.10 dB each.

  The bilinear half-pel prediction that the requirements fix attenuates the
  texture by less than one sigma a frame (0.85 at 1/8 cycle in both axes),
  and the attenuated output becomes the next reference. The filter corrects
  the luma prediction of half-pel blocks by the smoothed signed error, cored
  by half of sigma (see the interface specification, section Filter).
  Without the correction the same pans gained 2.57, 2.47, 3.14, 2.41, 3.36,
  4.55, 2.54 and 1.55 dB. On a flat, still, noisy picture whose blocks take
  half-pel vectors the correction passes part of the noise into the
  prediction, and ``flat_still`` 89 gains 10.68 dB with 87.9% of its blocks
  corrected (see below). In a prototype of the reference model, coring by a
  quarter of sigma gave up to 0.4 dB more on the pans and 2.2 dB less on
  the flat picture. Taking the gain from the error that the correction
  leaves gave about 0.4 dB more on the pans but let an object moving against
  the pan smear. With bilinear interpolation a band limit of about 1/16 of
  the sampling rate is needed for the (2.5, 1.5) pan to reach 6 dB. The
  figures come from the lines of the test list run on the raster build,
  which has the same parameters. ``pan_restart`` and the half-pel lines of
  ``pan`` were not run again with the correction.

* Textured half-pel pans of (3.5, 0.5), (−2.5, 1.5), (3.5, 1.5) and
  (−3.5, 0.5) pixels a frame, whose half-pixel frames are 2 × 2 means of a
  texture on a grid of twice the resolution, gain 0.13, 0.16, 0.15 and
  0.17 dB after eight filtered frames (``halfpel_pan`` raster 130 to 133,
  known failures, ``make test`` on main at bb7e693), and the (−2.5, 1.5)
  and (−1.5, −1.5) pixel pans 0.15 and 0.16 dB (``halfpel_pan`` 7 and 14).
  No scene cut is declared, every vector is right and no frame leaves below
  its input. The bilinear interpolation error of this texture exceeds the
  noise, so the gain confidence stays low and keeps *k* near 128 (see the
  interface specification, section Confidence and block mode). Their first
  frame, which is searched without peaks and has every block in FALLBACK
  mode, leaves at its input (0.00 dB), because the gain of a FALLBACK block
  in a window without a valid peak is gated by the gain confidences of its
  two predictions (see the interface specification, section Filter).

* The half-pel pans of the grid texture not smoothed at scale 0.85 and 1.0
  and of every texture smoothed once (scale 2.33 to 4.0) leave some frames
  below their input by 0.00 dB as printed, a hundredth of a dB or less
  (``texture_pan`` 164, 165 and 170 to 175, known failures of the PSNR
  floor).
  Their gain is about 0 dB for the reason of the detailed half-pel pans
  above. The interpolation error exceeds the noise, so the gain confidence
  keeps *k* near 128, and the few filtered blocks leave marginally below
  their input. Every other target of these runs is met, with no scene cut
  and 96.5% to 100% of the vectors right.

* A cut in frame 5 between two independent grid textures of scale 0.5, not
  smoothed, is not declared (``texture_cut`` raster 203, a known failure
  of the cut detection), because its cut frame has 106 low blocks against the 128
  of CUT_FRAC 128. On a texture with detail at the half-pixel scale an
  unrelated block reaches the same ratio of *x* to *d* as a right match and
  is rated confident where its SAD surface shows a minimum (see the
  interface specification, section Confidence and block mode, and the
  design review, section Half-pel confidence against the block's detail).
  The other 14 lines of ``texture_cut`` are declared in their cut frame
  with 174 to 256 low blocks. In reference-model runs of real cuts in frame
  4 (256 × 128, the grid construction of ``texture_pan``), 269 of the 276
  cuts that any rule can detect are declared, the lowest declared cut frame
  at 145 low blocks. The seven missed are two each from scale 0.32 to 0.32,
  from 0.23 to 0.32 and from 0.67 to 0.67, and one from a texture smoothed
  once at scale 1.0 to one not smoothed at 0.67. A detail factor of 7/16
  declares 266 of them, and factors of 12/32 and 11/32 cut one and 11 of
  the pans.

* In reference-model runs of the construction of ``texture_pan`` over 24
  pans and several seeds, 10 of the 624 pans of textures not smoothed
  (scale 0.32 to 1.0) end with 93.0% to 94.9% of their vectors right,
  against 95%. The search sets this figure. In the first frame with peaks
  it takes a noise peak or the integer peak next to the motion, and only
  19 to 54 of the 256 blocks end right, and the same pans under the rule
  without the detail term and with cuts disabled end within 0.8% of it.
  None of those pans is cut, and their worst frame has 95 low blocks
  against 128. The textures smoothed once or twice have no pan below 95%
  and at most 8 low blocks, and the grid textures of ``halfpel_pan`` and
  ``band_pan`` at most 2 and 53.

* The tracked-player sequence on a (3.5, 1.5) pixel pan misses the gain of
  its half-pel background (5.58 dB, every vector right), for the same reason
  (``tracked_player`` 83). It is a known failure on the raster build. The
  background gained 3.13 dB without the half-pel correction, and the still
  object gains 6.83 dB with 100% of its vectors right. On the (4, 2) pixel
  pan (``tracked_player`` 84) both regions meet both targets, the object
  with 7.52 dB and the background with 6.74 dB, 100% of the vectors right in
  each. Its object blocks are at rest and keep the zero vector (see the
  interface specification, section Search). The 28 blocks on the object's edge are reported and not
  judged.

* An object moving by (+3, +1) pixels a frame against a (2.5, 1.5) pixel
  half-pel pan gains 5.62 dB on the background, with every vector right
  (``tracked_player`` 85). It is a known failure on the raster build. The
  background misses for the reason of the half-pel pans. The object gains
  6.10 dB. The test covers the gain of the half-pel correction at
  the edges of an object moving against the pan (see the design review,
  section Half-pel correction).

* The half step from *b* = *c* ± 2 goes back towards *c* on every strictly
  convex cost curve, because *K* − *R* is then below *L* − *K*, so a best
  candidate two pixels off the motion ends a pixel off. A reviewer's model
  reached the motion from 4 half pixels off in 53% of the blocks of a medium
  texture with the rule and 88% with a test at the vertex of the parabola
  through *L*, *K* and *R*. The change is not built (see the design review,
  section Candidate merge).
* A flat, still, noisy picture gains 10.68 dB with the half-pel correction,
  but only 21.1% of its vectors lie within half a pixel of zero, because
  nothing in a flat picture fixes the vector (``flat_still`` 89). It is a
  known failure on the default build. The bilinear prediction averages the
  reference noise, so most blocks take half-pel vectors, and 87.9% of the
  blocks are corrected.

* Frames of 1920 x 256 back to back (``back_to_back`` 401) are held off for
  about 9,375 clocks a frame from frame 10 and their peaks are late from
  frame 9, because the correlation runs about one frame behind the input.
  The frames arrive at one beat a clock, and late peaks are not used. The
  sequence is a (+8, +4) pan of 30 frames in ``make test-long`` and 12 in
  ``make test``, and a frame takes about 132,300 clocks. Late windows grow
  from 3 in frame 2 to all 30 from frame 9 (746 in all, ERROR shows
  PEAK_LATE alone). The specification allows this for frames of few window
  rows (see the interface specification, section Sustained rate), but such a
  sequence is not motion compensated from the peaks. At 1920 x 1080 (seed
  402 of ``make test-long``) the input is held off for about 10,190 clocks a
  frame from frame 7 and no window is late, and 48 such frames (seed 404 of
  ``make test-long``) pass with 442,030 clocks held off in all and no window
  late.

* The range-limit objects hold the input off for 47,409, 67,477 and 64,394
  clocks in frames 2 to 4 of 256 lines and for 300,468, 286,133 and 254,824
  clocks at 1,080 lines (``traffic`` 59), because the read IDs limit the
  fill at about 1.33 lines a read and the sequence needs more than the 2.2
  frame sizes that carries. It is a known failure in ``make test`` (256
  lines, five frames, ``+PERF``) and in ``make test-long``. The 256-line run
  reads 2.250 frame sizes at 3.99 beats a read, and its frame 3 takes 49.9
  clocks per block against 39.5, of which 30.7 go to the search, 8.2 to luma
  fills and 8.9 to luma fills behind the read limit. The full-size run takes
  49.8 clocks per block in frame 3, at 3.97 beats a read and 16.15 cache
  reads in flight on average (2.290 frame sizes on an earlier tree). In
  loaded frames 21.1 reads are in flight at the memory port, of the 22 IDs
  that the cache may take. With three frames the 256-line run reaches only
  1.909 frame sizes, so it keeps five, which took 181 and 269 s of
  processor time in two runs on a loaded machine. The clocks by cause are
  given in the Reference tile cache document, section Clocks by cause. No
  other traffic sequence holds the input off, and neither do the throughput
  pan and ``static_pan`` 90.

* The cache unit testbench's full-load stream takes 52.5 clocks per block
  against 41 (``make test-cache``, ``full_load``, a listed failure on the
  default and large builds), of which 20.2 wait on luma fills and 20.5 on
  chroma fills. The test fails above 41 clocks per block. The large build
  takes 50.4, and the small build 176.7, for which no target is set. On the
  default build 17.5 clocks per block wait on luma fills, 2.7 on luma fills
  behind the read limit, 15.4 on chroma fills, 5.1 on chroma fills behind the
  read limit, 5.4 on search reads, 3.1 on chroma lookups, 2.4 on MC reads and
  0.8 on others, at 0.465 fill beats a clock, 2.03 frame sizes, 1.55 lines a
  read and 13.64 reads in flight on average (Reference tile cache document,
  section Clocks by cause). This is after two attempts at the read issue. Luma
  reads held open for 32 clocks gave 56.0, 8 idle or 32 open clocks with three
  fill lines per MSHR gave 53.5, and the stepped lookup 52.5. Half of the
  reads carry a whole tile, but few more than one, because adjacent tile
  columns of a region are allocated in different lookup steps, and a run of
  lower and upper halves of two tile rows is not contiguous in the page
  layout. A third attempt reached 58.7 clocks per block. It used a page order
  with the upper halves of a page's tiles before their lower halves, a run
  builder with four open reads per group and read-ahead to the right of a
  missed line. Under full load a set rarely has the invalid or dead way that
  read-ahead may take, and its reads carried 1.21 lines. It was not run at the
  top level and is not in the design.

* The processor time of ``make ci`` is 188.2 times that of ``pan`` seed 32
  against at most 100, because the testbench builds, ``test-top``,
  ``mutants`` and ``formal`` each cost many times that test. The figure is
  from ``.ci/run`` on a clean clone of dd1f96b with an empty HOME on eight
  cores, which passed in 16.5 minutes with a synthesis run of two threads
  beside it: 6,943.1 s of processor time against 36.9 s for ``pan`` 32.
  The parts took: testbench builds 1,180.0 s, ``test-top`` 3,039.5 s,
  ``mutants`` 1,213.9 s, ``formal`` 717.9 s, the cache testbench builds
  425.8 s and its tests 44.3 s, ``elab`` 125.6 s, ``test-ram`` 81.6 s,
  ``lint`` 67.8 s, ``test-numpy`` 19.2 s, the FFT testbench 20.9 s,
  ``test-model`` 5.0 s and ``coverage`` 1.3 s. The inner loops of the MSHR
  ghost and checker stay loops in the generated C++, the generated files of
  the top testbenches are compiled in three groups with the test module at
  ``-Og``, the Verilator runtime at ``-O3``, and the switched mutant copy
  builds only the RAM runs its rows name. These cuts fall on ``pan`` 32 as
  well. Processor time grows with the load of the machine, so the ratio is
  only a rough guide to another machine. ``make ci`` prints the figures and
  reports the ratio as missed without failing.

* ``.ci/run`` has not been timed on two cores. Its 6,943.1 s of processor
  time would take at least about 58 minutes there, against under 100.

* The stepped lookup made the cache larger after mapping, because its tags
  stay in flip-flops and the multiplexers of the set reads map to more cells
  than the all-set compare did. The lookup removes that compare, but every
  set read is a multiplexer over a class bank. With the ABC area script
  (``make synth-unit-tsh_cache``) the cache has 50,366.7 um\ :sup:`2`,
  419,317 cells and 35,812 flip-flops, against 46,619.4 um\ :sup:`2`,
  381,570 cells and 35,832 flip-flops before. The generic gates fell from
  317,208 to 302,307 (``make synth-cache``). The worst path improved from
  +494.6 ps over 50 levels to +993.7 ps over 38 (``pin_luma.x`` through the
  first lookup step), and the ABC speed script now finishes (about 95
  minutes, 50,516.9 um\ :sup:`2`, +912.0 ps). In the whole design the cache
  grew from 46,489.4 to 52,105.9 um\ :sup:`2` and from 35,832 to 37,704
  flip-flops (``make synth-top``, before and after the stepped lookup and
  the run reads). The least-area goal of the change is not met.

* On the 640-pixel build a testbench built by hand held the input off for
  252 clocks in the tenth frame of ``narrow`` 70, because the first block
  row of a frame leaves only 29 to 282 clocks of line buffer slack. The
  build has ``MAX_LINE_WIDTH`` 640, ``CACHE_KB`` 64 and 24 reads, and the
  first block row has a cold cache and the vector fetch in the 20-line
  layout. The specification gives the 640-pixel rate for the default build
  only. On the min build (``CACHE_KB`` 16, 8 reads) a 640 x 1080 frame needs
  117.7 clocks per block and holds the input off for about 487,000 clocks,
  because the cache stalls the lookups.

* At ``CACHE_KB`` 64 the cache holds 60 KiB against the 64 KiB of the
  requirements, because a 96-byte half-tile line does not divide 64 KiB and
  the SRAM budget has no room for the other 4 KiB. It holds 61,440 bytes in
  512 luma and 128 chroma lines of 96 bytes, and every size holds 960 x
  ``CACHE_KB`` bytes. The set counts are powers of two for the class banks,
  and the filter's register files have taken the 32,384 bits that the SRAM
  budget had left, which were already less than the 32,768 of the missing
  4 KiB.

Not yet built or not yet measured
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* No change to the cache's reads has been made after the breakdown of a
  block's clocks, which shows the read IDs as the limit at the top level,
  because longer reads need a change of the read rules with its model run
  and review. On the range-limit objects the cache holds 21.1 reads in
  flight at the memory port in loaded frames, of the 22 of 24 IDs that it
  may take, at about 1.33 lines a read, which carries about 2.2 frame sizes
  in a frame time.

* The whole design has not been placed (``make pnr-top``), because at about
  1.3 million cells global placement could not end in the time left beside
  the other layout runs. Global placement was not started, so there is no
  timing after placement and no clock tree. The floorplan is complete. It
  has a 774.7 um square die at 40% core utilization, the 285 macros placed
  by ``syn/macro_place.tcl`` in shelves by unit in the lower 331.5 um of the
  core, the tap cells and the power grid. The floorplan step alone took 38
  minutes and about 6 GB. Three runs were made. In the first the macro
  placer found no placement for the line buffer's 120 macros (MPL-0040). The
  second, with the macros placed by the script, stopped in the power grid
  (PDN-0179) at channels of about 4 um between macros that no M5 strap
  crossed. The third, with 14.8 um channels, completed the floorplan.

* At the floorplan the fast corner has -1.9 ps of hold slack from flip-flops
  that drive macro pins directly, and the hold repair of the flow has not
  run on the whole design. The slack is taken with ideal clocks (384.5 ps in
  all), and the repair runs after clock tree synthesis. The worst path is
  ``u_stats/u_hist/update_index`` to the write address of its count macro,
  48 ps against the macro's 50 ps hold time. The flow's own floorplan
  report, taken before the repair of slew and capacitance limits, gives
  -153.3 ps of setup slack at the slow corner, where one inverter of the
  matcher's ``u_above/final_col`` drives the 72 write-mask pins of one
  macro. The placement steps buffer such nets.

* The violations after the first detailed route iteration are those this
  flow leaves on ASAP7 in every unit, 0.15 to 0.29 per standard cell, nearly
  all end-of-line keep-out, end-of-line and recheck markers on M2 and
  spacing on M1, and the router clears them over the later iterations. The
  statistics unit fell from 2,801 to 272 in its second iteration. Windows of
  20 by 20 um cut out of placed copies of the statistics unit, the ingress
  and the arbiter, with every net kept that has two pins inside, were
  routed to 0 violations by the third or fourth iteration. The ingress's
  7,691 to 8,108 after its first iteration (87e3039, 7f34674, 68a025e and,
  at a placement density of 0.45, 7,013 at 884baac) and the arbiter's 2,420
  are of that kind. The few left after the second iteration in those
  windows sit at AO221x1 cells, whose five inputs lie on adjacent M1
  tracks, and at the flip-flops beside them, and hardly ever at the
  platform's hold buffers. Padding the hold buffers by one site did not
  lower the count. The windows leave out the nets that only cross them, so
  they understate the congestion of the whole unit.

* The port timing budget costs hold buffers wherever an input reaches a
  flip-flop. The arbiter took 4,364 hold buffers (+31% of its cell area at
  the repair) and has 15,817 cells after the global route against 9,289
  synthesized. The ingress took 1,478. The arbiter's clock tree
  has an insertion delay of 133 ps to 269 ps at WC, and its 136 ps of skew
  adds to the delay that the inputs need. The default cap of the repair (20%
  of the instances) stopped the arbiter's first layout in the clock tree
  stage with -117 ps of hold slack left, so ``syn/hold_repair.tcl`` raises
  it.

* At the min build the line buffer, the correlation unit, the filter, the
  cache and the matcher stay above 50,000 cells, so they have no layout, and
  the sub-module layouts of the search, the FFT engine and the MC fetch
  (``make pnr-sub``) have not run. ``make synth-top-min`` of main at 7f34674
  gives 84,705 cells for the line buffer, which has no sub-modules, 112,900
  for the correlation unit, 197,402 for the filter (92,600 of them in its
  row stage), 379,150 for the cache and 69,882 for the matcher. The
  sub-modules that ``make pnr-sub`` lays out are each below 50,000 cells at
  the default parameters (``tsh_search_sad`` 38,300, ``tsh_fft_core``
  34,000, ``tsh_mcfetch_interp`` 40,600, with ``tsh_fft_window``,
  ``tsh_fft_load`` and ``tsh_mcfetch_emit``).

* ``make gate-test`` has not run, because the Verilator build of the
  1.16-million-cell min netlist needs about 20 GB, more than this machine
  leaves free. Verilator took about 17 KB a cell on one module of 92,597
  cells (lint only). ``make gate-x`` passed in Icarus on the min netlist
  (``make synth-top-min`` of main at 7f34674), in 6 minutes and 11.7 GB.
  Every flip-flop of that netlist is ``DFFHQx4_ASAP7_75t_R``, which the
  platform's ``dff.v`` does not model, so the Verilator build takes its
  model from ``dv/gate/tsh_gate_flops.v``. The default netlist is not
  simulated at the gate level at all (see the Verification plan, section
  Gate-level simulation).

* The cache's rotation is proved at ``CACHE_KB`` 16 only, and the MSHR, line
  buffer and raster proofs are bounded (8, 24 and 20 clocks), because
  induction did not finish in 10 minutes and the raster order grows
  exponentially harder with depth. The bounds are counted from reset, and
  induction over their invariants did not finish for the MSHR and line
  buffer proofs. The rule that a fill completes only a line with a fill in
  flight, which the tag store proof assumes, is checked in simulation and
  not proved. Within the bound of the MSHR proof (``tsh_cache_mshr.sby``, 8
  reads) no line completes and no fill line or MSHR is reused, so
  completions and reuse are checked only by ``tsh_cache_mshr_chk`` in
  simulation. The line buffer bound does not reach the reuse of a slot after
  the 80-line ring wraps, and the only raster frame that leaves whole within
  its bound is 16 x 2 pixels. The statistics proof was not checked against a
  fault.

* The cache's pipeline model (``make model-tsh_cache_pipe``) leaves out the
  sweep, the error table and a second read ID, because it already takes 264
  s of its 300-s limit. That time was taken on a heavily loaded machine. The
  reads of the message model hold at most 3 lines of one run, so the 8-line
  limit, the page end and the two groups' open reads are not covered by it.
  The fallback path of an oversized footprint is not exercised by any cache
  unit test.

* No test grants a filter write-back in the clock in which the line
  buffer's processed count steps past a block row (``row_edge_write`` in
  ``dv/coverage/cover_points.list``). The filter checker measures the
  offset of a write-back from the row that processed names in the same
  clock, as it measures the open span. ``stall_pan`` 150 and
  ``short_long_pan`` 152 run an address stall of 3,000 clocks at the start
  of a frame and a short frame followed by a long one under random ready
  rates and out-of-order reads, and in about 280 seeds of them and 26 other
  lines the first write-back of a row came two clocks after the step, or one
  clock after it where a refusal held back the last write-back of the row
  above. The event needs a write-back held back by exactly one more clock,
  which a filter unit testbench could drive and which is not built.

* Five of the 78 listed cover points are not hit in the coverage run of
  ``.ci/run`` on main at dd1f96b, and each is marked as missed with its
  reason in ``dv/coverage/cover_points.list``.

  .. list-table::
     :header-rows: 1

     * - Cover point
       - Reason it is missed
     * - ``cover_luma_set_pinned``
       - No top-level frame pins a whole luma set of the 64 KiB cache,
         which the cache unit tests reach.
     * - ``cover_all_mshrs_busy``
       - The property names every fill line, 64 at 24 reads, which reads
         of about 1.5 lines never fill.
     * - ``cover_rotation_with_fills``
       - The first block of a searched frame now waits for the reference
         of the frame before, so no top-level run requests a rotation with
         a fill outstanding.
     * - ``eight_candidates``
       - No scene of the default build gives a block eight candidates that
         all differ.
     * - ``row_edge_write``
       - No test grants a filter write-back in the clock in which the line
         buffer's processed count steps past a block row.

* Coverage leaves out four constant functions of the RAM wrappers
  (``dv/coverage/exclusions.list``), which run only at elaboration. The
  seven functions of the reference tile cache and ``divide_step`` of the
  recursive filter, which Verilator 5.052 did not count because their arms
  ended in ``return``, now have one result per arm and are counted.
  Coverage instrumentation makes a run about three times slower, which is
  why the 1080p480 runs and most known failures use the raster build.

* The (+8, +5), (+8, +6), (0, -24) and (+24, -24) pans (``traffic`` 51,
  52, 56 and 57) run in ``make test-long`` only, to save processor time in
  ``make ci``, so ``make test`` checks the pan traffic at two vertical
  phases. They read the least of their groups on 256 lines (1.177, 1.175,
  1.158 and 1.153 frame sizes, run by hand on this tree), and
  ``make test-long`` runs them on 1,080 lines.

Weaknesses found and left
~~~~~~~~~~~~~~~~~~~~~~~~~

* A fault that stops a run (a failed assertion, a scoreboard mismatch, a
  common end check such as filtering that does not start on the third frame
  of ``pan_restart``) still ends it before its targets are judged. The run
  fails, but the figures of its later targets are not reported.

* On textures with detail at the half-pixel scale the detail term rates a
  block a pixel or more off the motion confident where its SAD surface shows
  a minimum, so the block is FILTER instead of FALLBACK. In reference-model
  runs of 144 pans of textures not smoothed, about 11,600 blocks of frames 2
  to 7 are more than half a pixel off with a confidence of 128 or more
  (235 in the worst frame), about 60% of them in the first frame with
  peaks. On textures smoothed once or twice and on the grid texture there
  are 3 or fewer, and a two-motion scene of the grid texture (a 64 × 64
  object of another half-pel motion) has 2 on the object. The filter gain
  takes the gain confidence and is not raised by them (see the design
  review, section Half-pel confidence against the block's detail).

* Cuts of low contrast are not declared, from a texture not smoothed at
  scale 0.23 or 0.32 to a flat picture, from a flat picture to one at 0.23
  and between two at 0.23 (10 cuts in the reference-model runs). Their
  excess stays below the 4,096 at which CONF_GAIN 32 gives low confidence,
  so no rule that limits the excess to *x* can declare them.

* The cut count (CUT_FRAC × *B*) >> 8 is 0 for frames of fewer than
  256 / CUT_FRAC blocks, so every such frame with peaks is declared a cut.

* Above CUT_FRAC 220 some cuts between textures smoothed once at scale 1.0
  are lost, with 220 low blocks in their cut frame in reference-model runs.

* The reference-vector term of the half-pel confidence rates a wrong vector
  confident where the current block is smoother than the reference. A
  reviewer's model of an unsmoothed pixel texture of a standard deviation of
  150 codes panned by (−3.5, 2.5) pixels from the zero vector rated 90 of
  100 blocks confident. The rule before had the same term, and the gain
  confidence of such a block is near 0, so the output is hardly changed.

* The grouping of the top testbench's generated C++ (goal ``tb-grouped`` of
  ``dv/tb/tb_objects.mk``) reads the variables and file names of the make
  file that Verilator generates. A Verilator that names them otherwise would
  leave the build correct but slower, and nothing reports it. The three
  groups do not follow ``TB_JOBS``.

* The checker covers ``c_adjacent_kept``, ``c_step_term_decides`` and
  ``c_no_peak_reference_term`` of the matcher checker are not in the test
  plan's list of cover points. Its ``measure matcher`` lines count 142
  blocks decided by the step term and 603 blocks without a valid peak in
  ``pan`` 32.

* The FALLBACK gain is gated by window, not by region. The blocks of a
  window with a valid peak that passes the zero test keep the plain gains,
  so that a still background beside a moving object keeps its fallback
  (``occlusion`` 140). The zero test also passes where the first entry lies
  at or next to the zero vector, as on pans below about 2 pixels a frame,
  and at PEAK_FRAC 0, and there a misregistered zero-vector prediction is
  still blended in at K_MIN. Gating every FALLBACK block with the
  confidences of each 8 × 4 quadrant at the zero and the final vector would
  cover both cases, at the cost of quadrant sums from the SAD datapath, more
  penalties in the decision stage and 48 more record bits. It is not built.
  A window whose first entry is weak and fails the zero test is gated, also
  where a still region beside a moving object is registered at the zero
  vector.

* The first frame after a restart on the detailed half-pel pans lies only
  0.0001 to 0.0007 dB above its input in a run of the reference model
  (``halfpel_pan`` 130 to 133), so the check that no frame is noisier than
  its input has little margin there.

* The placement density of 0.45 of the ingress layout was set to lower its
  first-iteration violations, which the window routes show to be the flow's
  usual first-iteration count. The route at 0.45 ends with no violation, and
  no route at 0.60 has been run to its end, so whether 0.60 would route is
  not known.

* The SRAM budget of 1.75 Mbit is read as 1.75 x 2\ :sup:`20` bits
  (1,835,008), the binary megabit of memory sizes. Against 1,750,000 bits
  the default build's 1,835,008 bits of the Memories document would be
  85,008 over, and the 1,802,624 bits that ``make synth-top`` found on main
  at 7f34674 52,624 over.

* A still object whose records still carry the pan gets the zero vector
  only once its search comes within two half pixels of zero. A window whose
  first peak is at or above 8,192 admits no zero vector, and a block there
  takes it only when it is at rest. A block whose previous vector still
  holds the pan is not at rest, so it walks towards zero by the refinement
  steps, about two half pixels a frame, until a vector within two half
  pixels of zero puts it at rest in the next frame.

* A flat static block whose search ends at (3, ±1) by noise is not at rest
  in the next frame, so it loses the zero vector, and with it ZERO_SAD and
  the histogram. The bound stays at two half pixels, because three would
  put 1.5-pixel motion at rest.

* No test injects a vector-field read error under a still
  object, where a record that is not usable puts the block at rest.

* The second searched frame after a restart or a cut now reads the vector
  field of the first searched frame for the rest test, so an AUX_READ error
  can arise in that frame, where none could before.

* The cache's full-load stream waits on lines allocated again after the
  reading block's lookup, for a cause not yet found. Its luma lookups run
  about 600 clocks ahead of the search, yet a read that waits on a luma line
  waits for a fill allocated about 130 clocks before. No checker reports
  it, because the refetched line is pinned for a later block in flight (see
  the Reference tile cache document, section Clocks by cause).

* A window whose first peak is below 8,192 admits the zero vector. On a pan
  across flat content those windows pin the zero-vector band as well, and no
  traffic test has flat regions, so their cost is not measured.

* The requirements estimate the FFT engine at about 37% for 120 windows a
  frame at one point per clock. A forward and an inverse 32 x 32 transform
  take 4,096 points a window at that rate, 73.7% of the 1080p480 frame
  before any overhead, and the engine measures 80.5% (``fft_busy`` seed 61).

* The first block of a searched frame waits in the matcher's gather stage
  for the reference of the frame before, because a scene cut in that frame
  must be known first. With back-to-back frames of a few block rows the wait
  can hold the input off for longer than before.

* A block counts as still when its zero-vector SAD is within 5 sigma of its
  best SAD, with sigma from NOISE_LUT, so the histogram depends on a noise
  table close to the true noise. ``hist_sigma`` takes the noise sigma from
  the histogram only on still scenes without filtering, and at sigma 48 a
  few percent of the blocks saturate into the last difference bin. The
  snapshot check sees a publication only when the confidence or PEAK_LATE
  outputs change, so whether a read falls in a publication clock depends on
  the seed.

* On 128 x 128 frames (``narrow`` seed 79) ERROR reads PEAK_LATE, because
  with one window row the correlation of the window cannot finish before its
  first block. The specification leaves the peaks of such frames to their
  own timing, so the test accepts PEAK_LATE there and no other bit.

* The cache's victim ranks estimate the reach of the next block row from the
  lookups it has seen, because no port carries the matcher's candidate
  vectors, so they only approximate the traced policy. The read ports probe
  the sets of their own lines rather than taking the set and way from a
  table kept per block, because such a table would bound the blocks in
  flight and the shape of a footprint, which the pin interface does not
  bound.

* The read IDs bound the cache's fill rate more tightly than its fill lines.
  A read holds its ID for about 128 + 3\ *L* + 3 clocks for a run of *L*
  lines, and at the measured 1.4 to 1.5 lines a read the 22 reads of the
  default build allow about 2.2 frame sizes of 1920 x 1080 at 39.5 clocks
  per block, and the 8 reads of the min build (6 for the cache) about 0.6.
  The range-limit objects need more (``traffic`` 59, a known failure), and
  at the top level they keep 21.1 reads in flight at the memory port at
  about 1.33 lines a read. With
  8 outstanding reads a (+8, +4) pan of 640 x 1080 at the 1080p480 line
  period and blanking scaled to the width holds the input off for 454,713
  and 276,103 clocks in its two searched frames of 213,233 clocks, at 1.294
  frame sizes and 3.48 beats per reference read (``pan_reads`` seed 403 on
  the min build). The specification gives the 1080p480 rate for 24 reads
  only. Longer runs would raise both limits.

* The line buffer's 40- and 80-line layouts cost 808 um\ :sup:`2` in the
  line buffer and 262 um\ :sup:`2` in the writer
  (``make synth-unit-tsh_linebuf`` and ``synth-unit-tsh_writer``). The drain
  at a layout change is exercised only by ``random`` on the min build, its
  length is not measured, and the clocks the raster loses to the ingress on
  a shared bank are not counted.

* The SRAM is 1,835,008 bits by the table of the Memories document, the whole
  budget, after the filter's register files took the 32,384 bits that the
  1,802,624 bits of ``make synth-top`` (main at 7f34674) left. The correlation
  unit's DEC staging buffer (16 x 256, exactly 4,096 bits) therefore stays in
  flip-flops, about 21,800 cells, because the RAM wrapper keeps arrays of at
  most 4,096 bits in flip-flops. The peak table holds 32 window rows of every
  window column (122,880 bits at 1920 pixels), more than the plan's 46,080,
  and the MC fetch's prediction store (28,672 bits) and the 12-bit error row
  (32,768 bits) are not in the plan's table.

* The absorbed memory write stall was measured at one phase (line 515 of a
  restarted frame) only, and its edge has not been measured since the tile
  writer change. The decimated-luma burst queue keeps 68 entries of 56 bits
  in flip-flops, and no test fills the sample queue to its limit.

* The RAM wrapper testbench runs random traffic on the shapes 1024x36,
  1024x32, 256x48, 1920x10 and 4096x10, not on every shape of the Memories
  document (section Shapes). The ``tiling`` run checks the macros of every
  shape of the table, the two new shapes of the filter among them, but sends
  no traffic.

* The top's checker of the OR-merged event buses holds its own table of
  which unit owns which field, and nothing checks it against the unit
  checkers.

* A frame without a window (a frame end alone) empties the table bank whose
  peaks the matcher of the frame before may still be asking for, so those
  later requests find their windows not ready (see the Correlation and peak
  unit document, section Requests that meet). Late windows are reached at
  the top level on frames of one window row (``peak_late``, ``stats_pan``
  seed 62) and on frames of two window rows back to back (``back_to_back``
  seed 401).

* The end of a short frame is only known when the next frame starts, so a
  short frame that is the last input is never counted in FRAME_OUT and its
  context is not retired until a new frame arrives.

* Two of the test mutants are waived. The reset value of the cache's
  ``forced_valid`` is waived because lookups before the first rotation after
  reset are not defined, and the register-file padding written as ones (row
  34) because the write mask of every padding bit is low and eqy did not
  finish on the wrapper's 1,464 partitions. The proof of the framer's
  reset-value mutant assumes that every register without a reset starts at
  zero in both copies. A miter of the register-file wrapper built in the
  same way but without the reset step, which the wrapper lacks, passed a
  fault that inverts ``rdata``, so that form was not used, and the cause is
  not known. In the recorded run eqy ran past its limit on mutant 11, which
  the miter from reset then proved. That miter fails, as it must, when the
  row tag of the same module is inverted as well. Each mutant runs against
  one test only. Mutant 28 (the statistics queue hold) is caught only by the
  unit's proof, because no top-level input brings the queue within four
  entries of its limit. The equivalence proofs compare the module's outputs,
  not the bound checkers' view of its internal state. The arbiter proof runs
  at 8 IDs, so the branch that only a 32-ID pool builds is checked in
  simulation only (mutant 37 is killed there by ``wide_objects`` 302 of the
  max build). Mutant 36, an owner entry overwritten while the pool is full,
  is caught only by the bounded run of the arbiter harness from reset
  (``tsh_axi_arb.sby`` task ``bmc``, 32 clocks, run by ``make formal`` as
  ``formal-bmc``), and cannot show at 24 IDs.
