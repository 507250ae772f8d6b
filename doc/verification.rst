Verification plan
=================

Topshell-TNR is verified at its top level by a self-checking SystemVerilog
testbench under Verilator. The testbench drives ``tsh_top`` through models of
its three buses and compares everything the block produces with the
reference model, which is called over DPI. Assertions in bound checker
modules watch every port and every unit while the tests run. Smaller
testbenches cover the memory wrappers, the FIFOs, the reference tile cache
and the FFT engine, the C model has its own self-test, and SymbiYosys
proves properties of the AXI arbiter, the line buffer, the raster output,
the filter lane and the statistics unit at small sizes.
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
every beat accepted at ``s_axis``, every completed APB write with its byte
strobes and every error range programmed into the DDR model, in the order in
which the block sees them. When a beat and a write happen in one clock the
beat goes first, because the block commits in that clock and the write
applies from the next commit. The model returns the expected ``m_axis``
beats, the memory image the block must leave in DDR and the expected
register values at a quiescent point. The model is reset with the block.

The scoreboard holds these events in a queue and gives them to the model
only when an output beat of the block needs an expected beat, and all of
them at the end of a test and before a register check at a quiet point.
The block has had the answer to every peak-table request of a block row
before that row leaves, so the model searches the row only after the
testbench has reported those answers (see Peak table monitor).

Peak table monitor
~~~~~~~~~~~~~~~~~~

``tsh_tb_peak_monitor`` watches the top's ``peaks`` interface instance
(``req_valid``, ``req_tag``, ``req_window``, ``rsp_valid`` and ``rsp_ready``),
which is the one place where a check of the testbench depends on a signal
inside the block. Every response is reported to the model in request order
with its frame, its window and ``rsp_ready``, and the model applies the
late-window rule to them. The tag of a request is mapped to the newest frame
that committed with that tag, since tags follow the commits modulo four, and
``req_window`` is read as the window row above the window column. The monitor
also counts the late windows of every frame on its own. It takes the block of
each request from its number within the frame (three requests per block in
block order) and counts a window once when it is not ready at the own request
of its first block, except in a frame whose predecessor was restarted at its
commit. It counts separately the not-ready answers to blocks that come before
the window's first block. Every test checks at its end that PEAK_LATE equals
the monitor's count for the last published frame and that the model could
apply every answer.

``tsh_tb_stats_probe`` is bound to ``tsh_stats`` and samples its
``confidence_mean``, ``confidence_low`` and ``peak_late_count`` outputs and
the APB port in one process. A change of those outputs marks a publication,
and every HIST read is recorded with its clock, so a test can find the reads
that fell in the clock of a publication.

FFT engine monitor
~~~~~~~~~~~~~~~~~~

``tsh_tb_fft_monitor`` is bound to ``tsh_fft`` and watches its ``fft``
interface port, the handshakes of ``tsh_fft_if`` only. A window starts at its
first accepted sample and ends at the accepted phase-plane point with
``out_last``. The monitor keeps both clocks of every window since the last
reset and counts the clocks in which a result is held by ``out_ready``.
Because the next window loads during the inverse row pass, the busy clocks
of a frame are the union of its windows' intervals.

Performance monitor
~~~~~~~~~~~~~~~~~~~

``tsh_perf_mon`` is bound to ``tsh_top`` and stays silent unless the test
runs with ``+PERF``. It follows every block row through the line writes,
the three job interfaces, the filter's write-back and the tile reads of the
line buffer, ``processed``, ``released`` and the output beats, and prints
one line per block row at the end of the test. Times are given in clocks
after the row's line 8\ *m* + 7 was written, and the slack is the time from
the release of line 8\ *m* to the first word of line 8\ *m* + 20. Each
frame then gets its held-off clocks, line buffer high-water mark, first
input to first output, clocks per block per stage, reads in flight, cache
and queue stalls, and the write beats and waits of each write client. The
first 40 input stalls are listed with the state of the write channels. The
monitor reads only ports and interface instances of the top and the
ingress's ``dec_ready``, and checks nothing.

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
       ramp or flat pixels. A pan offset can hold a half pixel, for which the
       neighbouring texels are averaged. The band-limited texture (see
       Band-limited texture) can be sampled at any offset. Timing is back
       to back, random gaps,
       or a raster with a programmed line period and blanking. The default
       raster is the 1080p480 one, with a line period of 16,000/27 clocks and
       45 blank lines. The source records per frame the start and end clock,
       the clocks it was held off and the wait of its first beat.
   * - ``tsh_tb_axis_sink``
     - Takes ``m_axis`` with ``tready`` always high, high at a random
       percentage, or random with long stalls (200 to 3,000 clocks at a
       programmed rate per million clocks). It records every beat and the
       first and last clock of every frame.
   * - ``tsh_tb_apb``
     - Issues one transfer at a time with optional idle clocks between
       them, and drives random ``pwdata`` on reads. Callers in several
       processes are served in the order they asked. It fails the test if
       ``pready`` stays low for 16 clocks, if ``pslverr`` differs from the
       address map on any transfer, or if an errored read returns data other
       than zero.
   * - ``tsh_tb_ddr``
     - Sparse memory of 32-byte beats with a byte mask of everything
       written since the last reset. Read latency, latency jitter, the
       delay and spread of write responses after the last W beat and the
       ready percentages of AR, AW and W are programmable. Read bursts of
       different IDs return in random order with their beats interleaved.
       Reads of an address range can be set to return SLVERR or DECERR, and
       the same range is passed to the model. A read returns the memory
       content with an error response as well. Write bursts that touch a
       programmed range get SLVERR or DECERR and store nothing, and that
       range is passed to the model as well. A refused byte keeps its old
       content. The number of times each refused beat was offered is
       counted. AR and AW can be held low for a set number of clocks from
       the start of a chosen frame. A test may let ``+DDR_READ_LATENCY``,
       ``+DDR_READ_JITTER``, ``+DDR_WRITE_LATENCY``, ``+DDR_WRITE_JITTER``,
       ``+DDR_AR_READY``, ``+DDR_AW_READY``, ``+DDR_W_READY``,
       ``+DDR_STALL_FRAME`` and ``+DDR_STALL_CYCLES`` override its own
       settings, as ``stall_pan`` and ``short_long_pan`` do. Unwritten
       memory reads as a hash of its address, so a use of it shows. Bytes read and written
       are counted per named region (ref, dec, spec, vec), and reads in flight
       are averaged over the clocks in which a test measures. With
       ``+MEM_REPORT=``\ *N* the memory check at the end of a test prints its
       first *N* mismatching bytes, each with the clock of the last write
       to its beat and the number of frames started by then, and the scene
       cuts that the model counts.

Band-limited texture
~~~~~~~~~~~~~~~~~~~~

The pans of ``band_pan`` show one continuous texture, so that a frame at a
half-pixel offset shows the same scene as a frame at an integer offset. Each
of the planes Y, Cb and Cr is a sum of 64 plane waves around code 2048::

   T(x, y) = 2048 + sum over k of a_k * cos(2 pi (u_k x + v_k y) + phi_k)

The radius of (*u*\ :sub:`k`, *v*\ :sub:`k`) is drawn uniformly over the disc
from 1/64 cycle per pixel to the band limit, and the direction and the phase
uniformly. The amplitude falls as the inverse of the radius, so the power
spectrum falls as 1/f² as in natural pictures, and the plane is scaled to
400 codes rms for luma and 200 codes rms for each chroma plane.

.. list-table::
   :header-rows: 1

   * - Plane
     - Band limit
     - Reason
   * - Y
     - 1/8 cycle per pixel, one eighth of the sampling rate
     - The Nyquist frequency of the decimated luma, so the correlation path
       sees the texture without aliasing
   * - Cb, Cr
     - 1/16 cycle per pixel
     - One eighth of the chroma sampling rate, because each of Cb and Cr is
       sampled every second pixel

Frame *k* of a pan of (*vx*, *vy*) half pixels per frame samples the texture
at (*x* + *k* · *vx*/2, *y* + *k* · *vy*/2). The interpolator is the
texture's own series evaluated at that offset, which is ideal band-limited
interpolation and the same for every offset, integer or not. Each sample is
rounded to the nearest code and limited to 0 to 4095, and the noise is then
added as for the other pictures. Every draw is a hash of the seed, so a seed
always gives the same texture.

Grid texture
~~~~~~~~~~~~

``halfpel_pan``, ``halfpel_vectors``, ``texture_pan`` and ``texture_cut``
draw their pictures from a grid at twice the resolution of the frame,
1,024 x 512 samples per plane, which wraps at its edges. Every grid sample
is drawn uniformly from −1,000 to 1,000 for luma and from −500 to 500 for
each chroma plane, smoothed along each axis by [1 2 1]/4 as many times as
``+SMOOTH`` gives (0, 1 or 2, by default 2), scaled by ``+SCALE`` (by
default 1.5), placed about code 2048 and limited to 0 to 4095. The passes
are summed in integers and divided once, before the scale, and a scale of 0
gives a flat picture at code 2048. Pixel (*x*, *y*) of frame *k* is the
rounded mean of grid samples
(2\ *x* + *i* + *k* · *vx*, 2\ *y* + *j* + *k* · *vy*) for *i* and *j* of 0
and 1, so a motion of (*vx*, *vy*) grid samples a frame is a true vector of
(*vx*, *vy*) half pixels. Even columns take Cb and odd columns Cr. The noise
is drawn by the Box-Muller method from hashes of the seed and the frame,
rounded and added before the sample is limited. Each test reports the luma
standard deviation of the pixels of its pictures at rest (``measure
texture``), 213 codes for the default.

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
output beat (1,000,000 in ``throughput``, ``traffic``, ``write_stall`` and
``fft_busy``). It then waits for 8,192 quiet clocks on the AXI port
(``MEMORY_QUIET_CYCLES``) and fails if traffic is still running after
200,000 clocks. The wait must outlast one window of the correlation unit,
which transforms the last window row after the frame has left and makes no
memory access for about 3,400 clocks in each window. The following checks
apply to every test.

* No beat is missing or extra against the model or the expected raster, and
  at least one beat was compared.
* Every byte of the model's memory image was written with the model's value,
  and no byte outside the image was written.
* The model read no byte of a reference or a vector field that was never
  written, because the block would read whatever the memory holds there.
* Every accepted read burst completed and every accepted write burst got
  its response.
* Every mapped register reads as the model expects, and PEAK_LATE also as
  the peak table monitor counted. FRAME_IN and FRAME_OUT
  also match the frames counted by the scoreboard, ERROR bits 3 to 0 match
  the input errors the scoreboard found (unless the test wrote ERROR), and
  ``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE.
* Reads of six unmapped addresses complete with ``pslverr`` and zero data.
* Every status register read under traffic took a value that the model
  passes through (see Status reads under traffic).

Two tests also read the reference tiles, the decimated luma and the vector
records back from the DDR model and check them against the output pixels by
the layouts of the specification, without the model.

Status reads under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~

A test can poll the status registers from a process of its own while its
frames run, either all of them in turn or a list of its choice. Each read is
recorded with the frames committed before and after it, and checked at the
end against the model.

.. list-table::
   :header-rows: 1

   * - Register
     - A read under traffic must return
   * - HIST, CONFIDENCE, PEAK_LATE
     - The value of a publication of the model, never one older than the
       publication matched by an earlier read of any of them
   * - ERROR, IRQ_STATUS
     - Only bits that the model set at some time, and no bit lost without a
       clear written by the test
   * - FRAME_IN
     - The frames started before or after the read
   * - FRAME_OUT, SCENE_CUTS
     - No fewer than before and no more than at the end, and FRAME_OUT no
       more than the frames started at the output
   * - STATUS
     - RESTARTED, EN_ACTIVE and BYPASS_ACTIVE of the newest frame committed
       before or after the read, and a frame count of at most four that is
       not zero while IN_FRAME or OUT_FRAME is set

Checkers
~~~~~~~~

Every checker in ``dv/checkers`` is compiled into every testbench build with
``--assert``. Port checkers are bound to ``tsh_top``. ``tsh_axi_chk`` covers
the AXI rules (handshakes held, burst shape and 4 KiB boundary, attributes,
write data against its address, one read per ID, responses matched to
requests, ``rready`` and ``bready`` high). ``tsh_axis_chk`` covers both video
streams and, on the output, the frame and line structure. ``tsh_apb_chk``
covers the APB protocol, no wait states, zero data on an error and ``irq``.
Unit checkers are bound by module name to every unit (``tsh_ingress`` and its
``tsh_dec_writer``, ``tsh_linebuf``, ``tsh_matcher``, ``tsh_search``,
``tsh_cache``, ``tsh_mcfetch``, ``tsh_filter``, ``tsh_stats``, ``tsh_fft``,
``tsh_corr``, ``tsh_writer``, ``tsh_ctrl`` and ``tsh_axi_arb``) and to
``tsh_fifo`` and ``tsh_skid``. The control checker keeps its own copy of the
restart rule and the buffer rotation and checks every commit against it.
The matcher checker asserts that a block whose window admits the fallback
is searched and keeps the zero vector (``a_fallback_zero_kept``). The
checker of the matcher's vector reader (``tsh_matcher_vec_chk``) keeps its
own count of the beats of each burst and asserts that every record beat is
stored at its word of the row, which a burst after reset that starts at the
wrong word would break (``beat_word_in_order``). The filter checker measures
the line of every write-back from the first slot of the block row that
``processed`` gives in the same clock, so a write-back granted in the clock
in which ``processed`` passes a block row is judged against the row that
follows (``write_in_block_row``). Its wait for a noise scale table counts a
commit or the release of a frame from the clock in which it occurs
(``table_progress``). A
failed assertion raises a simulator error, and the watchdog ends the test on
the first one.

Cover properties are written in the line buffer checker (``ring_full``,
``shared_ports_collide``, ``refused_for_stream``) and the writer checker
(``c_axis_backpressure``, ``c_frame_closed_late``, ``c_tile_waits``,
``c_incomplete_row``, ``c_write_error``, ``c_retire_waits_for_response``).
The cache checker has nine more (``cover_luma_set_pinned`` to
``cover_luma_fill_full``), and the checker of the decimated-luma queue two
(``queue_half_full``, ``queue_at_room_limit``). Every unit also has a cover
module of its own (see Unit cover properties). ``make coverage`` reports
whether each point of its list is reached (see Coverage). The two queue
points are not in that list.

Watchdog
~~~~~~~~

``tsh_tb_watchdog`` fails a test that runs past 4,000,000 clocks
(``+TIMEOUT_CYCLES``) or whose input is held off for 200,000 clocks without an
output beat (``+STALL_CYCLES``). The watchdog decides every test that runs too
long. The test runner's wall-clock stop only ends a hung simulator. It runs
the reference line of the list (``TB_REFERENCE``, ``pan`` default 32) first and
alone, and stops every other test after 40 times the reference's wall time
(``TB_WALL_FACTOR``), or after the factor that its line gives with
``+WALL_FACTOR``. A list without the reference line, such as the long list,
takes 60 s as the unit (``TB_WALL_UNIT``). Every run's wall time, processor
time and stop are printed below its result lines.

Judging a run
~~~~~~~~~~~~~

A check of a test is either a target or a fault. A target is one of the
requirements' figures measured at the end of the run. A missed target prints
a ``FAIL`` line that begins with the target's label, followed by the figure,
and the run goes on to its next check, so every target of the run is judged.
Every other check is a fault: a mismatch against the model, a simulator error
or assertion, a protocol error, a hang, or a test whose stimulus did not reach
the case it is built for. A fault prints its ``FAIL`` line and ends the run at
once. A run that missed a target and met no fault ends on
``MISSED <test>: <n> targets`` in place of its ``PASS`` line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Target labels
   * - ``filter_pan``, ``band_pan``, ``flat_still``
     - ``PSNR gain``, ``vector share``
   * - ``strength_pan``
     - ``vector share``
   * - ``tracked_player``
     - ``object PSNR gain``, ``object vector share``,
       ``background PSNR gain``, ``background vector share``
   * - ``pan_restart``
     - ``PSNR gain from reset``, ``vector share from reset``,
       ``PSNR gain after the cut``, ``vector share after the cut``
   * - ``static_pan``
     - ``object vector share``, ``background vector share``,
       ``input held off``, ``tready low``, ``read traffic``
   * - ``traffic``
     - ``input held off``, ``tready low``, ``read traffic``
   * - ``throughput``
     - ``input held off``, ``tready low``, ``output frame time``
   * - ``narrow`` without ``+BELOW``
     - ``input held off``, ``tready low``
   * - ``halfpel_vectors``
     - ``scene cuts``, ``low confidence``, ``vector share``

``input held off`` counts the clocks in which a beat was offered with
``s_axis_tready`` low, and ``tready low`` every clock of a frame with
``s_axis_tready`` low. A target judged on several frames gives one line with
the figure of every frame that missed it. No label of a test begins with
another label of the same test.

The test runner reads every ``FAIL`` line of a run. A run passes only on its
``PASS`` line with exit code zero and no ``FAIL`` line. A kill, a crash, a
missing result line, a missing build and a non-zero exit are failures, and so
are ``FAIL`` lines that no ``MISSED`` line closes, because a fault stopped
that run.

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

A line of ``dv/tests/known_failures.list`` names a test, a build, a seed and
the label of one missed target, and a run can have several lines. The run
still takes place and is reported as a failure, but it does not fail
``make test`` when it ended on its ``MISSED`` line and every one of its
``FAIL`` lines begins with the label of one of its entries, followed by a
space or by the end of the line. Any other miss of a listed run and any fault
fails ``make test``, and so does a line of the list without its label. An
entry that no ``FAIL`` line of its run matches is reported as listed and not
seen, without failing ``make test``, because its miss may be gone. The cache
unit testbench reports a run in one ``FAIL`` line with its error count and
its first error, and exits non-zero on every other fault, so its list names
the start of that line (see Cache unit testbench).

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
     - Self-test of the C model, 47 cases against values worked out by hand
       or computed independently in the test
   * - ``make test-ram``
     - yes
     - ``tsh_ram_sp`` and ``tsh_ram_1r1w`` in 24 shapes against a reference
       array, including read and write collisions, once as behavioural
       arrays and once tiled from the macro models (``TSH_USE_MACROS``).
       The ``tiling`` run counts the macro models below both wrappers in
       every shape of the Memories document and compares kind and number
       with its table. ``tsh_fifo`` in six depths and ``tsh_skid`` in two
       widths with their checkers bound, random push, pop and reset.
   * - ``make test-cache``
     - yes
     - The cache unit testbench on three builds (see Cache unit testbench)
   * - ``make test-fft``
     - yes
     - The FFT unit testbench against the model (see FFT unit testbench)
   * - ``make test-numpy``
     - yes
     - The NumPy checks of the model's transform and peaks (see NumPy
       checks)
   * - ``make test-top``
     - yes
     - The four testbench builds and every line of the test list, the
       reference line ``pan`` default 32 first and alone. The default
       build is instrumented for coverage and runs only the lines that the
       coverage merge needs (see Choice of the instrumented lines). The
       other lines of the default parameters use the raster build, which has
       the same parameters without the instrumentation.
       The min and max builds are plain and compiled at ``-O1``, because
       their tests are few and short.
   * - ``make formal``
     - yes
     - The proofs of ``dv/formal`` (see Formal proofs), one make target
       per task (``formal-<name>``), so that they run in parallel. The ``cover`` task
       of ``tsh_axi_arb.sby`` looks for a full ID pool, a full pixel class
       and the wait limit within 16 steps, that of ``tsh_stats.sby`` fills
       the histogram queue, that of ``tsh_axi_wr_arb.sby`` fills the order
       queue and both skid buffers, that of ``tsh_raster_out.sby`` reaches
       the first beat of a second frame, that of ``tsh_linebuf.sby``
       reaches an ingress write on the bank of a held line, and that of
       ``tsh_cache_mshr.sby`` reaches every MSHR busy, a chain of 8 fill
       lines and beats of two reads interleaved.
   * - ``make test-long``
     - no
     - The lines of ``dv/tests/long.list``: the 1080-line frames of the
       1080p480 raster tests that CI runs on 256 lines, the range-limit
       objects (``traffic`` 59), 30 frames of ``back_to_back`` 401, 12 and
       48 frames of 1920 x 1080 back to back (402 and 404) and the
       2160p120 engine load (see CI time)
   * - ``make model``
     - no
     - The Murphi message and pipeline models of the cache protocol
       (rumur, five-minute limit each) and the cache replacement trace
   * - ``make synth``, ``make synth-top``
     - no
     - Synthesis of every unit as its own top, and of the whole design with
       the unit hierarchy kept, with cell and macro area per unit
   * - ``make pnr``, ``make pnr-min``, ``make pnr-top``
     - no
     - The ASAP7 layout flow on the units below 50,000 cells as their own
       tops, on the larger units at the min build, and on the whole design
       as far as ``PNR_TOP_STAGE``, with the
       stage reached, setup and hold slack at both corners, core area,
       utilization, macros and router violations per design
   * - ``make gate-x``, ``make gate-test``
     - no
     - The synthesized netlist of the min build from X in Icarus Verilog,
       and one top-level test on it under Verilator (see Gate-level
       simulation)
   * - ``make coverage``
     - yes
     - Line, branch and cover point figures merged from the ``test-top``
       runs of the instrumented default build, against 90% of the lines and
       branches of rtl/ (see Coverage)

Gate-level simulation
---------------------

The gate-level runs take the netlist of ``make synth-top-min``, the whole
design at 640 pixels, ``CACHE_KB`` 16 and 8 reads, with the unit hierarchy
kept. On main at 7f34674 that netlist has 1,163,332 cells, of which 148,028
are flip-flops, and 421 macros, nearly as many cells as the default build
(1,233,650). Few units shrink with the parameters, and the smaller RAMs of the
decimator and of the matcher fall below the macro size there and are built
from flip-flops. The default netlist is not simulated.

The standard cells are simulated from the ASAP7 models of the
OpenROAD-flow-scripts platform (``platforms/asap7/verilog/stdcell``): every
``*RVT*.v`` file and ``empty.v`` in Icarus. Verilator reads the same files
without the sequential one, because it does not run the sequential tables.
Its flip-flops come from ``dff.v`` of the platform and from
``dv/gate/tsh_gate_flops.v``, which models ``DFFHQx4``, the one flip-flop
that the flow maps to and that ``dff.v`` lacks. The macros are simulated from
the models in ``rtl/common/macros``. The make targets read the cell models
where the flow installs them, and no cell model is kept in the repository.

Memory limits both runs. Measured on the 92,597 cells of the filter's row
store (``u_filter.u_rows``) of the same netlist, the Icarus compiler takes
about 10 KB a cell and its simulator about 3.5 KB, and a Verilator lint pass
alone about 17 KB. The Icarus compile of the whole min netlist peaked at
11.7 GB, and ``make gate-x`` took 6 minutes. The Verilator build of
``make gate-test`` would need about 20 GB before its C++ compile, more than
the shared machine leaves free, so it has not been run on this netlist.

``make gate-x`` holds the block in reset for 16 clocks from the all-X state
of Icarus, with the stream and bus peers idle and every input known, and
then checks for 256 clocks that ``s_axis_tready``, ``m_axis_tvalid``, the
valids and readies of the AXI master, ``pready`` and ``irq`` are known. It
also checks that the outputs which the interface specification gives as low
after reset (section Reset) are low in the first clock.

``make gate-test`` runs one test of the top-level list (``GATE_TEST``) on the
netlist through the run script of ``make test``. The testbench is built from
a copy of the top-level one (``dv/gate/variant.sh``) with these changes:

* The peak table monitor and the line buffer occupancy read the nets of the
  top's interface instances, which the netlist keeps under escaped names
  (``\peaks.req_valid``).
* The tests read no signal inside a unit. The line buffer capacity of
  ``throughput`` and the decimated-luma queue figures of ``write_stall`` are
  constants in the copy, so those two tests must not be run on a netlist.
* Only the port checkers are bound (AXI, both streams and APB), with the
  parameters of the min build. The unit checkers and their cover properties
  bind into RTL modules and are left out, and so is the top checker of the
  event buses.

CI time
-------

``make ci`` measures its own cost against one top-level test. Each part of
it runs in a make of its own: the four testbench builds, ``test-top``,
``mutants``, ``formal``, the cache testbench builds and tests, ``elab``,
``lint``, the FFT testbench build and tests, ``test-ram``, ``test-numpy``,
``test-model`` and ``coverage``. At the end it prints the processor time of
each part and of the whole run (user and system time of every child), the
processor and wall time of ``pan`` default 32 in the same run and the ratio
of the two processor times against its target of 100 (``CI_CPU_RATIO``).
The ratio is above the target, which the Release notes list as a known issue,
so a ratio above it is reported as missed and does not fail the run. A
missing run time of ``pan`` 32 fails it. ``pan`` 32, five frames
of 512 x 256 on the instrumented default build, runs first and alone in
``test-top``, so the ratio does not depend on the speed of the machine.
The limit leaves room for a landing to pass CI's 120 minutes on a slower
machine with two cores. ``test-top`` ends with the processor time of every
line of the test list, costliest first, and ``mutants`` with that of every
build, run and proof, so new tests can be budgeted from the last run.

The 1080p480 raster tests run on 256 active lines in ``make test`` and on
the full 1,080 in ``make test-long``. Each keeps the 592.6-clock line period,
the blanking (45 lines, or 45 in every 1,080 for ``fft_busy`` and
``pan_reads``), the read latency, the frame count and every check. A
256-line frame holds 32 block rows and two whole window rows. The three
frames are a restarted frame, a frame searched from the zero vector and the
peaks, and a frame that also takes the temporal vectors of the one before,
and the (+8, +4) to (+8, +7) pans keep their four vertical phases. The
cache is invalidated at every rotation, so every frame starts cold at both
sizes, but the first and last block rows weigh about four times as much in
a 256-line frame. The table gives the figures of both sizes. The 256-line
figures were taken on main at bb7e693 with four jobs on the shared
machine, and the 1,080-line figures on earlier trees, those other than
``traffic`` 59 when those lines were part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - 256 lines (``make test``)
     - 1,080 lines (``make test-long``)
   * - ``throughput`` 1
     - never held off, line buffer at most 16 of 20 slots, 7.56 reads in
       flight on average and 24 at most, 1.167 frame sizes of reference
       reads
     - never held off, at most 16 of 20 slots, 8.43 reads in flight on
       average and 24 at most
   * - ``traffic`` 50 to 53
     - 1.231, 1.177, 1.175 and 1.310 frame sizes, never held off
     - 1.240, 1.188, 1.187 and 1.328 frame sizes, never held off
   * - ``traffic`` 55 to 58
     - 1.207, 1.158, 1.153 and 1.301 frame sizes, never held off
     - 1.232, 1.197, 1.208 and 1.283 frame sizes, never held off
   * - ``traffic`` 59, five frames
     - held off for 47,409, 67,477 and 64,394 clocks in frames 2 to 4,
       2.250 frame sizes, 3.99 beats a read
     - held off for 300,468, 286,133 and 254,824 clocks in frames 2 to 4,
       3.97 beats a read, 16.15 cache reads in flight on average
   * - ``write_stall`` 60 and 61
     - 4,480 and 4,520 clocks from line 131 pass, at 4,480 at most 69 of
       128 decimated luma beats queued
     - 4,480 and 4,520 clocks from line 515 pass
   * - ``fft_busy`` 61
     - 85.1% of the frame time, 4,473 clocks per window
     - 80.5% of the frame time, 4,475 clocks per window
   * - ``back_to_back`` 401
     - 12 frames, late windows from 3 in frame 2 to all 30 from frame 9,
       206 in all, the input held off for 8,019 clocks in frame 9 and 9,372
       a frame from frame 10, ERROR reads PEAK_LATE alone
     - 30 frames, late windows from 3 in frame 2 to all 30 from frame 9,
       746 in all, the input held off for about 9,375 clocks a frame from
       frame 10, ERROR reads PEAK_LATE alone

Against the 1,080-line figures of the earlier tree, the reference traffic
is lower on 256 lines on every pan but (−16, +24), by at most 0.055 frame
sizes, and 0.018 higher on that one. The FFT
engine's share rises, because its windows need the same clocks each and
a 256-line frame has no lines below its last window row, where a 1080-line
frame has 56, so the shorter run checks the engine's rate more tightly.
Reads in flight fall, because the 45 blank lines, in which no block is
searched, are a larger part of the frame. The write stall of ``write_stall``
begins three lines into a window row at both sizes (line 131 of 256, line
515 of 1,080). On the min build at 256 lines, ``fft_busy`` 63 kept the
engine busy for at most 88.3% of the frame (4,642 clocks per window), and
``pan_reads`` 403 read 1.295 frame sizes per searched frame. Both passed.

``traffic`` 59, the range-limit objects, is a known failure at both sizes.
Its twelve objects stand in three rows of a 1080-line frame, and CI runs it
on 256 lines for five frames with ``+PERF``, which read 2.250 frame sizes.
With three frames the 256-line run reaches only 1.909 frame sizes, below
the 2 that the sequence is built to reach, so it keeps five. Its 256-line
line took 181 and 269 s of processor time in two runs on the loaded
machine, and the full-size run (about 940 s on the slower CI host) stays in
``make test-long``. The multi-object sequence of ``traffic`` 54 runs at full
size in CI, because its objects reach line 980.

These runs moved to ``make test-long`` and are not run in CI:

* ``back_to_back`` 402, twelve frames of 1920 x 1080 back to back, the
  sequence of 404 with another seed and a quarter of its frames, and 401
  for its full 30 frames. CI keeps ``back_to_back`` 401 on 1920 x 256 for
  twelve frames, which covers the growth of the late windows up to all 30
  from frame 9 and the correlation's hold-off of the input from frame 10.
  On the slower CI host both runs were stopped by the earlier 900-s
  wall-clock limit.
* ``traffic`` 51 and 52, the (+8, +5) and (+8, +6) pans, and ``traffic``
  56 and 57, the (0, −24) and (+24, −24) pans, at 256 lines. They read the
  least of their groups (1.177 and 1.175 frame sizes of the four vertical
  phases, 1.158 and 1.153 of the 24-line pans, on 256 lines). CI keeps the
  two of each group that read the most, ``traffic`` 50 and 53 (1.231 and
  1.310) and 55 and 58 (1.207 and 1.301), so the 1.35-frame-size target
  stays measured at two vertical phases and on a vertical and a diagonal
  24-line pan. ``make test-long`` runs all eight at 1,080 lines.

The known failures run on the raster build, because a failed run is left
out of the coverage merge (see Choice of the instrumented lines).

The testbench builds take their optimization from ``OPT_FAST`` and
``OPT_SLOW`` alone. Verilator's make rules place the user CFLAGS after both
levels, so an optimization level in ``TB_CFLAGS`` would override them, and
``TB_CFLAGS`` is empty by default. The builds are compiled as follows.

.. list-table::
   :header-rows: 1

   * - Build
     - ``OPT_FAST``
     - ``OPT_SLOW``
   * - default (instrumented for coverage)
     - ``-O2``
     - ``-O0``
   * - raster
     - ``-O2``
     - ``-O0``
   * - min, max and the top-level builds of the mutant copies
     - ``-O1``
     - ``-O0``

The slow code runs only at initialization, so ``-O0`` costs the runs
almost nothing. The min and max builds run few and short tests, and their build
takes most of their cost. On the shared machine the default parameters
took 395 s of processor time to build at ``-O1`` against 886 s at ``-O2``
throughout, and ``write_stall`` 60 on 256 lines ran in 55.8 s against
43.8 s. The raster build stays at ``-O2`` for its fast code, because its
runs would lose about as much as its build would save.

The make of every testbench build also reads ``dv/tb/tb_objects.mk``, which
adds ``-fno-gcse`` to ``OPT_FAST`` and compiles the test module at ``-Og``.
The test module is one coroutine that holds every test. At ``-O2`` it took
more than a third of the build, and at ``-O0`` its calls of Verilator's
inline helpers took about 5% of a run, against under 1% at ``-Og``.
Verilator writes single C++ files (``--output-groups 0``), and
``tb_objects.mk`` joins the other fast files into three groups and the slow
files into three more, because Verilator's own groups put the test module
into a group with evaluation code. A group lets gcc inline across its files,
and ``pan`` 32 ran about 5% slower from single files. On the shared machine
at a load average of about 7, the instrumented default build took 382 s of
processor time against 592 s with Verilator's groups, and the coverage data
of ``pan`` 32 did not change.

``elab`` reads the default, min and max parameter sets (``ELAB_BUILDS``),
which between them give every parameter each value of the seven lint
builds. ``lint`` still reads all seven. Each elaboration took about 122 s
of processor time on the shared machine, 59% of it in Yosys's ``check``.

The largest costs of ``make ci`` are builds. On the shared machine
(cores 2 to 7 at a load average of 25 to 35), with ``pan`` 32 at 71.1 s of
processor time, the instrumented default testbench took 839 s to build
(11.8 times ``pan`` 32), the raster build 886 s, and ``elab`` 122 s on
each of the seven builds that it then read. The 256-line
raster runs took 94 to 116 s each (``write_stall`` about 40 s), and
``back_to_back`` 401 288 s. The formal tasks, run three at a time on the
same cores, took the wall-clock times below (processor time as SymbiYosys
reports it in brackets). Their depths and engines are unchanged.

.. list-table::
   :header-rows: 1

   * - Task
     - Time (s)
   * - ``tsh_axi_arb.sby`` prove, cover, bmc
     - 81 (10), 17 (2), 85 (11)
   * - ``tsh_stats.sby`` prove, cover
     - 38 (5), 59 (9)
   * - ``tsh_filter_lane.sby`` prove
     - 166 (36)
   * - ``tsh_axi_wr_arb.sby`` prove, cover
     - 334 (45), 8 (1)
   * - ``tsh_raster_out.sby`` prove, cover
     - 636 (84), 19 (3)
   * - ``tsh_linebuf.sby`` prove, cover
     - not finished after 1,560, 130 (19)
   * - ``tsh_cache_tags.sby`` prove_chroma, prove_luma, cover
     - 29 (4), 195 (27), 24 (4)
   * - ``tsh_cache_tags.sby`` prove_cache, cover_cache
     - 217 (38), 452 (92)
   * - ``tsh_cache_mshr.sby`` prove, cover
     - 805 (174), 166 (33)

In a later run at a load average of 20 to 40, ``tsh_linebuf.sby`` prove
(``abc bmc3`` to depth 24) passed after 3,326 s of wall-clock time and
587 s of processor time, the largest formal cost. ``tsh_cache_mshr.sby``
prove took 208 s of processor time, run alone on the same machine.

The current tree has not been measured in full. At a load average of 20
to 40, with ``pan`` 32 at 62.7 s of processor time, its min and max builds
took 528 s and 534 s (8.4 and 8.5 times ``pan`` 32), ``elab`` 440 s for its
three sets (7.0 times), ``formal`` 1,298 s (20.7 times) and the 14 lines of the test list on the min and
max builds 735 s, of which ``wide_objects`` 302 took 276 s and ``pan`` 40
209 s. All 14 passed. The figures below are of the tree
before the optimization levels, the elaboration sets and the traffic runs
of this section were changed. On a clean clone with an empty HOME, pinned to six
cores (``taskset -c 0-5``) while a layout and two syntheses ran on the other
two, ``.ci/run`` passed in 41.0 minutes. ``make ci`` took 13,427.3 s of
processor time, 213.8 times the 62.8 s of ``pan`` 32 in the same run, so
it misses its target of 100. The parts took:

.. list-table::
   :header-rows: 1

   * - Part
     - Processor time (s)
   * - testbench builds
     - 2,588.7
   * - ``test-top``
     - 5,609.8
   * - ``mutants``
     - 2,397.2
   * - ``formal``
     - 974.4
   * - ``elab``
     - 891.9
   * - cache testbench builds and tests
     - 669.5
   * - ``test-ram``, ``lint``, ``test-numpy``, the FFT testbench, ``test-model`` and ``coverage``
     - 295.6

At that processor time a run on two cores cannot take less than about 112
minutes, against under 100. A 2-core run of the released tree was not
timed. An earlier 2-core run of the tree before the half-pel correction
and the ingress checker, with the other six cores at a load average of 25
to 35, had finished ``make mutants`` in 2,613 s of processor time and the
testbench builds after about 50 minutes, and was not run to its end.

The lines added later are not in the figures above. Run through the script of
``make test-top`` (``dv/tb/run_tests.sh``, two at a time) at a load average
of about 25, ``tracked_player`` default 85, ``flat_still`` default 89 and
``strength_pan`` default 86 to 88 took 224.6, 108.1, 72.2, 93.9 and 92.5 s
of processor time on the instrumented default build. ``static_pan`` raster
90 took 151.5 s on the raster build, measured before the matcher took the
zero vector for blocks at rest, and 295.2 s on the instrumented default
build with it. Together they add about 743 s, 11.8 times the 62.8 s of
``pan`` 32.
The four lines of ``halfpel_vectors`` took 23.7, 24.6, 25.1 and 24.4 s
(seeds 7, 55, 14 and 19) on the raster build, run the same way.

Coverage
--------

Coverage is taken from the top-level runs of ``make test``, so the test list
runs once in ``make ci``. The default testbench build is compiled with
``--coverage-line --coverage-user`` (the builds named by
``TB_COVERAGE_BUILDS``, which ``dv/coverage/coverage.mk`` sets to default),
which gives line, branch and cover property points. Every run of it writes
its data file beside its log (``build/tb/logs``, one file per line of the
test list). The min and max builds are not instrumented.
``dv/coverage/tsh_coverage.vlt`` keeps the testbench, the tests, the
checkers and the macro simulation models out of the line and branch
instrumentation, while the cover properties of the checkers are still
counted. The slow (initialization) code of the instrumented build is compiled
with ``-O0`` and without ``TB_CFLAGS``, because its coverage tables take far
longer to compile with optimization.

``make coverage`` depends on ``test-top`` and then merges the data files of
the passing runs of the default build with ``verilator_coverage``.
``make coverage-report`` does the same for the last run without starting it.
``coverage_report.py`` counts a point as hit when any instance of its module
hit it, and reports lines and branches for every unit (directory of rtl/),
for all of rtl/ and for the worst files. The target fails in any of these
cases:

* a line of the test list for the default build has no log, or its run
  passed without leaving a data file,
* no run of the default build passed,
* a line of a data file, of the exclusion list or of the cover point list
  cannot be parsed,
* the lines or the branches of rtl/ are below 90% (``COV_MINIMUM``),
* a cover point of ``dv/coverage/cover_points.list`` is missed in an
  instance and is not marked there as missed with its reason.

Runs that fail, the known failures among them, are left out of the merge
and named in the report. The macro simulation models (rtl/common/macros) are
left out of the figures, because they stand in for the PDK's memories. Every
further exclusion is a line of ``dv/coverage/exclusions.list`` with its
reason.

Cost of the instrumentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The instrumented build spends about 1.5 times the processor time of the
raster build on the same line of the test list. The table gives the
processor time (user and system) that ``dv/tb/run_tests.sh`` reports. The
two builds of each line ran at the same time on the shared machine, at a
load average of about 17 on its 8 cores, and printed the same ``PASS`` and
``measure`` lines.

.. list-table::
   :header-rows: 1

   * - Line
     - Raster build (s)
     - Instrumented build (s)
     - Ratio
   * - ``pan`` 32
     - 57.9
     - 86.7
     - 1.50
   * - ``random`` 102
     - 34.3
     - 53.3
     - 1.55
   * - ``narrow`` 71
     - 35.4
     - 55.3
     - 1.56
   * - All three
     - 127.6
     - 195.3
     - 1.53

Choice of the instrumented lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line of the default parameters runs on the instrumented default build only
when the coverage merge needs it. The lines of the default build are a set
whose data, merged, hits every line, branch and cover point (in every
instance) that the data of all lines of the default parameters hits
together. The set starts with the reference line ``pan`` default 32 and the
lines that alone hit a point, takes the line that adds the most points per
second of processor time until every point is hit, and then drops each line
that the others make redundant, costliest first. Every other line of the
default parameters runs on the raster build with the same seed and
plusargs, so its stimulus, checks and targets are those of the instrumented
run. A failed run is left out of the merge, so the known failures run on
the raster build. A new line of the default parameters is added on the
default build, and the set is chosen again from a run in which every line
of the default parameters ran instrumented.

The set was chosen from the data of ``make ci`` at 9e6509a, in which 75
lines ran on the default build and the 73 that passed hit 4,225 of the 4,505
points of their data. 19 of those lines hit the same 4,225 points, so the
merge of their data gives the same figures, and they took 747 s of the
4,089 s of processor time of the 75. The 19 lines are ``pan`` 32, 36, 37
and 64, ``scene_cut`` 44, ``cut_errors`` 72, ``write_error`` 25,
``status_random`` 60, ``random`` 101, ``aux_errors`` 48, ``ctrl_toggle`` 10,
``fallback`` 41, ``read_error`` 42, ``done_latency`` 126, ``base_midframe``
9, ``restart_layout`` 2, ``long_lines`` 6, ``truncated_long`` 7 and
``registers`` 17. The other 56 lines, among them the known failures
``flat_still`` 89 and ``tracked_player`` 85, took 3,342 s there.

On this tree, two at a time at a load average of about 17, the 19 lines
took 722 s on the default build and their merge reached 98.7% of 1,060 line
points and 97.3% of 2,018 branch points of rtl/, with the same cover points
hit and, in every unit, the same number of points missed as the merge of
the 73 runs at 9e6509a. The 56 lines took 2,164 s on the raster build and
gave the same ``PASS``, ``FAIL`` and ``measure`` lines as on the default
build at 9e6509a.

42 of the points are hit by only one of the 19 lines, against 19 by only
one of the 73 passing runs, so a change of the RTL or of a test is more
likely to leave a point to the raster lines alone. A merge that then misses
a point calls for the set to be chosen again.

Results
~~~~~~~

The last full run of ``make coverage``, in ``make ci`` on main at 7f34674,
reached 98.7% of 1,054 line points and 97.2% of 1,994 branch points of
rtl/, with every unit at 91.6% or more and 63 of the 68 cover points then
listed hit. The run of this tree is given in the README. The unit figures
below were taken by ``make coverage-report`` on the runs of ``make test`` of
the tree at ed7f1f4, in which the 1080p480 lines run on the raster build and
so add nothing. 62 runs of the instrumented default build passed and were
merged, and the known failures ``filter_pan`` 43 and ``band_pan`` 71 to 74
are left out. Verilator counts a line point for each block of statements
and a branch point for each arm of an ``if``, ``case`` or ``?:``.

The exclusion list now leaves out only the four constant functions with
which the RAM wrappers choose their macro shape at elaboration. Verilator
5.052 never counts a function arm that ends in ``return``, however often it
runs (shown on a small example), so every function of the RTL returns once,
at its end. The seven cache functions and the filter's ``divide_step``,
the last functions excluded for that reason, are now counted.

In the run at ed7f1f4 every unit reached 90% of its lines and of its
branches, and all of rtl/ reached 98.7% of 1,007 line points and 97.2% of
1,986 branch points. The lowest units are the branches
of rtl/corr (91.7%), whose pipeline stages are never held in these runs
(the ``else`` arms of ``if (move)``), and of rtl/cache (93.6%). The worst
files are ``tsh_cache_walk`` and ``tsh_cache`` (92.9% of 14 and 93.3% of 15
lines) and, for branches, ``tsh_corr_norm`` (65.0% of 40),
``tsh_corr_product`` (72.7% of 22), ``tsh_cache`` (81.2% of 16) and
``tsh_cache_chroma_port`` (84.4% of 32).

Before the 1080p480 lines moved to the raster build, the nine of them
(``throughput``, ``fft_busy`` 61, ``write_stall`` 60 and 61, ``traffic`` 50
to 54) added no line, branch or cover point to those of the other lines, on
the RTL before the stepped cache lookup and the run reads.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - rtl/axi/
     - 100.0% of 28
     - 100.0% of 32
   * - rtl/cache/
     - 98.1% of 154
     - 93.6% of 346
   * - rtl/common/
     - 100.0% of 14
     - 100.0% of 32
   * - rtl/corr/
     - 98.1% of 105
     - 91.7% of 240
   * - rtl/ctrl/
     - 100.0% of 55
     - 100.0% of 72
   * - rtl/fft/
     - 98.9% of 87
     - 98.5% of 134
   * - rtl/filter/
     - 100.0% of 127
     - 99.6% of 242
   * - rtl/ingress/
     - 100.0% of 49
     - 99.2% of 118
   * - rtl/linebuf/
     - 100.0% of 27
     - 100.0% of 38
   * - rtl/matcher/
     - 97.5% of 197
     - 98.4% of 386
   * - rtl/mcfetch/
     - 100.0% of 51
     - 100.0% of 98
   * - rtl/stats/
     - 100.0% of 23
     - 97.6% of 82
   * - rtl/top/
     - 100.0% of 2
     - 100.0% of 2
   * - rtl/writer/
     - 97.7% of 88
     - 99.4% of 164
   * - All of rtl/
     - 98.7% of 1,007
     - 97.2% of 1,986

Of the 68 cover points listed at 7f34674, 63 were hit. The five below are
missed and marked so in ``dv/coverage/cover_points.list``, so the target
passes with them. The cover of a block at rest whose zero vector is kept
(``tsh_matcher_chk.c_rest_zero``), listed since, is hit 48 times in
``scene_cut`` 13.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason, and the test that would reach it
   * - ``tsh_writer_chk.c_retire_waits_for_response``
     - The last write responses of a frame return before its last output
       line leaves in every test. A test that holds ``awready`` and
       ``wready`` across the end of a frame would reach it.
   * - ``tsh_cache_chk.cover_luma_set_pinned``
     - No top-level frame pins every way of a luma set of the 64 KiB cache.
       The cache unit tests ``set_full`` and ``m2`` reach it.
   * - ``tsh_cache_chk.cover_all_mshrs_busy``
     - The property names every fill line (64 at 24 reads), and with reads
       of about 1.5 lines no top-level run holds them all. The multi-object
       sequence run by hand on the instrumented build confirmed it.
   * - ``tsh_cache_chk.cover_rotation_with_fills``
     - The first block of a searched frame waits for the reference of the
       frame before, so no top-level run requests a rotation while a fill is
       outstanding. The cache unit test ``rotation`` requests one.
   * - ``tsh_matcher_cover.eight_candidates``
     - No scene of the test list gives a block four admitted peaks, two
       neighbour peaks, the zero vector and a temporal vector that all
       differ. A scene with four objects moving
       differently inside one window would reach it.

The cover of a write-back granted in the clock in which ``processed``
advances (``tsh_filter_chk.row_edge_write``), listed since, is missed. In
``stall_pan`` and ``short_long_pan`` on about 280 seeds and in 26 other
lines of the test list, ``processed`` moved two clocks after the last
write-back of every block row that ended in a filtered block. The next
row's first write-back
followed two clocks later, or one clock later where a refusal at the line
buffer port had delayed the last write-back by one clock. A delay of
exactly two clocks would reach the point, and no run showed one.

``cover_fallback`` of the cache checker is not listed, because an oversized
footprint can occur only at ``CACHE_KB`` 16 (Reference tile cache document,
section Oversized footprints) and the instrumented build has 64.

The protocol models, their sizes and what they leave out are described in
the Reference tile cache document, section Protocol models.

Formal proofs
-------------

``make formal`` runs the SymbiYosys harnesses of ``dv/formal``. Each harness
holds one unit at a small size, drives its inputs freely within the rules
that the neighbouring units keep, and states every property as a
one-expression immediate assertion, because Yosys with read_slang accepts no
other form. Yosys, abc and the solvers run with ``TMPDIR=/tmp``. A proof by
k-induction or PDR holds in every reachable state of the harness. A bounded
proof holds only for the stated number of clocks after reset. Every property
is also written as a concurrent assertion in the bound checker of the unit,
so it runs in every top-level test, and every rule that a harness assumes of
a neighbour is checked there as well. A proof that fails, errors or ends
undecided fails the target. The cover tasks of ``tsh_cache_mshr`` and
``tsh_cache_tags`` (``cover_cache``) have their trace waveforms written by
the Yosys simulator from the solver's witness (SymbiYosys option
``vcd_sim``), which takes less time than the solver's own writer on these
harnesses.

.. list-table::
   :header-rows: 1
   :widths: 16 20 14 14 36

   * - Harness
     - Unit and size
     - Method
     - Engine
     - Properties
   * - ``tsh_axi_arb``
     - ``tsh_axi_arb``, read half, ``MAX_OUTSTANDING_READS`` = 8, bursts of
       any length
     - k-induction, depth 4
     - smtbmc yices
     - IDs are taken from the pool and returned once, and every R beat reaches
       the client that took its ID with the tag of that request. The proof
       also passes with the longer cache read bursts merged, which leave the
       arbiter unchanged. The ``bmc`` task checks the same
       properties from reset for 32 clocks with abc bmc3, which reaches a
       full pool within the bound.
   * - ``tsh_axi_wr_arb``
     - ``tsh_axi_wr_arb``, order queue of 4 bursts
     - PDR
     - abc pdr
     - Every AW leaves in grant order, every W beat comes from the client
       that owns the data channel and leaves in order, and every B response
       reaches the client of the oldest burst without one
   * - ``tsh_linebuf``
     - ``tsh_linebuf``, ``MAX_LINE_WIDTH`` = 64 (four words a bank)
     - bounded, 24 clocks
     - abc bmc3
     - The ingress never writes a RAM word that holds a word of a held line,
       a port reaches a word of a held line only after that line wrote it,
       and no port reaches the RAM word of another line
   * - ``tsh_raster_out``
     - ``tsh_raster_out``, ``MAX_LINE_WIDTH`` = 64, frames of two lines and
       16 to 64 pixels
     - bounded, 20 clocks
     - abc bmc3
     - Every beat carries the next four pixels in raster order, ``tuser``
       marks pixel (0, 0), ``tlast`` the last beat of a line, no line leaves
       before it is processed, and a held beat stays
   * - ``tsh_filter_lane``
     - ``tsh_filter_lane``, all ten stages
     - k-induction, depth 11
     - smtbmc bitwuzla
     - Each output sample lies between the current sample and the
       prediction that the lane uses, also with the half-pel correction, and
       the correction lies between 0 and *cur* − *M* and is zero outside
       half-pel FILTER pixels
   * - ``tsh_stats``
     - ``tsh_stats``
     - k-induction, depth 24
     - smtbmc yices
     - The histogram queue never overflows
   * - ``tsh_cache_tags`` (``prove_chroma``, ``prove_luma``)
     - ``tsh_cache_tags``, both groups of ``CACHE_KB`` = 16 (chroma 2 sets
       x 16 ways, luma 8 sets x 16 ways)
     - k-induction, depth 5 (chroma) and 2 (luma)
     - smtbmc yices
     - In the clock after ``invalidate``, and until a step is presented or
       a fill completes, no line is valid, pending or pinned. In every state
       a line that is valid, pending or pinned has been allocated since the
       last invalidation.
   * - ``tsh_cache_tags`` (``prove_cache``)
     - ``tsh_cache``, ``CACHE_KB`` = 16, ``MAX_OUTSTANDING_READS`` = 8
     - k-induction, depth 2
     - smtbmc yices
     - No line of either group is valid, pending or pinned in the clock of
       ``rotate.done``, the cache invalidates only with every MSHR free and
       every block of the old frame retired, and every lookup step of both
       groups is aligned as the tag store harness assumes
   * - ``tsh_cache_mshr``
     - ``tsh_cache_mshr``, ``MAX_OUTSTANDING_READS`` = 8 (8 MSHRs, 24 fill
       lines)
     - bounded, 8 clocks
     - smtbmc bitwuzla
     - Until its last beat every busy fill line is on the chain of exactly
       one busy MSHR, every read request covers exactly the lines of its
       MSHR, and no cache line is held by two busy fill lines. Every R beat
       is steered to the current fill line of the MSHR named by its tag, and
       every row pair and completion carries the group, set, way and address
       of the line that its fill line was allocated for.

Harness rules
~~~~~~~~~~~~~

Each harness asserts reset in its first clock. The rules below are the
assumptions of each harness. The concurrent assertion named after each rule
checks it in the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Harness
     - Assumption
     - Checked in simulation by
   * - ``tsh_axi_wr_arb``
     - A client holds its AW request, address and length until it is
       granted, and sends len + 1 beats with ``w_last`` on the last. The
       memory answers only bursts whose AW and last W beat it has taken.
       Addresses and data are 8 bits wide, zero-extended.
     - ``tsh_axi_chk`` (handshakes held, burst length) and
       ``tsh_axi_arb_chk.b_for_burst``
   * - ``tsh_linebuf``
     - Frame widths are fixed, a multiple of 16 from 16 to 64 pixels. The
       ingress writes the words of a line in order from column 0 with one
       line meta, and ``mark_eof`` never meets a last word. A line is
       released only while one is held. A port reaches only a complete line
       that is not released, within the words of its width.
     - ``tsh_linebuf_chk.write_column_in_range``, ``mark_eof_not_with_last``,
       ``released_behind_written`` and ``access_complete_line``
   * - ``tsh_raster_out``
     - Frame widths are fixed, a multiple of 16 from 16 to 64 pixels. A frame
       has two lines and takes the next context, so the line meta of a slot
       is fixed. ``processed`` moves by up to three lines a clock and stays
       within 80 lines of the output. The line buffer may refuse any read and
       answers a granted one two clocks later.
     - ``tsh_writer_chk.a_raster_processed`` and ``a_raster_response``, and
       ``tsh_linebuf_chk.response_after_latency``
   * - ``tsh_filter_lane``
     - The block gains meet the clamp of the output stage (k_min at most 128,
       span at most 128 - k_min), and the parameters of each stage belong to
       the pixel in that stage.
     - ``tsh_filter_chk.lane_gains_clamped``
   * - ``tsh_cache_tags`` (tag store)
     - A lookup step starts on an even tile column, and on an even half-tile
       row where a step of the group has two rows. A fill completes only a
       set and way that an allocation of the group has named since the last
       invalidation and that has not completed since. Every other input,
       ``invalidate`` among them, is free in every clock.
     - ``tsh_cache_tags_chk.step_aligned`` and ``completion_owed``
   * - ``tsh_cache_tags`` (cache)
     - A rotation request keeps its tag and first block number until
       ``done``. Every other input of the cache is free.
     - ``tsh_cache_chk.request_held``

   * - ``tsh_cache_mshr``
     - A lookup allocates only with its grant and ``mshr_one``, and a whole
       tile only with ``mshr_two`` and in two different ways. A line is not
       allocated again from its allocation to its completion. R beats come
       only for a read whose request was taken in an earlier clock,
       ``ar_len`` + 1 of them in address order with ``r_last`` on the last.
       A fill buffer drains every row pair it was given once, in a later
       clock and on the port of its group. ``ar_ready``, the responses, the
       data and the read base are free.
     - ``tsh_cache_mshr_chk.luma_alloc_offered``, ``chroma_alloc_offered``,
       ``luma_pair_offered``, ``chroma_pair_offered``,
       ``tile_lines_distinct``, ``alloc_not_pending``, ``beat_in_flight``,
       ``last_beat_exact``, ``luma_drain_pushed`` and ``chroma_drain_pushed``

The tag store harness models rotation by its ``invalidate`` input alone.
The conditions under which the cache raises it (no lookup in either
pipeline, every MSHR free, both read ports idle) are not assumed, so the
proof also covers a step or a completion in the clock of the invalidation.
The harness records every set and way named by ``alloc`` and
``alloc_pair`` since the last invalidation, and the fills still owed to
them, from the ports of the tags. The lemmas tie the decide and tag write
stages to these records. The cache harness discharges the step rule of the
tag store harness, and the completion rule is checked only in simulation.
The tag store ``cover`` task reaches an invalidation with a valid, a
pending and a pinned line at step 5. ``cover_cache`` reaches an
invalidation of the cache with a valid, pinned line in each group at step
12, after a whole fill. A pending line never meets an invalidation of the
whole cache, because rotation waits for every MSHR.

The line buffer harness watches one word of the ring, a slot and column
chosen freely and then held. It records the bank and RAM word where the
ingress wrote it, taken from the RAM ports of the line buffer, and forgets it
when the line is released. Every property is stated against that word, which
covers every word because the choice is free. The harness also holds the
invariants that tie its counts to the line buffer and place the watched word
at the bank and word of its slot in the present layout. They hold within the
bound, but k-induction with them at depth 1 did not finish in 10 minutes, so
the proof is bounded. Within 24 clocks 20 one-word lines can be held, so the
ingress meets a held line on one bank, which the ``cover`` task reaches at
step 21. The raster harness answers every read with a word
whose beats name their slot, their line within the frame and their first
pixel, so the output check needs no copy of the data. At the full rate its
bound covers every beat of a 16 x 2 frame and the first beat of the next
one, which the ``cover`` task reaches at step 16.

The MSHR harness checks the unit against a reference of the allocations,
``tsh_cache_mshr_ghost``, which the bound checker uses as well. The
reference learns the MSHR of an allocation from the open read of its group
in the clock after the read issue stage, and it names fill lines only by
the registers of that stage, so it does not depend on how free entries are
found. A read serves up to 8 lines, each held in a fill line from the shared
pool and linked from the current fill line of the MSHR, so the properties of
the cache are stated in that structure:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cache property
     - Stated as
   * - Each MSHR serves exactly one line
     - Each MSHR serves exactly one read, the fill lines on its chain are
       exactly the lines allocated to that read from its next beat on, and
       its read request covers exactly those lines
   * - Each line at most one MSHR
     - Every busy fill line is on the chain of at most one busy MSHR (exactly
       one until its last beat), and no cache line (group, set and way) is
       held by two busy fill lines
   * - Every fill beat is written to the line of the MSHR that issued it
     - Every R beat is steered to the current fill line of the MSHR named by
       its tag in its beat phase, and every row pair pushed to a fill buffer
       and every completion carries the line of the fill line that assembled
       it

The second property is stated for one cache line, chosen freely and then
held, which covers every line. The harness also holds about 60 invariants
that tie the request queue, the open reads, the issue stage, the fill line
records, the chains and the beat assembly to the reference, and they are
checked within the bound as well. They were written for a proof by
induction, but a 1-induction over all assertions did not finish within 10
minutes with yices or with bitwuzla, so the proof is bounded. Within 8
clocks allocations can join a read, its request can be taken and its first
row pair can reach a fill buffer, but no line completes and no fill line or
MSHR is used a second time. Completions and the reuse of entries are checked
only by the bound checker in simulation. The ``cover`` task reaches a chain
of 8 fill lines and beats of two reads interleaved at step 7, and every MSHR
busy at step 10.

The concurrent assertions below state the same properties in the bound
checkers. The line buffer checker places the words of a slot by the slot
rule of the Pixel line buffer document (section Line ring) instead of
reading the RAM ports.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Harness
     - Concurrent assertions
   * - ``tsh_axi_arb``
     - ``tsh_axi_arb_chk.r_to_issuer``, ``r_tag_of_issuer``,
       ``r_only_from_port``, ``busy_count`` and ``pixel_within_limit``
   * - ``tsh_axi_wr_arb``
     - ``tsh_axi_arb_order_chk.one_grant``, ``aw_in_grant_order``,
       ``w_to_data_owner``, ``w_in_order``, ``b_to_issuer`` and
       ``b_only_after_response``
   * - ``tsh_linebuf``
     - ``tsh_linebuf_chk.no_write_to_held_line``, ``access_own_word`` and
       ``access_complete_line``
   * - ``tsh_raster_out``
     - ``tsh_writer_chk.a_axis_raster_order``, ``a_axis_line_length``,
       ``a_axis_tuser``, ``a_axis_line_written`` and ``a_axis_hold``
   * - ``tsh_filter_lane``
     - ``tsh_filter_chk.output_between_cur_and_mc``, ``correction_range``
       and ``lane_gains_clamped``
   * - ``tsh_cache_tags`` (tag store)
     - ``tsh_cache_tags_chk.rotation_clears_lines``,
       ``nothing_after_rotation``, ``live_line_allocated`` and
       ``pinned_line_allocated``, and the lemmas ``settled_pipeline_empty``,
       ``owed_allocated``, ``decide_aligned``, ``write_aligned``,
       ``write_to_allocated`` and ``hit_on_allocated``
   * - ``tsh_cache_tags`` (cache)
     - ``tsh_cache_chk.no_line_survives_rotation`` and
       ``rotation_waits_for_fills``, and ``tsh_cache_tags_chk.step_aligned``
   * - ``tsh_cache_mshr``
     - ``tsh_cache_mshr_chk.busy_lines_match``, ``owned_by_busy_read``,
       ``chain_link``, ``read_busy_match``, ``current_is_next_line``,
       ``sent_has_line``, ``issued_match``, ``one_fill_line_per_line``,
       ``join_free_read``, ``join_open_read``, ``ar_covers_lines``,
       ``beat_accepted``, ``beat_to_current``, ``last_beat_of_read``,
       ``luma_row_expected``, ``chroma_row_expected``, ``row_of_line``,
       ``row_once``, ``luma_complete_expected``,
       ``chroma_complete_expected``, ``luma_complete_line`` and
       ``chroma_complete_line``

Fault checks
~~~~~~~~~~~~

Each proof was run once against a copy of the RTL with a one-line fault, and
failed. The copies were made under ``build/`` and never committed.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Harness
     - Fault
     - Failed assertion
   * - ``tsh_axi_arb``
     - The owner of a new read ID recorded as ``granted ^ 1``, so its beats
       would go to the neighbouring client
     - ``slice_out_held`` (an invariant) at step 2 of the base case
   * - ``tsh_axi_wr_arb``
     - ``w_push`` without ``w_active``, so the data channel takes beats with
       no burst granted
     - ``w_in_order``
   * - ``tsh_linebuf``
     - ``rotate_grant`` without ``!taken``, so every shared port that asks
       for a bank is granted it
     - ``matcher_reads_written`` at step 2
   * - ``tsh_linebuf``
     - ``shared_open`` without ``!ingress_hit``, so a shared port is granted
       a bank in the clock of an ingress write to it
     - ``filter_reaches_written`` at step 21
   * - ``tsh_raster_out``
     - ``word_pop`` at beat 2 of a word instead of beat 3, so the last beat
       of every word is lost
     - ``beat_in_raster_order`` at step 11
   * - ``tsh_filter_lane``
     - The gating product of stage 7 shifted by 7 instead of 8, so the luma
       gain can pass 128
     - ``output_convex``
   * - ``tsh_filter_lane``
     - The luma difference of stage 4 not reduced by the half-pel
       correction, so the blend starts from *M* + *c* but adds *k* times
       *cur* − *M*
     - ``output_convex`` at step 10
   * - ``tsh_filter_lane``
     - The half-pel correction formed without ``!fallback_s2``, so a
       FALLBACK pixel can be corrected
     - ``correction_range`` at step 3
   * - ``tsh_cache_tags`` (tag store)
     - The invalidation of ``state`` and ``pinned`` skips way 0, which is
       the first victim of an empty set
     - ``rotation_clears_lines``, ``nothing_after_rotation``,
       ``live_line_allocated`` and ``pinned_line_allocated``, at step 4 of
       the chroma base case and in the luma induction step. A bounded run of
       the luma group fails them at step 4. In simulation the same fault
       fails ``tsh_cache_tags_chk.live_line_allocated`` in the cache unit
       test ``rotation`` on the small build.
   * - ``tsh_cache_tags`` (tag store)
     - The same invalidation skips way 15, which becomes a victim only after
       the other 15 ways of its set
     - The same four assertions, in the induction step of both groups. A
       bounded run of 10 clocks passes on this fault.
   * - ``tsh_cache_tags`` (cache)
     - ``invalidate`` without ``quiet``, so the cache rotates with fills in
       flight
     - ``rotation_waits_for_fills`` in the induction step, and at step 3 of
       a bounded run
   * - ``tsh_cache_tags`` (cache)
     - ``rotate.done`` raised in every state but idle, so it is also raised
       while the rotation waits
     - ``no_line_survives_rotation`` in the induction step. A bounded run
       fails the lemma ``wait_has_request`` at step 3.
   * - ``tsh_cache_mshr``
     - A new read starts at ``issue_last`` instead of ``issue_first``, so
       the beats of a whole tile would go to its second line first
     - ``open_2`` (an invariant of a new read in the clock after the issue
       stage) at step 3
   * - ``tsh_cache_mshr``
     - A beat written to the next fill line of its MSHR (``beat_line``
       taken through ``line_next``)
     - ``record_1`` (the errored bit of a fill line against the reference)
       at step 6

The statistics queue proof was not run against a fault here. The beat
written to the next fill line also fails ``tsh_cache_mshr_chk.row_of_line``
in the cache unit testbench (test ``random``, seed 3, small build).

Results
~~~~~~~

All proofs pass. The run times below are the wall-clock times of each task
in one run of ``make formal`` on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``tsh_axi_arb.sby prove``
     - Proved, k-induction at depth 4
     - 2 s
   * - ``tsh_axi_arb.sby cover``
     - All three points reached
     - 1 s
   * - ``tsh_stats.sby prove``
     - Proved, k-induction at depth 24
     - 1 s
   * - ``tsh_stats.sby cover``
     - Reached
     - 4 s
   * - ``tsh_filter_lane.sby prove``
     - Proved, k-induction at depth 11
     - 122 s, run alone (see below)
   * - ``tsh_axi_wr_arb.sby prove``
     - Proved by PDR
     - 40 s
   * - ``tsh_axi_wr_arb.sby cover``
     - Both points reached, the order queue full at step 5
     - 0 s
   * - ``tsh_raster_out.sby prove``
     - Passed, bounded at 20 clocks
     - 27 s
   * - ``tsh_raster_out.sby cover``
     - Second frame reached at step 16
     - 1 s
   * - ``tsh_linebuf.sby prove``
     - Passed, bounded at 24 clocks
     - 182 s
   * - ``tsh_linebuf.sby cover``
     - Ingress on the bank of a held line at step 21
     - 12 s
   * - ``tsh_cache_tags.sby prove_chroma``
     - Proved, k-induction at depth 5
     - 5 s
   * - ``tsh_cache_tags.sby prove_luma``
     - Proved, k-induction at depth 2
     - 28 s
   * - ``tsh_cache_tags.sby cover``
     - Invalidation with valid, pending and pinned lines at step 5
     - 5 s
   * - ``tsh_cache_tags.sby prove_cache``
     - Proved, k-induction at depth 2
     - 38 s
   * - ``tsh_cache_tags.sby cover_cache``
     - Both points reached at step 12
     - 91 s
   * - ``tsh_cache_mshr.sby prove``
     - Passed, bounded at 8 clocks
     - 78 s
   * - ``tsh_cache_mshr.sby cover``
     - All three points reached, every MSHR busy at step 10
     - 18 s
   * - All of ``make formal``
     - Passed
     - 8 min 41 s

The task times are those of separate runs on a loaded machine. One run of
the whole target with every harness above, except the arbiter's ``bmc``
task (about 5 s), passed in 8 min 41 s at a load average of about 12. The
filter lane proof was run again alone after the half-pel correction was
added, at a load average of about 35, and took 122 s (62 s of processor
time). The whole target has not been run again since.

Not proved
~~~~~~~~~~

* The rotation of the reference tile cache is proved at ``CACHE_KB`` 16
  only. The rule of the tag store harness that a fill completes only a line
  with a fill in flight is checked in simulation and not proved, and no
  proof looks at the tag bits of a line.
* The MSHR proof of the cache is bounded at 8 clocks. It leaves out the
  data path (the partial rows and the row pair data), the read address and
  which allocations join a read, which the cache checker and the unit
  testbench cover. It runs at 8 reads only, the smallest build, and the
  larger builds are left to the MSHR checker in simulation.
* The line buffer and raster proofs are bounded. The 80-line ring never
  wraps within the line buffer bound of 24 clocks, so no slot is reused, and
  the ingress meets a held line on one bank only with the one-word lines of
  the quarter layout. These cases are left to
  the line buffer checker in the top-level tests. The only frame that leaves
  whole within the raster bound is 16 x 2 pixels.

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
     - raster 1
     - 128 x 128 with EN clear, three frames, random input gaps and output
       ready
     - No AXI read or write is accepted
     - Frame processing with EN clear
   * - ``first_frame_layout``
     - raster 1 (128 x 128), min 22 (640 x 136), max 23 (4096 x 128),
       raster 24 (1920 x 200)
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
     - raster 3
     - 256 x 128 with EN and BYPASS, four frames, random timing, busy
       memory
     - none
     - BYPASS processing and BYPASS_ACTIVE, frames searched with their
       vector fields written
   * - ``filter_pan``
     - raster 4 (6, 2), 43 (5, 3)
     - 256 x 128 at the 1080p480 line ratio with blanking that leaves the
       correlation time for each frame, nine frames of a pan in half pixels
       per frame (``+VX``, ``+VY``) with noise of sigma 32 codes, busy
       memory, CONFIDENCE, PEAK_LATE, STATUS and FRAME_OUT polled
     - Luma PSNR of the last frame against the noiseless picture at least
       6 dB above the input's, and at least 95% of the blocks of its vector
       field within half a pixel of the pan in both components
       (``measure psnr``, ``measure vectors``)
     - Noise and vector targets after eight filtered frames, CONFIDENCE and
       PEAK_LATE on a pan
   * - ``band_pan``
     - raster 70 (6, 2), 71 (5, 3), 72 (1, 1), 73 (−3, 5), 74 (15, −7,
       512 x 256), 80 (9, 0), 81 (−2, 5) and 82 (−7, −3)
     - 256 x 128 unless given, nine frames of the band-limited texture
       panned by ``+VX`` and ``+VY`` half pixels per frame with noise of
       sigma 32 codes, and the timing, memory and polling of ``filter_pan``.
       At 7.5 pixels per frame about 40% of a 256 x 128 frame enters the
       view during its last eight frames, so seed 74 runs on 512 x 256,
       where about 21% does.
     - The checks of ``filter_pan``. The gain of every filtered frame is
       reported (``measure psnr frame``).
     - Noise and vector targets on integer and sub-pixel pans of one
       consistent scene, with the half-pel correction of the filter on
       vectors with a half pixel in x only, in y only and in both
   * - ``halfpel_pan``
     - raster 130 (7, 1), 131 (−5, 3), 132 (7, 3), 133 (−7, 1), 7 (−5, 3),
       14 (−3, −3)
     - 256 x 128, every register at its reset value except EN, nine frames
       (``+FRAMES``), so eight filtered after the restarted first, at one
       beat a clock, each followed by 11,000 clocks of
       blanking. The
       picture is the grid texture (see Grid texture) moved by ``+VX`` and
       ``+VY`` grid samples, that is half pixels, a frame, with Gaussian
       noise of sigma 32 codes on luma and 16 on chroma.
     - SCENE_CUTS is 0 at the end. The luma PSNR of the last frame is at
       least 6 dB above the input's, the output PSNR of no frame is below
       the input's, and at least 95% of the last frame's vectors lie within
       half a pixel of the motion (``measure psnr``, ``measure vectors``,
       ``measure scene cuts``).
     - Noise and vector targets on a high-detail half-pel pan with the
       reset tuning
   * - ``halfpel_vectors``
     - raster 7 and 55 (−5, 3), 14 and 19 (−3, −3)
     - The stimulus of ``halfpel_pan``
     - SCENE_CUTS is 0 at the end, at least 95% of the last frame's vectors
       lie within half a pixel of the motion, and CONFIDENCE after frame 2
       counts fewer than 64 of its 256 blocks with low confidence (see
       Half-pel vectors). The vector share of every frame is reported
       (``measure confidence``, ``measure vectors``, ``measure scene
       cuts``). PSNR is not judged.
     - The candidate merge and the confidence of half-pel matches in the
       first frame with peaks
   * - ``texture_pan``
     - raster 160 to 165 (not smoothed, scale 0.32 to 1.0), 170 to 175
       (smoothed once, 2.33 to 4.0), 180 to 182 (smoothed twice, 2.5 to
       3.75)
     - The stimulus of ``halfpel_pan`` for eight frames, on the grid texture
       of ``+SMOOTH`` passes and scale ``+SCALE``, with pans of 3, 5 or 7
       half pixels across and 1 or 3 down, of either sign. CONFIDENCE is
       read as in ``halfpel_vectors`` after every frame.
     - SCENE_CUTS is 0 at the end, at least 95% of the last frame's vectors
       lie within half a pixel of the motion, and the output PSNR of no
       frame is below the input's. The low-confidence blocks of every frame,
       each read checked against the model's publication, and the vector
       share and PSNR of every frame are reported (``measure confidence
       frame``, ``measure vectors``, ``measure psnr``). The PSNR gain is not
       judged.
     - The half-pel confidence on textures of more detail or contrast than
       that of ``halfpel_pan``
   * - ``texture_cut``
     - raster 190 to 200 and 202 to 204, default 205
     - The stimulus of ``texture_pan``, with the picture replaced from frame
       ``+CUT_FRAME`` (5 unless given) by a grid texture of another seed, of
       ``+CUT_SMOOTH`` passes and scale ``+CUT_SCALE``, while the pan and
       the noise go on. SCENE_CUT is the only interrupt enabled. Seed 190
       changes to another default texture in frame 3, 191 and 192 to
       textures not smoothed (scale 0.67) and smoothed once (3.45), 193
       from a texture smoothed twice at scale 2.5 to one at 3.0, 194 to a
       flat picture in frame 4, and 195 and 196 from a flat picture to the
       default texture and to one not smoothed (1.0). Seeds 197 to 204 start
       from a texture of their own: 197 and 198 from one not smoothed at 1.0
       to another at 1.0 and at 0.67, 199 between two smoothed once at 3.0,
       200 from one smoothed once at 3.45 to one not smoothed at 0.85, 202
       from one not smoothed at 0.67 to one smoothed once at 3.0, 203 between
       two not smoothed at 0.5 and 204 from one not smoothed at 0.85 to a
       flat picture. Seed 205 repeats the change of 191 on the default build,
       so that the coverage merge sees the detail gate of the decision
       stage at a cut.
     - A frame with no cut declared misses its target. Otherwise the checks
       of ``scene_cut`` on the cut frame and the frame after it: SCENE_CUTS
       is 1, ``irq`` rises once, between the start of the frame
       of the change and the first output beat of the next frame, the last
       block of the frame of the change has a zero record, and the next
       frame leaves unchanged with a zero vector field. Confidence, vectors
       and PSNR of every frame are reported as in ``texture_pan``.
     - A real cut, to or from textures of each kind and a flat picture,
       with the other registers at reset
   * - ``tracked_player``
     - raster 83 (7, 3), 84 (8, 4), 85 ((5, 3), object (−6, −2))
     - 512 x 256, nine frames of the band-limited texture panned by ``+VX``
       and ``+VY`` half pixels per frame with noise of sigma 32 codes, and a
       96 x 64 object from another part of the texture, starting at
       (205, 93), about the frame centre, where it falls into the corners of
       four windows. The object stands still, or moves with the vector
       ``+OBJECT_VX``, ``+OBJECT_VY`` in whole pixels, so that in 85 it moves
       by (+3, +1) pixels a frame against the half-pel pan. Timing, memory
       and polling of ``filter_pan``.
     - An object block lies wholly inside the object of its frame, and a
       background block lies wholly outside it, with its source at the pan
       vector, widened by one pixel, wholly outside the object of the frame
       before. The other blocks are reported and not judged. For each
       region separately, the luma PSNR gain of the last frame over the
       pixels of its blocks at least 6 dB, and at least 95% of its blocks
       within half a pixel of the object's vector or of the pan.
       Both are reported for every filtered frame (``measure tracked``).
     - Noise and vector targets on a static object over a pan, the zero
       vector where the window's first peak is the pan, and the gain of the
       half-pel correction where an object moving against the pan leaves
       large errors at its edges
   * - ``flat_still``
     - raster 89
     - 256 x 128, nine frames of a still flat picture (luma and chroma
       2048) with noise of sigma 32 codes, and the timing, memory and
       polling of ``filter_pan``. The bilinear prediction averages the
       reference noise, so most blocks take half-pel vectors.
     - Luma PSNR gain of every filtered frame reported, at least 6 dB in
       the last, at least 95% of the blocks within half a pixel of zero,
       and at least half of the blocks corrected (valid, confidence of 128
       or more and a half-pel vector), or the picture does not test the
       correction (``measure psnr``, ``measure vectors``)
     - The coring of the half-pel correction on a flat picture
   * - ``strength_pan``
     - raster 86 (K_MIN 0, K_MAX 0, CHROMA_GAIN 0), 87 (128, 128, 255),
       88 (0, 255, 255)
     - The band-limited (2.5, 1.5) pixel pan of ``band_pan`` on 256 x 128,
       nine frames, STRENGTH written from ``+K_MIN``, ``+K_MAX`` and
       ``+CHROMA_GAIN`` before the first frame
     - The gain and the samples that differ from the input are reported for
       every filtered frame. With K_MIN of 128 or more and CHROMA_GAIN of
       64 or more every *k* and *k*\ :sub:`c` is 128, so no output sample
       may differ from its input. At least 95% of the blocks within half a
       pixel of the pan and at least half of them corrected
       (``measure strength``). No PSNR target, because STRENGTH is set away
       from the settings of the noise target.
     - STRENGTH at the ends of its fields and above them with the half-pel
       correction active, including K_MAX = 0, where the corrected
       prediction still follows *cur*
   * - ``pan``
     - default 32 (512 x 256, (−4, 3)), 36 (0, −8), 37 (96, 48), 64 (0, 64),
       raster 30 (6, 2), 31 (5, −3), 33 (12, 0), 34 (−12, 0), 35 (0, 8),
       38 (−96, −48), 91 (512 x 256, (1, −1)), min 39 (640 x 128, (7, −1)),
       max 40 (4096 x 128, (−3, 1))
     - 256 x 128 unless given, four to six frames of a textured pan in half
       pixels per frame with noise of sigma 32 codes, 1080p480 line ratio
       with blanking for the correlation, output ready 90%, busy memory
     - Share of the vectors within half a pixel of the pan, reported
     - Filtered output, reference tiles and vector fields at integer and
       half-pixel velocities, vectors pointing off each frame edge, content
       moving by the range limit, and vertical motion beyond it, whose peaks
       the range gate must drop (64)
   * - ``fallback``
     - default 41
     - 256 x 128, six frames of a still background with noise of sigma 8
       codes, one rectangle moving by (−3, −1) and one by (2, 1) pixels per
       frame
     - The last two vector fields hold FALLBACK blocks (low confidence and a
       vector other than zero) and blended seams between different vectors
       (``measure fallback``)
     - Static-background fallback, seams between blocks with different
       vectors
   * - ``occlusion``
     - default 140
     - 256 x 128, nine frames of a still textured background with noise of
       sigma 32 codes beside a 56-pixel-wide object whose texture recedes by
       4 pixels a frame behind fixed edges in columns 4 and 12 of the
       blocks they cross, 1080p480 line ratio, busy memory
     - The edge blocks of the last two vector fields hold FALLBACK blocks
       (``measure occlusion``). The PSNR gain of their still and object
       columns is reported for every filtered frame, without a target.
     - FALLBACK blocks of a window that has a valid peak and passes the zero
       test, whose gains are not gated by the confidences
   * - ``short_lines``
     - raster 5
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
   * - ``short_relayout``
     - raster 120 (1920 to 480, 7 lines), 121 (1 line), 122 (9 lines),
       123 (20 lines), 124 (480 to 1920, 11 lines after a full frame), min
       125 (640 to 160), max 127 (4096 to 1024)
     - EN clear, HEIGHT 128, memory and output never stalled. A frame of
       ``+SHORT_LINES`` full lines of ``+FIRST_WIDTH`` pixels, after
       ``+LEAD`` full frames, and then 2,000 idle clocks. FMT is set to
       ``+SECOND_WIDTH`` after the short frame has committed, and two full
       frames of that width follow, so the first of them changes the line
       buffer layout while the end of the short frame is still unknown.
       ``+STALL_CYCLES=20000``.
     - Every frame leaves as the model gives it, without a hang. The
       clocks that each frame was held off are reported, and a hold-off of
       10,000 clocks is reported with the beat and frame at which it began
       (``measure frame``, ``measure hold-off``).
     - Short frame followed by a frame in another line buffer layout
   * - ``reg_midframe``
     - raster 8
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
     - default 10, raster 110
     - 128 x 128, ten frames with one to three CTRL writes each at random
       lines, random EN, BYPASS and RESTART
     - none
     - Restart rules, rotation across frames with EN clear
   * - ``reset_traffic``
     - raster 11, 111
     - Reset at line 70 of frame 1 with frames queued, then a frame without
       ``tuser``, three frames, a second reset and a wider format
     - Memory image checked from the last reset
     - Reset under traffic, beats before the first start of frame
   * - ``throughput``
     - raster 1 (1920 x 256, ``+HEIGHT=256``), and on the long list raster
       1 (1920 x 1080), both with ``+PERF``
     - Three frames of a (4, 2) pan at the 1080p480 raster (the 592.6-clock
       line period and 45 blank lines), read latency 128, output always
       ready
     - ``s_axis_tready`` never low within a frame, and no output frame
       takes more than 16 line periods longer than its input frame. Clocks,
       latency, line-buffer slack, reads in flight (peak and mean at the
       AXI port), reference reads per searched frame and bytes per region
       are reported, with the matcher and search figures that their
       checkers print.
     - Throughput target with two searched frames
   * - ``narrow``
     - raster 70 (640 x 256), 71 (128 x 256, ``+BELOW``), 79 (128 x 128,
       ``+BELOW``)
     - Eleven frames of a (6, 2) half-pixel pan with noise of sigma 32
       codes at the 1080p480 line period scaled to the width and at least
       *H* × 45 / 1080 blank lines (11 for 256 lines, 6 for 128), read
       latency 128, output always ready
     - The model searched the ten frames after the first. At 640 pixels
       ``s_axis_tready`` is never low within a frame. At 128 pixels, below
       the narrowest width that the specification gives for four pixels per
       clock, the input may be held off, and ERROR reads zero at the end
       except for PEAK_LATE on frames of one window row, whose peaks the
       specification leaves to their own timing. Clocks held off per frame
       are reported (``measure narrow``).
     - Four pixels per clock on the narrowest sustained lines, input held
       off below them without a lost pixel or an error flag
   * - ``back_to_back``
     - raster 401 (1920 x 256, 12 frames, ``+FRAMES=12``), and on the long
       list 401 (30 frames), 402 (1920 x 1080, 12 frames, ``+HEIGHT=1080
       +FRAMES=12``) and 404 (1920 x 1080, 48 frames)
     - Frames back to back at one beat a clock with no blanking, a (+8, +4)
       pixel pan with noise of sigma 32 codes, beyond the reach of the
       refinement from the zero vector, read latency 128, output always
       ready
     - Every output frame has all its beats. ERROR holds no bit other than
       PEAK_LATE, which is set exactly when a frame had a late window, and
       the model's late windows of every published frame equal the
       monitor's count. The model takes the readiness of each peak answer
       from the monitor, as in every test, so the output is compared under
       the late windows that the block reported, and the time at which a
       window becomes ready is not checked. Every window of every frame
       writes its spectrum, counted per SPEC slot and window at the AXI
       port. Clocks held off,
       late windows and the time from the end of each input frame to its
       last spectrum write are reported (``measure frame``, ``measure peaks
       frame``, ``measure spectra frame``, ``measure back to back``). The
       ingress must not write a decimated-luma beat again before the
       correlation has read it, because the correlation of the frame two
       earlier would take the newer luma.
     - Input faster than the rate rule held off without a lost pixel, an
       error flag or a lost window, with the correlation behind the input
   * - ``pan_reads``
     - min 403 (640 x 256, ``+HEIGHT=256``), and on the long list min 403
       (640 x 1080)
     - The 1080p480 line period scaled to the width and *H* × 45 / 1080
       blank lines, three frames of a (+8, +4) pixel pan with noise of sigma
       32 codes, read latency 128, output always ready
     - Every output frame has all its beats. The input may be held off,
       because the specification gives the 1080p480 rate for 24
       outstanding reads only. Clocks held off per frame, reference bytes
       read per searched frame in frame sizes and reads in flight are
       reported (``measure frame``, ``measure pan reads``).
     - Reference fills with 8 outstanding reads at the per-block rate of
       the 1080p480 raster
   * - ``write_stall``
     - raster 60 (``+STALL_CYCLES=4480``) and 61 (``+STALL_CYCLES=4520
       +OVER``), both on 1920 x 256 with the stall at line 131
       (``+HEIGHT=256 +STALL_LINE=131``), and on the long list both on
       1920 x 1080 with the stall at line 515
     - One restarted frame of a (4, 2) pan with noise of sigma 32 codes at
       the 1080p480 raster, read latency 128, output always ready.
       ``awready`` and ``wready`` are held low for ``+STALL_CYCLES`` clocks
       from the first push into the ingress's decimated-luma queue at the
       stall line. Lines 131 and 515 both lie three lines into a window
       row (131 = 128 + 3, 515 = 4 × 128 + 3), so the stall meets the
       same phase of the decimated luma and of the window row.
     - Without ``+OVER`` the input is never held off. The peak fill of the
       decimated-luma queue, read inside the block, and the clocks with the
       input held off are reported (``measure write stall``).
     - Longest write stall absorbed at the 1080p480 raster
   * - ``traffic``
     - raster 50 and 53 (``+PAN_Y=4`` and ``7``) and 55 and 58 (``+PAN_X``
       and ``+PAN_Y`` of (0, +24) and (−16, +24)) on 1920 x 256
       (``+HEIGHT=256``), 54 (``+OBJECTS``) on 1920 x 1080. On the long
       list 50 to 53 (``+PAN_Y=4`` to ``7``) and 55 to 58 (also (0, −24)
       and (+24, −24)) on 1920 x 1080, and 59
       (``+LIMITS +FRAMES=5``), whose objects fill three rows of a
       1080-line frame
     - 1920 x 1080 or 1920 x 256 at the 1080p480 raster, three frames of a (+8, +4) to
       (+8, +7) pixel pan, of a vertical or diagonal pan of 24 lines, or of
       the multi-object sequence of the Reference tile cache document
       (section Replacement trace) on a (+4, +2) pan, noise of sigma 32
       codes, read latency 128, output always ready. With ``+LIMITS`` the
       (+4, +2) pan carries twelve objects of 384 x 224 pixels in a grid of
       four columns 480 pixels apart and three rows 340 lines apart, moving
       by the range limits (±48, ±24), (±48, 0) and (0, ±24) pixels per
       frame, for five frames.
     - Reference bytes read per searched frame, divided by the frame size
       of three bytes per pixel, at most 1.35 on a pan and 2.5 on either
       object sequence (``measure traffic``). ``s_axis_tready`` is never low
       within a frame, as in ``throughput``. Reads in flight (peak and mean)
       and the share of reference reads, and of their beats, that cover a
       whole tile plane or more (six beats or more) are reported
       (``measure reference reads``). Seed 59 must read at least 2 frame
       sizes, or it does not load the cache as it is built to.
     - Reference read traffic target at the four vertical phases mod 4,
       throughput under heavy reference traffic
   * - ``static_pan``
     - raster 90
     - 1920 x 256 at the 1080p480 raster as in ``traffic``, three frames of
       the textured background panned by (+24, −12) pixels a frame
       (``+VX=48``, ``+VY=-24`` by default) with noise of sigma 32 codes,
       and a 96 x 64 object standing still at (909, 93), from another part
       of the texture
     - ``s_axis_tready`` never low within a frame, reference traffic at most
       1.35 frame sizes over the two searched frames, and at least 95% of
       the object's blocks within half a pixel of zero in frames 1 and 2 and
       of the background's within half a pixel of the pan in frame 2.
       Frame 1 follows the restarted frame and is searched without peaks,
       so its background cannot have the pan. The regions are those of
       ``tracked_player``, except that a background block whose source at
       the pan vector leaves the frame is counted apart, reported and not
       judged, because the reference there is the clamped edge
       (``measure static frame``, ``measure traffic``)
     - The zero vector of still blocks in a window whose first peak is a
       fast pan, at the sustained rate and within the traffic target
   * - ``read_error``
     - raster 12 (SLVERR), default 42 (DECERR, ``+RESP=3``)
     - 256 x 128, five frames of a (3, 1) pixel pan, random timing, busy
       memory. The error response on tiles (5, 6) and (6, 6) of reference
       buffer 0, which frames 1 and 4 read, SLVERR on block rows 10 and 11
       of VEC slot 0, which frames 1 and 3 read, and DECERR on the first
       2 KiB of DEC slot 1.
     - The vector field of frame 4 read from memory holds records with
       ERROR set, and ERROR reads REF_READ and AUX_READ (``measure read
       errors``)
     - Read errors on reference lines and on the previous vector field,
       without a hang
   * - ``scene_cut``
     - raster 13 (``+CUT_FRAC=16``), default 44 (``+CUT_FRAC=255``)
     - 256 x 128, ten frames of a (6, 2) half-pixel pan with noise of sigma
       32 codes, another scene from frame 5, so that the cut is declared in
       the first block row or at the last block but one. Frame 6 starts
       without blanking. IRQ_ENABLE holds SCENE_CUT alone. Busy memory,
       every status register polled.
     - SCENE_CUTS is 1 and SCENE_CUT set, ``irq`` rises once, after frame 5
       has started and before frame 6 leaves, the last record of frame 5 is
       zero, frame 6 leaves as it came with a zero vector field, every
       record of frame 7 is valid, and at least 90% of the vectors of
       frame 9 follow the pan (``measure scene cut``)
     - Scene cut in mid-sequence, early and late in the frame, restart when
       the next frame is searched
   * - ``cut_errors``
     - default 72
     - 256 x 128, eight frames of a (6, 2) half-pixel pan with noise of
       sigma 32 codes, another scene from frame 5 with CUT_FRAC 16, blanking
       for the correlation, busy memory, every status register polled. At a
       quiet point after frame 4, reads of the whole of VEC slot 1, which
       only frame 6 would read, and of tiles (5, 6) and (6, 6) of reference
       buffer 0, which frame 7 reads, are set to return SLVERR.
     - SCENE_CUTS is 1. Frame 6 leaves as it came with a zero vector field,
       reads no byte of VEC slot 1 and makes no peak request. At least one
       record of frame 7 has ERROR set, and ERROR reads REF_READ without
       AUX_READ (``measure cut errors``).
     - A frame restarted by a scene cut reads nothing, SLVERR on a
       reference read in the frame after it
   * - ``pan_restart``
     - raster 45
     - 512 x 256, 21 frames of a (24, 8) half-pixel pan with noise of sigma
       32 codes, another scene from frame 10, busy memory, SCENE_CUTS,
       CONFIDENCE, STATUS and IRQ_STATUS polled
     - Frames 1 and 12 hold at most 10% and frames 2 and 13 at least 90% of
       vectors within half a pixel of the pan, and frames 9 and 20, after
       eight filtered frames each, reach a PSNR gain of 6 dB and 95% of
       vectors (``measure psnr``, ``measure vectors``)
     - Fast pan from reset and after a cut, filtering from the third frame
   * - ``histogram``
     - raster 46 (σ 6), 60 (σ 9, ``+SIGMA=9 +FRAMES=24 +SNAPSHOT``)
     - 256 x 128, six frames unless given of a flat luma of 2176 with noise
       of sigma σ codes, NOISE_LUT at σ codes, K_MIN and K_MAX 128 so that no
       frame is filtered, LAMBDA 255 (and CONF_GAIN 255 with
       ``+SNAPSHOT``, so that the mean confidence marks each publication),
       random timing, the expected HIST entry read in every third clock.
       Higher noise levels are run by ``hist_sigma``.
     - The largest HIST entry is 16 × 8 + floor(2σ/√π / 4), which is 129
       for σ 6 and 130 for σ 9, and holds at least half of the blocks
       (``measure histogram``). A HIST read in the clock of a publication
       returns the value before it, and with ``+SNAPSHOT`` at least one
       such read comes before a change of the entry (``measure snapshot``).
     - Histogram of a static noisy scene, HIST read mid-frame and in the
       clock of the publication
   * - ``hist_sigma``
     - raster 73 to 75 (flat, σ 16, 32 and 48), 76 to 78 (textured,
       σ 16, 32 and 48)
     - 256 x 128, four frames of a still scene with noise of sigma σ codes,
       either a flat luma of 2176 or the texture at a quarter of its
       contrast about 2048 (``+CONTRAST=25``), which keeps every block flat
       at σ 16. NOISE_LUT at σ codes, K_MIN and K_MAX 128, LAMBDA 255,
       random timing, busy memory, the expected HIST entry and CONFIDENCE
       polled.
     - At least half of the blocks are counted in the published
       histogram, which the register check compares with the model, and
       the sigma taken from its spread lies within √π + σ/20 codes of σ
       (see Histogram spread, ``measure histogram``)
     - Histogram of temporal differences at the noise level the product
       runs at, on flat and textured scenes
   * - ``peak_late``
     - raster 47
     - 256 x 128, eight frames of a (6, 2) half-pixel pan, blanking for the
       correlation after the first three and none after the others,
       PEAK_LATE, CONFIDENCE and ERROR polled
     - At least one window answered late, and ERROR has PEAK_LATE
       (``measure peaks``)
     - PEAK_LATE and CONFIDENCE with peaks late
   * - ``stats_pan``
     - raster 61, 62 (``+LATE +HEIGHT=128``)
     - 512 x 256 unless given, eight frames of a (6, 2) half-pixel pan with
       noise of sigma 32 codes, blanking for the correlation, or frames back
       to back from frame 2 with ``+LATE``, busy memory, CONFIDENCE and
       PEAK_LATE polled. With one window row the next frame asks for a
       window right after the frame that correlates it has ended.
     - The model's late windows over all frames equal the monitor's count.
       Without ``+LATE`` no window is late. With it at least one window is
       late and at least one neighbour answers not ready before its first
       block (``measure statistics``, ``measure peaks``)
     - CONFIDENCE and PEAK_LATE on a pan, the late-window rule
   * - ``aux_errors``
     - default 48
     - 256 x 128, seven frames of a pan, random timing, busy memory. DECERR
       on window 1 of DEC slot 1, SLVERR on reads of window 0 of SPEC
       slot 0 and on writes of window 1 of SPEC slot 0. Every status
       register polled.
     - ERROR has AUX_READ and WRITE, and every refused spectrum beat was
       offered once by each of the four frames that write it (``measure
       aux errors``)
     - DEC and SPEC read errors, SPEC write errors, no retry
   * - ``status_traffic``
     - raster 49
     - 256 x 128, ten frames with EN set, random timing, busy memory, a
       short line, a long line and a short frame, SLVERR on writes of block
       rows 4 to 7 of VEC slot 1 once frame 3 has written them, every status
       register polled
     - At two quiet points ERROR and IRQ_STATUS are cleared with strobes on
       bytes 1 to 3, which clears nothing, and then on byte 0
     - Status registers under traffic, write-1-to-clear with partial
       strobes
   * - ``fast_pan``
     - raster 14
     - 256 x 128, five frames of a (70, −30) pixel pan
     - none
     - A steady pan faster than the vector range
   * - ``objects``
     - raster 15
     - 256 x 128, five frames of a (2, 0) pan with two moving rectangles
     - none
     - Blocks with different vectors on a small frame
   * - ``wide_objects``
     - max 302
     - 4096 x 128 unless given, four frames of a (2, 1) pan with noise of
       sigma 16 codes, busy memory, and 16 rectangles of random size and
       motion placed along the top block rows of the right half
     - none
     - Blocks with different vectors where a row of vector records takes a
       second burst
   * - ``short_frames``
     - raster 16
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
     - default 101, raster 102 to 105, min 201, max 301
     - Random format from 128 x 128 to 256 x 160 and eight frames with a
       random pan and noise, each frame cut, extended, given an off-length
       line or random pixels with 10% probability, then one full frame.
       Four random writes per frame, among them ERROR and IRQ_STATUS clears,
       unmapped and read-only addresses and random strobes. A format change
       at frame 4, random timing on every port.
     - none
     - Input checks, shadow commit and restart rules under random traffic
   * - ``write_error``
     - default 25 (SLVERR), raster 26 (DECERR, ``+RESP=3``)
     - 512 x 128, six frames with EN set, random timing, busy memory,
       IRQ_ENABLE with MEMORY_ERROR only. The response of ``+RESP`` on tiles
       8 to 15 of tile row 3 in reference buffer 1 and on block rows 4 to 7
       of VEC slot 1, DECERR on windows 2 and 3 of DEC slot 0, each range
       one 4 KiB page.
       The DEC range is programmed at the quiet point after frame 2, where
       ERROR and IRQ_STATUS are checked and cleared, so that frame 4
       correlates the data that frame 2 left. RESTART is written during
       every frame, so that no frame reads refused references or records.
     - ``irq`` rises after the first error response, is low after the
       clear and rises once more. Every frame completes, ERROR reads WRITE
       only and IRQ_STATUS MEMORY_ERROR and FRAME_DONE. Every refused beat
       was offered once per frame that writes its range, so no burst is
       retried.
     - WRITE and MEMORY_ERROR, no retry after an error response
   * - ``status_random``
     - default 60, min 60
     - 256 x 128, nine frames with EN set, random timing, busy memory,
       SLVERR on tile rows 4 and 5 of reference buffer 0, a short line in
       frame 2, a long frame 3 and a short frame 4. Every status register
       is read at random gaps of up to 120 clocks. During the first six
       frames ERROR or IRQ_STATUS is cleared every 200 to 3,000 clocks with
       random strobes, then both are cleared at a quiet point before three
       more frames.
     - A bit outside the strobed bytes never clears. A strobed bit reads
       clear after the write or after a second full clear, except REF_READ,
       AUX_READ, WRITE, ERROR_TABLE_FULL and MEMORY_ERROR, which memory
       responses can set in any clock. At least one bit is cleared under
       traffic (``measure status``).
     - Status registers read at random times, write-1-to-clear with
       partial strobes under traffic, more errored reference lines than
       the error table holds
   * - ``done_latency``
     - default 126, min 128, max 129
     - 128 x 128 with EN set, three frames of a (3, 1) pixel pan with noise
       of sigma 24 codes at one beat a clock, each followed by 5,800 clocks
       of blanking, output always ready. The memory raises ``awready`` in 5% of the clocks and
       ``wready`` in 10%, and returns each write response 200 to 400 clocks
       after the last W beat. IRQ_ENABLE holds FRAME_DONE alone, and
       IRQ_STATUS and FRAME_OUT are read in turn, FRAME_DONE being cleared
       whenever it is seen.
     - For every frame ``irq`` must rise within 4 clocks of its last beat,
       the bound of the interface specification (Shadow registers and
       commit), and every IRQ_STATUS and FRAME_OUT read sampled later must
       show the frame (``measure frame_done``).
     - FRAME_DONE and FRAME_OUT independent of the write responses
   * - ``stall_pan``
     - default 150
     - 128 x 128 with EN set, four frames of a (2, 1) pixel pan with noise
       of sigma 32 codes, each followed by 17,400 clocks of blanking, a
       one-clock input gap before 10% of the beats, output always ready.
       The memory raises ``awready`` in 5% of the clocks and ``wready`` in
       10%, returns each write response 200 to 400 clocks after the last W
       beat and read data 20 clocks after the request, and holds
       ``arready`` and ``awready`` low for 3,000 clocks from the start of
       frame 2.
     - The address stall took place. The write-backs that
       ``tsh_filter_chk`` saw granted in the clock in which ``processed``
       advanced are counted (``measure row edge``).
     - A block row's first write-back in the clock in which ``processed``
       passes the row above, with the filter one block row behind its jobs
       (``row_edge_write``, missed)
   * - ``short_long_pan``
     - default 152
     - 128 x 128 with EN set, six frames of a (2, 1) pixel pan with noise of
       sigma 32 codes, each followed by 8,700 clocks of blanking, random
       input gaps. ``m_axis_tready`` is high in 50% to 100% of the clocks,
       drawn per seed, with stalls of 1 to 300 clocks at 200 per million
       clocks. AR, AW and W are ready in 30% to 100% of the clocks each,
       read data returns 1 to 260 clocks after the request, out of order
       and interleaved, and write responses 1 to 120 clocks after the last
       W beat. Frame 2 is cut by a start of frame after 10 lines, and frame
       3 has 168 lines.
     - The count of ``stall_pan`` (``measure row edge``)
     - The same point under random timing at every port and a short frame
       followed by a long one
   * - ``fft_busy``
     - raster 61 (1920 x 256, three frames) and min 63 (640 x 256, three
       frames), both with ``+HEIGHT=256``, and on the long list raster 61
       (1920 x 1080), min 63 (640 x 1080) and max 62 (3840 x 2160, two
       frames)
     - The raster of 1080p480 or 2160p120 (45 blank lines for every 1,080
       active ones), or the 1080p480 line ratio on a narrower frame, a
       (4, 2) pixel pan with noise of sigma 32 codes, read latency 128,
       output always ready
     - Every window of every frame starts and ends at the FFT interface,
       and the busy clocks of each frame do not exceed its frame time. The
       busy share, the margin, the clocks per window and the end of the
       last window after the input frame are reported (``measure fft``).
     - FFT engine share of the frame time
   * - ``hist_lut``
     - raster 65
     - The scene of ``histogram`` with σ 6, six frames, and a NOISE_LUT
       written while the frame before is in progress, so that each frame
       commits its own. Even frames take a sigma of half a code, under
       which no block is flat, and odd frames 6 codes. HIST entry 129
       polled.
     - In the model every even frame publishes an empty histogram, at
       least two odd frames fill entry 129 with half of the blocks, and the
       last publication is frame 5 (``measure histogram``). The final
       register check compares HIST with frame 5.
     - Statistics read of the noise LUT under the frame's own tag

Histogram spread
~~~~~~~~~~~~~~~~

``hist_sigma`` takes the noise sigma from the published histogram alone.
With K_MIN and K_MAX at 128 nothing is filtered, so the reference of a still
scene is the previous input. The zero-vector SAD of a block is then the sum
of 128 absolute differences of two independent noise samples, each with a
mean of 2σ/√π, and a difference bin is 512 of SAD, or 4 codes of mean
absolute difference, wide. With *b* the mean difference bin over every
counted block, each block taken at the centre of its bin, the estimate is

   σ' = (√π / 2) × 4 × (*b* + 1/2)

The test passes when \|σ' − σ\| ≤ √π + σ/20 codes, which is 2.57, 3.37 and
4.17 codes at σ 16, 32 and 48. The first term is half a bin, 2 codes of
mean absolute difference, which is √π codes of σ. The second allows 5% for
the testbench noise, whose samples are a sum of four uniform bytes scaled
and truncated towards zero rather than Gaussian, for the per-block means
(0.075σ for one block, under 0.005σ over 256) and for bin 15, which takes
every larger difference and so lowers the estimate at σ 48.

Half-pel vectors
~~~~~~~~~~~~~~~~

``halfpel_vectors`` runs the stimulus of ``halfpel_pan`` and judges the
search rather than the filter, so its PSNR stays judged by ``halfpel_pan``
alone. Frame 0 is restarted and frame 1 searches without peaks, so frame 2
is the first frame searched with peaks. The test reads CONFIDENCE once the
last beat of each frame has left ``m_axis`` and judges the read after
frame 2. The statistics of frame 2 are
published when its last block is filtered, before that beat, and those of
frame 3 only once frame 3 has arrived after 11,000 clocks of blanking, so
the read holds frame 2. The read fails the run when it took place after
frame 3 was committed or differs from the model's publication for frame 2.
Each check is judged as a target, so that every run reports all three.

The seeds are those on which the earlier rules of the search failed, a merge
that dropped every candidate within 2 of an earlier kept one and a half-pel
match judged against the SAD next to its final vector. On a raster
testbench built with those rules, seeds 7 and 55 at (−5, 3) half pixels
had 134 and 174 low blocks in frame 2 with 97.7% and 82.0% of its vectors
right, one scene cut each and a restarted frame 3. Seeds 14 and 19 at
(−3, −3) had 165 and 201 low blocks in frame 2, three scene cuts each and
no right vector in any frame. Their zero vector is the first candidate,
and the window's first peak, which lies within 2 of it, was dropped by the
merge. With the current rules of the interface specification (Search, and
Confidence and block mode) all four pass on the raster build. Frame 2 has
43, 57, 55 and 4 low blocks in seeds 7, 55, 14 and 19, no scene cut is
declared, and every vector of frames 2 to 8 is right. The runs were made
through the script of ``make test-top``.

Cover points
------------

A cover point is covered when a test drives it and a check decides it in
full. A property that is checked whenever its case occurs, in a test that
does not force the case, is listed as checked but not forced. Checker
properties are named as checker module and label.

Unit cover properties
~~~~~~~~~~~~~~~~~~~~~

Every unit has a cover module in ``dv/checkers`` (``tsh_<unit>_cover``),
bound by ``tsh_cover_binds.sv``. The modules read unit internals but check
nothing. The matcher's points are bound to the search engine
``tsh_search``, which takes the decisions that they name. The statistics and
top-level points are bound to ``tsh_top``, because they need the APB port
or several units. The MC fetch and top-level points reach the cache only
through its read ports and its AXI fill interface, so that they do not
depend on the cache's tags or MSHRs.

.. list-table::
   :header-rows: 1
   :widths: 20 28 52

   * - Module
     - Label
     - Reached when
   * - ``tsh_matcher_cover``
     - ``best_zero``
     - The zero vector is the best candidate when the candidate phase of a block ends
   * - ``tsh_matcher_cover``
     - ``best_temporal``
     - The previous frame's co-located vector is the best candidate
   * - ``tsh_matcher_cover``
     - ``best_window_peak``
     - One of the four peaks of the block's own window is the best candidate
   * - ``tsh_matcher_cover``
     - ``best_neighbour_peak``
     - The best peak of a neighbouring window (side or near) is the best candidate
   * - ``tsh_matcher_cover``
     - ``eight_candidates``
     - A block enters the search with all eight candidates kept (missed, see
       Coverage, Results)
   * - ``tsh_matcher_cover``
     - ``half_step_horizontal``
     - The horizontal half-pel step improves the cost
   * - ``tsh_matcher_cover``
     - ``half_step_vertical``
     - The vertical half-pel step improves the cost
   * - ``tsh_matcher_cover``
     - ``penalty_changes_decision``
     - The smoothness penalty reverses the SAD comparison of an evaluation against the best so far
   * - ``tsh_matcher_cover``
     - ``vector_at_range_limit``
     - A final vector has a component at ±96 (x) or ±48 (y) half pixels
   * - ``tsh_matcher_chk``
     - ``c_rest_zero``
     - A searched block keeps the zero vector although its window does not
       admit the fallback, so it is at rest
   * - ``tsh_mcfetch_cover``
     - ``clamp_left``
     - A luma region starts left of column 0
   * - ``tsh_mcfetch_cover``
     - ``clamp_right``
     - A luma region ends right of the frame width
   * - ``tsh_mcfetch_cover``
     - ``clamp_top``
     - A luma region starts above line 0
   * - ``tsh_mcfetch_cover``
     - ``clamp_bottom``
     - A luma region ends below the frame height
   * - ``tsh_mcfetch_cover``
     - ``seam_between_vectors``
     - A filtered block whose upper neighbour has another vector is accepted, so a seam is blended
   * - ``tsh_filter_cover``
     - ``fallback_zero_prediction``
     - A fallback block takes the zero-vector prediction in a lane
   * - ``tsh_filter_cover``
     - ``k_at_k_min``
     - k(t) equals K_MIN with K_MAX above K_MIN
   * - ``tsh_filter_cover``
     - ``k_at_k_max``
     - k(t) equals K_MAX with K_MAX above K_MIN
   * - ``tsh_filter_cover``
     - ``confidence_gates_k``
     - Confidence gating raises k of a block that is not a fallback
   * - ``tsh_filter_chk``
     - ``gated_confidences_differ``
     - A gated FALLBACK block has different gain and zero gain confidences
   * - ``tsh_filter_chk``
     - ``gated_zero_confidence_inside``
     - A gated FALLBACK block has a zero gain confidence between 0 and 255
   * - ``tsh_filter_chk``
     - ``plain_fallback``
     - A FALLBACK block of a window that passed the zero test is filtered
       with the plain gains
   * - ``tsh_filter_chk``
     - ``zero_and_own_below_bound``
     - One gated FALLBACK block has pixels below the bound that take *Z* and
       others that take *M*
   * - ``tsh_filter_chk``
     - ``one_error_high``
     - A pixel of a gated FALLBACK block has exactly one of *t* and
       *t*\ :sub:`0` at 768 or above
   * - ``tsh_filter_chk``
     - ``row_edge_write``
     - A write-back is granted in the clock in which ``processed`` advances
       (missed, see Coverage, Results)
   * - ``tsh_fft_cover``
     - ``shift_at_window_load``
     - A window is transformed with a non-zero load shift
   * - ``tsh_fft_cover``
     - ``shift_before_forward_columns``
     - The forward column pass runs with a non-zero block shift
   * - ``tsh_fft_cover``
     - ``shift_before_inverse_rows``
     - The inverse row pass runs with a non-zero block shift
   * - ``tsh_fft_cover``
     - ``forward_then_inverse_transform``
     - The forward column pass ends and the inverse column pass follows
   * - ``tsh_fft_cover``
     - ``inverse_then_forward_transform``
     - The next window's samples load during the inverse row pass (see
       Coverage, Results)
   * - ``tsh_corr_cover``
     - ``four_peaks_kept``
     - A window's table entry holds four peaks
   * - ``tsh_corr_cover``
     - ``peak_out_of_range``
     - The range gate discards a fitted peak
   * - ``tsh_corr_cover``
     - ``zero_test_admits``
     - The zero-displacement test admits the zero vector against a kept peak
   * - ``tsh_corr_cover``
     - ``zero_test_refuses``
     - The zero-displacement test refuses the zero vector
   * - ``tsh_corr_cover``
     - ``late_window``
     - A peak request finds its frame in the table but its window not yet written
   * - ``tsh_stats_cover``
     - ``scene_cut_first_row``
     - A scene cut is declared in block row 0
   * - ``tsh_stats_cover``
     - ``scene_cut_last_row``
     - A scene cut is declared in the last block row
   * - ``tsh_stats_cover``
     - ``hist_read_at_publication``
     - A HIST read is in its access phase in the clock of a histogram swap
   * - ``tsh_ctrl_cover``
     - ``write_mid_frame``
     - A mapped register is written while a frame is in the input
   * - ``tsh_ctrl_cover``
     - ``restart_committed``
     - A start of frame commits RESTART
   * - ``tsh_ctrl_cover``
     - ``bypass_committed``
     - A start of frame commits BYPASS
   * - ``tsh_ctrl_cover``
     - ``base_pair_torn``
     - A start of frame comes between the LO and HI writes of a base
   * - ``tsh_axi_arb_cover``
     - ``all_ids_busy``
     - Every read ID is in use
   * - ``tsh_axi_arb_cover``
     - ``read_wait_expired_grant``
     - A read of the other class is granted because the pixel class reached the wait limit
   * - ``tsh_axi_arb_cover``
     - ``write_wait_expired_grant``
     - The same for a write
   * - ``tsh_axi_arb_cover``
     - ``read_slverr``
     - A read beat returns SLVERR
   * - ``tsh_axi_arb_cover``
     - ``read_decerr``
     - A read beat returns DECERR
   * - ``tsh_axi_arb_cover``
     - ``write_slverr``
     - A write response is SLVERR
   * - ``tsh_axi_arb_cover``
     - ``write_decerr``
     - A write response is DECERR
   * - ``tsh_ingress_cover``
     - ``short_line``
     - The ingress reports a short line
   * - ``tsh_ingress_cover``
     - ``long_line``
     - The ingress reports a long line
   * - ``tsh_ingress_cover``
     - ``short_frame``
     - The ingress reports a short frame
   * - ``tsh_ingress_cover``
     - ``long_frame``
     - The ingress reports a long frame
   * - ``tsh_top_cover``
     - ``scene_cut_mid_sequence``
     - A scene cut is declared
   * - ``tsh_top_cover``
     - ``truncated_then_long``
     - A long frame is reported in the frame after a short one
   * - ``tsh_top_cover``
     - ``vector_off_frame_edge``
     - The MC fetch accepts a job whose displaced block lies partly outside the frame
   * - ``tsh_top_cover``
     - ``slverr_on_reference_read``
     - A cache fill beat returns SLVERR
   * - ``tsh_top_cover``
     - ``write_mid_frame_held_with_misses``
     - A register is written in mid-frame while the output is held and cache fills are in flight

Invariants and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Cover point
     - Test or property
     - State
   * - Every output is a convex combination of cur and mc
     - The model comparison of every filtered frame, in ``filter_pan``,
       ``pan``, ``fallback`` and every test with more than one frame with EN
       set, and ``tsh_filter_chk.output_convex`` in every test. The model's
       own rule is checked by its self-test on random values (case Convex
       combination).
     - Covered by ``tsh_filter_chk.output_convex`` and
       ``output_between_cur_and_mc``, the model comparison in ``filter_pan``
       4, ``pan`` 30 to 39, ``fallback`` and the other passing tests that
       filter a frame, and proved for the lane (``make formal``)
   * - Each pixel leaves exactly once per frame, in raster order
     - Scoreboard raster and model comparison in every test.
       ``tsh_axis_chk.first_is_start``, ``start_on_line``, ``line_bound``,
       ``line_length_same``, ``tsh_writer_chk.a_axis_line_length``,
       ``a_axis_tuser``, ``a_axis_line_written``. Backpressure that reaches
       the input in ``reg_midframe``, ``short_frames`` and ``random``.
     - Covered by every passing test, with backpressure that reaches the
       input in ``reg_midframe``, ``short_frames`` and every ``random`` seed,
       with ``tsh_writer_chk.a_axis_raster_order`` in every test, and by the
       bounded proof of the raster output (``make formal``)
   * - No cache line survives buffer rotation
     - ``tsh_cache_chk.no_line_survives_rotation`` and
       ``rotation_waits_for_fills``, and ``tsh_cache_tags_chk`` (see Formal
       proofs) in every test. Cache unit tests
       ``rotation`` and ``reset_traffic``, which check that every line under
       a clean response was filled since the last rotation. Murphi message
       model, invariant "no line of another frame". Pipeline model, error
       "fill rows left over at rotation".
     - Covered by the cache checker in every top-level test and by the
       cache unit test ``rotation`` on three builds, with fills in flight at
       every rotation. The cover point ``cover_rotation_with_fills`` is not
       reached by the top-level runs since the first block of a searched
       frame waits for the reference of the frame before (see Cover
       points). Proved for the tag store and the cache at ``CACHE_KB`` 16
       (``make formal``).
   * - No AXI response is lost or consumed twice
     - For writes ``tsh_axi_chk.b_matches``, ``tsh_axi_arb_chk.b_for_burst``,
       ``b_in_order``, ``b_only_from_port``, ``tsh_writer_chk.a_tile_b_count``,
       ``a_vec_b_count``, ``tsh_ingress_chk.b_not_ahead`` and the burst
       counts at the end of every test. For reads ``tsh_axi_chk.r_matches``,
       ``ar_unique``, ``r_last``, ``tsh_axi_arb_chk.r_to_issuer``,
       ``r_tag_of_issuer``, ``r_only_from_port``, ``busy_count``,
       ``tsh_cache_chk.r_for_outstanding``, ``r_last_exact`` and the formal
       proof.
     - Covered for writes and for the reads of the cache, the matcher and
       the correlation unit by every passing test. Both halves of the
       arbiter are also proved (``make formal``), the read half at 8 IDs and
       the write half with an order queue of four bursts.
   * - A scene cut in mid-sequence
     - ``scene_cut`` 13 and 44 (a cut early and late in the frame during a
       pan) and ``pan_restart``, bit-exact against the model, with the
       restarted frame, the interrupt and the resumed search checked without
       it. The model's rule is checked by its self-test (case Scene cut).
       Cover point ``tsh_top_cover.scene_cut_mid_sequence``.
     - Covered by ``scene_cut`` 13 and 44 and ``pan_restart`` 45
   * - A truncated frame followed by a long one
     - ``truncated_long``, cover point ``tsh_top_cover.truncated_then_long``
     - Covered by ``truncated_long`` 7, which holds the input off only for
       the padding of the cut line, and by ``random``, which cuts and
       extends frames at random without the hold-off check.
   * - Vectors pointing off the frame edge
     - ``pan`` 33 to 38 (pans towards and away from each edge, and content
       moving by the range limit) and ``fast_pan``, compared bit-exact with
       the model, and ``tsh_matcher_chk.a_candidates_in_range`` and
       ``a_job_mv_in_range`` in every test. The model's clamping is checked
       by its self-test (case Prediction at the frame edges). Cover points
       ``tsh_top_cover.vector_off_frame_edge`` and ``tsh_mcfetch_cover``
       ``clamp_left`` to ``clamp_bottom``.
     - Covered by ``pan`` 33 to 38 and ``fast_pan`` 14
   * - SLVERR on a reference read degrades the affected blocks without a
       hang
     - ``read_error`` 12 (SLVERR) and 42 (DECERR), compared bit-exact with
       the model, with ERROR records in the vector field. The model's
       choice of blocks is checked by its self-test (case Read error
       blocks). Cover point ``tsh_top_cover.slverr_on_reference_read``.
     - Covered by ``read_error`` 12 and 42, and by ``status_random`` on the
       default and min builds
   * - A register write mid-frame, with output backpressure and misses in
       flight
     - ``reg_midframe``, ``random``, cover point
       ``tsh_top_cover.write_mid_frame_held_with_misses``
     - Covered by ``reg_midframe`` 8 and every ``random`` seed, which filter
       their frames through the cache with busy memory

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

The rows follow the tables of the Design review document.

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
     - Covered at the 1080p480 raster by ``throughput``, which held at most
       17 of the 20 line slots and never held the input off. On 128-pixel
       lines the buffer holds 80 lines, and ``truncated_long`` 7 held at most
       65 of them.
   * - The predictor chain exceeds the 34-clock budget
     - ``throughput`` reports the figures that the matcher and search
       checkers print
     - Measured, not checked. ``throughput`` reports 33.4 and 31.8 clocks
       per block in the matcher of its two searched frames.
   * - The shared band of lines was undercounted
     - ``traffic`` 50 to 54, ``make model`` (replacement trace on pans at
       the four vertical phases and on a multi-object sequence)
     - Covered by ``traffic`` 50 to 53 on the pans and 54 on the
       multi-object sequence (see Targets)
   * - Fills and tag lookups collide at 2.5 times the frame size
     - Cache unit tests ``full_load``, ``p3`` and ``p4``
     - Not met. ``full_load`` takes 52.5 clocks per block at 0.465 fill
       beats per clock in the default build and fails above 41, a listed
       known failure of the cache unit tests on the default and large
       builds (see Cache unit testbench, Results).
   * - Three-beat fills need more reads in flight than there are IDs
     - ``tsh_axi_arb_chk.pixel_within_limit`` and the formal proof of the
       same property. Reads in flight in ``throughput``, six-beat share in
       the cache unit test ``full_load``.
     - The ID limit is covered by the checker in every test and proved at 8
       IDs. ``throughput`` reports 8.88 reads in flight on average and 24 at
       most. On the cache unit test's multi-object stream only 13% of the
       fills are six-beat reads, so the pixel-class IDs limit the fill rate.
   * - A base rewritten mid-frame, and a start of frame between the halves
       of a base
     - ``base_midframe``, ``tsh_ctrl_chk.commit_write_addresses``,
       ``commit_read_addresses``
     - Covered by ``base_midframe`` 9 and the control checker
   * - The MC fetch reads a tile column that no footprint pinned
     - ``tsh_cache_chk.luma_read_pinned``, ``chroma_read_pinned`` in every
       test, cache unit tests ``set_full`` and ``m2``
     - Covered by the cache checker in every top-level test and by
       ``set_full`` and ``m2`` on three builds. The cover points
       ``cover_luma_set_pinned`` and ``cover_chroma_set_pinned`` are not
       reached by the top-level tests (see Coverage, Results).
   * - SLVERR on a footprint line reaches the neighbours and the next frame
     - ``read_error``, bit-exact against the model, which gives the blocks
       next to a degraded one saturated errors and no seam from it
     - Covered by ``read_error`` 12 and 42
   * - An early start of frame padded to full height holds off the next
       frame
     - ``truncated_long``
     - Covered by ``truncated_long`` 7, whose input is held off in no frame
       beyond the padding of the cut line.
   * - The temporal candidate leaves the vector range on a fast pan
     - ``fast_pan`` and ``pan`` 37 and 38, bit-exact against the model,
       ``tsh_matcher_chk.a_candidates_in_range``
     - Covered by ``fast_pan`` 14, ``pan`` 37 and 38 and the matcher
       checker
   * - Side lobes pass the range check and pull in a second band
     - ``traffic`` 50 to 58, with the peaks and the height rule in the
       model, and the NumPy peak check of the height rule
     - Covered for the traffic target on the pans of ``traffic`` 50 to 53
       and the multi-object sequence of 54. ``traffic`` 53 to 58 are known
       failures (see Targets).

       Covered on the pans of ``traffic`` 50 to 53 and 55 to 58 and the
       multi-object sequence of 54 (see Targets)
   * - Fallback and seam need data that no unit holds
     - ``fallback``, ``objects``, bit-exact against the model
     - Covered by ``fallback`` 41 and ``objects`` 15
   * - The FFT engine load is about 77%, not 37%
     - ``fft_busy`` 61 and 63, and 62 in ``make test-long``
     - Covered at 1080p480 by ``fft_busy`` 61, which measured 80.5% of the
       frame time, on 640-pixel lines by ``fft_busy`` 63 with at most
       83.4%, and at 2160p120 by ``fft_busy`` 62 with 79.9%.
   * - A restarted frame leaves no peaks, and a fast pan then declares a
       scene cut on every frame
     - ``pan_restart``, ``scene_cut``, ``fast_pan``, bit-exact against the
       model
     - Covered by ``pan_restart`` 45, ``scene_cut`` 13 and 44 and
       ``fast_pan`` 14
   * - The seam chroma of younger blocks fills a chroma set that the oldest
       block still needs
     - Cache unit tests ``m2`` and ``set_full``,
       ``tsh_matcher_chk.a_chroma_order``, the cache checker
     - Covered by ``m2`` and ``set_full`` on three builds and by the matcher
       and cache checkers in every top-level test
   * - A vertical pan of 24 lines reads the zero-vector band and the pan
       band
     - ``traffic`` 55 to 58
     - Met since a frame has temporal candidates only after two searched
       frames (see the next rows and Targets)
   * - Temporal candidates of the frame after a restart pin the zero-vector
       band beside the pan band
     - ``traffic`` 50 to 58, bit-exact against the model, which has the
       temporal candidate rule and reads previous records row by row. The
       model's rule is checked by its self-test (case Previous records per
       read beat).
     - Covered. ``traffic`` 55 to 58 read 1.232, 1.197, 1.207 and 1.290
       frame sizes, and 50 to 54 stay within their targets.
   * - A static flat scene at sigma 32 leaves the histogram empty
     - ``hist_sigma`` 73 to 78, HIST bit-exact against the model and the
       sigma from the spread of the histogram. The model's still rule and
       the low first peak are checked by its self-test (case Still block
       and low first peak).
     - Covered. Every block of every run is counted, and the sigma from
       the spread is 15.81, 31.57 and 48.02 on the flat scene and 15.70,
       31.82 and 47.77 on the textured one.
   * - A frame restarted by a scene cut reads previous vectors and peaks
     - ``cut_errors`` 72, bit-exact against the model, with the reads of
       the errored VEC slot and the peak requests counted. The model
       counts a peak answer for a frame that is not searched as bad in
       every test, and its self-test checks the restarted frame (case
       Restarted frame after a cut).
     - Covered by ``cut_errors`` 72, whose restarted frame reads no byte of
       the errored slot and makes no peak request, with 11 blocks of the
       next frame degraded by the reference errors
   * - A run of narrow searched frames holds the input off
     - ``narrow`` 70, 71 and 79
     - Covered at 640 pixels, where ``narrow`` 70 never held the input off
       in eleven frames, and at 128 x 256, where ``narrow`` 71 held it off
       for up to 7,521 clocks a frame without a lost pixel or an ERROR
       bit. On 128 x 128 frames ``narrow`` 79 sets PEAK_LATE alone, which
       the specification allows for frames of one window row.
   * - A still object inside windows whose first peak is the pan gets no
       zero vector
     - ``tracked_player`` 83 and 84, ``static_pan`` 90, bit-exact against
       the model, and ``tsh_matcher_chk.c_rest_zero``
     - Covered. The object of ``tracked_player`` 84 reaches 100% of its
       vectors and 7.52 dB, and that of ``static_pan`` 90 100% in frames 1
       and 2. ``c_rest_zero`` is hit 48 times in ``scene_cut`` 13
   * - Every block of a frame without temporal candidates at rest raises
       the pan traffic
     - ``traffic`` 50 to 58
     - Covered. The pans read 1.153 to 1.310 frame sizes on 256 lines,
       against 1.480 on ``traffic`` 57 with the first rule
   * - A candidate at (±2, ±2) from an earlier one is dropped
     - ``pan`` default 91
     - Covered. A (1, −1) pixel pan of 512 × 256 keeps 100% of its
       vectors within half a pixel in its fifth frame
   * - A still object whose records were read with an error gets no zero
       vector
     - None
     - Not covered. No test injects a vector-field read error under a
       still object
   * - The store entry with a confidence bit exceeds the flip-flop limit
       of the RAM wrapper
     - ``make lint`` on every build
     - Covered by the lint builds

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
     - Covered by ``reset_traffic`` 11 and 111, ``truncated_long`` 7 and
       ``random``
   * - Short line (SHORT_LINE)
     - ``short_lines``, ``long_lines``, ``random``, ``status_traffic``,
       ``status_random``, ``tsh_ingress_chk.lb_line_length``
     - Covered by ``short_lines`` 5, ``long_lines`` 6 and ``random``
   * - Long line (LONG_LINE)
     - ``long_lines``, ``random``, ``status_traffic``
     - Covered by ``long_lines`` 6 and ``random``
   * - ``tuser`` while a line is incomplete
     - ``truncated_long``, ``short_frames``, ``random``
     - Covered by ``short_frames`` 16, ``truncated_long`` 7 and ``random``
   * - Short frame (SHORT_FRAME)
     - ``truncated_long``, ``short_frames``, ``random``, ``status_traffic``,
       ``status_random``
     - Covered by ``short_frames`` 16, ``truncated_long`` 7,
       ``status_traffic`` 49 and ``status_random``
   * - Long frame (LONG_FRAME)
     - ``truncated_long``, ``random``, ``status_random``
     - Covered by ``truncated_long`` 7 and by ``status_random`` on the
       default and min builds
   * - The frame after an errored frame is restarted
     - ``short_lines``, ``long_lines``, ``truncated_long``,
       ``tsh_ctrl_chk.commit_restart``
     - Covered by ``short_lines`` 5, ``long_lines`` 6 and the control
       checker
   * - A fifth start of frame waits until the oldest frame has left
     - ``short_frames``, ``tsh_ctrl_chk.no_start_while_full``,
       ``tsh_ingress_chk.start_not_full``
     - Covered by ``short_frames`` 16
   * - Write response other than OKAY (WRITE)
     - ``write_error``, ``status_traffic``, ``tsh_writer_chk.a_write_error``,
       cover ``c_write_error``. ``aux_errors`` for spectra.
     - Covered for reference tiles, decimated luma and vector records by
       ``write_error`` 25 and 26 and ``status_traffic`` 49, and for spectra
       by ``aux_errors`` 48
   * - Read error on a reference line (REF_READ)
     - ``read_error`` 12 and 42, ``status_random``
     - Covered by ``read_error`` 12 and 42 and ``status_random``
   * - Read error on decimated luma, spectra or vectors (AUX_READ)
     - ``read_error`` drives the VEC and DEC error ranges, ``aux_errors``
       the DEC and SPEC ranges. The model's rules are checked by its
       self-test (cases DEC and SPEC read errors, SPEC write error).
     - Covered by ``read_error`` 12 and 42 and ``aux_errors`` 48. A vector
       read error in a frame restarted by a scene cut is covered by
       ``cut_errors`` 72, which checks that the frame reads nothing.
   * - More than 16 errored reference lines (ERROR_TABLE_FULL)
     - Cache unit test ``error_table``. ``status_random``, in which frames 1
       and 4 lose more reference lines than the table holds, compared
       bit-exact with the model. Murphi message model, with a one-entry
       table. The model's rule is checked by its self-test (case Error
       table full).
     - Covered by ``error_table`` on three builds and by ``status_random``
       on the default and min builds, which reaches the cover point
       ``cover_error_table_full``.
   * - APB transfer to an unmapped address
     - ``registers``, ``random``, every test at its end,
       ``tsh_ctrl_chk.apb_error_decode``, ``apb_error_reads_zero``,
       ``tsh_apb_chk.error_reads_zero``
     - Covered
   * - APB transfer with ``paddr`` bits 1 and 0 not zero
     - ``tsh_ctrl_chk.apb_error_decode``
     - Not covered. No test issues such an address, and the model ignores
       the two bits.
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
     - Covered by ``base_midframe`` 9
   * - HI written again without a new LO
     - ``base_midframe``
     - Covered by ``base_midframe`` 9
   * - RESTART with EN in one write, or written twice before a commit
     - ``registers``, ``ctrl_toggle``, ``tsh_ctrl_chk.restart_kept``,
       ``restart_consumed``, ``commit_restart``
     - Covered
   * - RESTART written while EN is clear
     - ``ctrl_toggle`` at random, ``tsh_ctrl_chk.commit_restart``
     - Checked but not forced
   * - Hardware sets an ERROR or IRQ_STATUS bit as software clears it
     - ``tsh_ctrl_chk.error_w1c``, ``irq_status_w1c``, ``status_random``
     - Checked but not forced. ``status_random`` clears both registers under
       memory errors, but no test places a set and a clear in one clock.
   * - Read in the clock in which a status register changes
     - ``histogram`` reads one HIST entry in every third clock, and the
       status reads under traffic of ``scene_cut``, ``pan_restart``,
       ``peak_late``, ``aux_errors``, ``status_traffic`` and ``stats_pan``
       accept only the values of the model's publications in order.
       ``histogram`` 60 finds the reads in the clock of a publication with
       ``tsh_tb_stats_probe`` and requires one.
     - Covered for HIST by ``histogram`` 60. The publication clock is taken
       from the statistics unit's outputs, so a publication that changes
       none of them is not seen, and whether a read falls in that clock
       depends on the seed.
   * - A counter register wraps
     - none
     - Not covered, because it needs 65,536 frames
   * - Buffers or slots that overlap in memory
     - Not tested, because the order of the writes is free
     - Excluded

Targets
-------

Every figure below was measured on the default build by ``make test``,
except where the row names another target. The 1080p480 raster figures are
those of the 1,080-line runs, measured when they were lines of the test
list and now run unchanged in ``make test-long``. The section CI time gives
the figures of their 256-line runs in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Measured by
     - State
   * - Throughput of a sustained four pixels per clock with 128 clocks of
       read latency and no output backpressure
     - ``throughput`` (``+PERF``), ``traffic`` 50 to 59
     - Met on the (+4, +2) pan of ``throughput`` and on every sequence of
       ``traffic`` 50 to 58, where the input was never held off in three
       frames at the 1080p480 raster, and on the still object of
       ``static_pan`` 90 on 256 lines. On ``throughput`` 8.43 reads were in
       flight on average and 24 at most. Missed on the range-limit objects
       of ``traffic`` 59, a known failure, held off for 300,468, 286,133
       and 254,824 clocks in frames 2 to 4 (an earlier tree), and for
       47,409, 67,477 and 64,394 on 256 lines. Between 11.6% and 37.0% of
       the reference reads of a sequence cover a whole tile plane or
       more.
   * - Reference read traffic of at most 1.35 times the frame size on
       global pans and at most 2.5 times on a multi-object sequence
     - ``traffic`` 50 to 53 (pans at the four vertical phases mod 4), 55 to
       58 (vertical and diagonal pans of 24 lines), 54 (multi-object
       sequence) and 59 (range-limit objects), ``make model`` (replacement
       trace)
     - Met on the pans at the four vertical phases with 1.240, 1.188, 1.187
       and 1.328 frame sizes (``traffic`` 50 to 53), on the vertical and
       diagonal pans of 24 lines with 1.232, 1.197, 1.208 and 1.283
       (``traffic`` 55 to 58, both on an earlier tree), on the still object
       of ``static_pan`` 90 with 1.226, on the multi-object sequence with
       1.393 (``traffic`` 54) and on the range-limit objects with 2.250 on
       256 lines (``traffic`` 59, and 2.290 at full size on an earlier
       tree). The trace model's figures are in the Reference tile cache
       document, section Replacement trace.
   * - Output PSNR at least 6 dB above the input after eight frames of a
       textured pan with Gaussian noise of sigma 32 codes
     - ``filter_pan`` 4 and 43, ``band_pan`` 70 to 74 and 80 to 82,
       ``tracked_player`` 83 to 85, ``flat_still`` 89, ``pan_restart``
       (from reset and after a cut)
     - Met on integer pans, where ``filter_pan`` 4 and ``band_pan`` 70 gain
       7.10 dB and ``pan_restart`` 6.52 dB from reset and 6.53 dB after the
       cut. With the correction ``band_pan`` 81 meets it at 6.24 dB.
       Missed on the other half-pel pans, known failures: ``filter_pan`` 43
       at 1.92 dB, ``band_pan`` 71 to 74 at 4.90, 5.11, 5.53 and 4.64 dB and
       80 and 82 at 5.26 and 4.85 dB. On ``tracked_player`` 84 the still
       object gains 7.52 dB and the background 6.74 dB. Missed on the
       half-pel background of ``tracked_player`` 83 at 5.58 dB and on the
       background of 85 at 5.62 dB (object 6.10 dB), known failures.
       ``flat_still`` 89 gains 10.68 dB but misses its vector target.
   * - At least 95% of vectors within half a pixel of the true motion
     - ``filter_pan`` 4 and 43, ``band_pan`` 70 to 74 and 80 to 82,
       ``tracked_player`` 83 to 85, ``static_pan`` 90, ``flat_still`` 89,
       ``pan_restart``, ``texture_pan``
     - Met on the pans. ``filter_pan`` 4 and 43 and ``band_pan`` 70 to 74
       and 80 to 82 reach 100%, and ``pan_restart`` 99.1% from reset and
       98.8% after the cut. Both regions of ``tracked_player`` 83 to 85
       reach 100%, and on ``static_pan`` 90 the still object reaches 100% in
       frames 1 and 2 and the background 100% in frame 2. ``halfpel_vectors``
       raster 7, 14, 19 and 55 reach 100% on the grid texture, and
       ``texture_pan`` 96.5% to 100% with no scene cut. Missed on the flat,
       still picture of ``flat_still`` 89, a known failure, where only 21.1%
       of the vectors lie within half a pixel of zero.
   * - Total SRAM at most 1.75 Mbit in the default build, standard-cell area
       per unit
     - ``make synth-top``, outside CI
     - Met, 1,802,624 macro bits in the whole design on main at 7f34674,
       and 1,835,008 bits, exactly the budget, by the table of the Memories
       document after the filter's register files, not yet measured by
       ``make synth-top``. Standard-cell area is reported per unit from the
       7f34674 run, and by ``make synth-unit-<unit>`` for the units changed
       since.
   * - FFT at least 60 dB SQNR against double precision, checked with NumPy
     - ``make test-numpy`` (``check_fft``)
     - Met. The lowest window of any class reaches 69.4 dB forward and
       74.9 dB inverse.

Not verified yet
----------------

* Twenty-six lines of the test list are known failures. The reasons of the
  ``texture_pan`` and ``texture_cut`` lines are given here, and those of the
  others in the Release notes, section Known issues. Every target of these
  runs is judged, and each misses only the targets listed for it.
  ``filter_pan`` raster 43 misses the PSNR gain on a half-pel pan at
  1.92 dB, and ``band_pan`` raster 71 to 74, 80 and 82 at 4.64 to 5.53 dB
  on half-pel pans of the band-limited texture, with every vector right.
  ``halfpel_pan`` raster 130 to 133, 7 and 14 gain 0.13 to 0.17 dB on
  half-pel pans of a texture on a grid of twice the resolution, with no
  scene cut and every vector right, and no frame of them leaves below its
  input. ``tracked_player`` raster 83 misses the gain of the half-pel
  background, ``tracked_player`` raster 85 the gain of the background, and
  ``flat_still`` raster 89 the vector share of a flat, still picture.
  ``traffic`` raster 59 holds the input off on the range-limit objects,
  which it misses as ``input held off`` and ``tready low``, and meets the
  read traffic target. ``texture_pan`` raster 164 and 165, textures not
  smoothed at scale 0.85 and 1.0, and 170 to 175, textures smoothed once,
  leave frames below their input by 0.00 dB as printed, because the
  interpolation error exceeds the noise, the gain confidence keeps *k* near
  128 and the few filtered blocks leave a hundredth of a dB or less below
  their input. They meet their other targets, with no scene cut and 98.8%
  to 100% of the vectors right. ``texture_cut`` raster 203, a cut between
  two textures not smoothed at scale 0.5, has 106 low blocks in its cut
  frame against the 128 of CUT_FRAC 128 and declares no cut, because an
  unrelated half-pel prediction of such a texture reaches the ratio of
  excess to detail of a right match (see the interface specification,
  section Confidence and block mode). ``full_load`` is a known failure of
  the cache unit tests on the default and large builds.
* No test pans by (±1, ±1) pixels, and none injects a vector-field read
  error under a still object. A still object whose records still carry the
  pan is not tested.
* Whether a window's peaks were in time depends on the timing of the RTL.
  The blanking that the tests give the correlation is estimated from the
  Correlation and peak unit document at 5,000 clocks per window, and a
  window that is late anyway only changes which peaks the model expects.
  Late windows are reached only on frames of one window row (``peak_late``,
  ``stats_pan`` 62).
* The mapping of ``req_tag`` to frames and of ``req_window`` to window row
  and column is taken from the Correlation and peak unit and Control
  documents. A different encoding shows as a failed test.
* ``CACHE_KB`` and ``MAX_OUTSTANDING_READS`` are built only at the corners
  of each range. The widest frame of the cache unit testbench is 1920
  pixels, except the edge reads of ``edges_wide``.
* No test issues an APB address with bits 1 and 0 set or wraps a counter.
* The write stall limit is measured at one phase only (line 515 of a
  restarted frame), and no test fills the decimated-luma sample queue to
  its limit.
* The cover points marked as missed in ``dv/coverage/cover_points.list``
  are not reached by any top-level test (see Coverage, Results). The time
  that the instrumented default build adds to ``make ci`` has not been
  measured on the whole run.
* The cache's rotation is proved at ``CACHE_KB`` 16 only, and the MSHR,
  line buffer and raster proofs are bounded (see Formal proofs, section Not
  proved).
* Each mutant of the test mutants document runs against one test only, so
  the table shows which test catches it, not which other tests would. Of
  the 38 mutants, 33 were killed, 3 proved equivalent and 2 waived on main
  at 7f34674 (see Test mutants, section Results).
* ``make gate-x`` passed on the min netlist of main at 7f34674, and
  ``make gate-test`` has not been run on it (see Gate-level simulation).
  ``make pnr`` has not routed any unit of main at 87e3039 to the end (see
  the Release notes, section Known issues).

Correlation path checks
-----------------------

The correlation path has a bit-exact model of its own, written from the
Topshell-TNR interface specification (section Correlation peaks) and the
FFT engine document without reference to the RTL of the FFT engine or the
correlation unit. ``dv/model/tsh_model_fft.c`` holds the window input, the
32-point transform, the block scaling and the four passes, and
``dv/model/tsh_model_corr.c`` the normalization, the cross-power, the peak
search, the fit, the range gate and the zero test. Both are declared in
``tsh_model_corr.h``, whose entry point ``tsh_corr_window`` takes one window
of decimated samples and the previous frame's spectrum words and returns the
spectrum words to store and the window's four peak entries. It is the entry
point for the frame model. The same two files are built into a shared
library for the NumPy checks and linked into the FFT unit testbench.

NumPy checks
~~~~~~~~~~~~

``check_fft.py`` and ``check_peaks.py`` in ``dv/numpy`` load the library
with ctypes and compare it with a double-precision computation in NumPy. The
stimulus classes are these.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Class
     - Windows
     - Content
   * - random
     - 200
     - Uniform decimated samples from 0 to 65,520
   * - impulse
     - 2,248
     - One nonzero sample: 200 at random positions and heights, then every
       position at a height of 1,000 and at 65,520
   * - constant
     - 50
     - One random level over the window
   * - full_scale
     - 200
     - Checkerboard, random binary, step edge and full-range cosine
       patterns between 0 and 65,520
   * - low_level
     - 200
     - Random values spanning 2 to 64 codes, on zero or on a random level
   * - textured
     - 200
     - A periodic 1/f texture of random mean and contrast, 128 × 128
       pixels decimated by 4, with Gaussian noise of sigma 0, 8 or 32 codes
       at full resolution

``check_fft`` takes every window through the model and measures two SQNR
figures. The forward figure compares the spectrum scaled by
2\ :sup:`10 − L0 − L1` with the DFT of *d*\ (*x*, *y*) · P(*x*, *y*) /
2\ :sup:`32` in double precision, where *d* is the sample less the window's
integer mean and P(*x*, *y*) = W(*x*) · W(*y*) is the exact 32-bit window
product. The inverse figure compares the phase plane scaled by
2\ :sup:`−17 − L3` with the conjugate inverse DFT of G / 2\ :sup:`17`,
where G is the model's cross-power of the window against another window of
its class. Both must reach 60 dB in every window of every class, and a
window whose reference and result are both zero counts as exact. The
minimum of each figure is reported per class.

The window input is also recomputed in integer arithmetic from its rule,
with the bands, L0 and every *a*\ :sub:`0`, and the model must match it
exactly. A third figure, reported and not checked, compares the forward
spectrum with the DFT of the model's own input *a*\ :sub:`0` ·
2\ :sup:`−L0`, which leaves out the rounding of the window input and shows
the share of the transform. The check further compares the window, twiddle
and seed tables with their formulas, checks every intermediate plane against
its specified range and every value inside a transform against 24 bits, and
requires every stored spectrum point to lie within 2\ :sup:`−12` of unit
magnitude.

``check_peaks`` builds pairs of textured windows of one scene, the current
window moved by a known shift, and runs them through the model at PEAK_FRAC
64, 128 and 192. The double-precision reference uses the exact
raised-cosine window, unit-magnitude spectra, the same nine cleared points,
the same neighbour rule for maxima, an unrounded parabolic fit and the same
range gate. Each set has 60 pairs at each noise sigma of 0, 8 and 32 codes.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Set
     - Shifts in pixels
   * - integer
     - Multiples of 4 within ±44 horizontally and ±20 vertically
   * - subpixel
     - Half-pixel steps within the same range, never both multiples of 4
   * - gate
     - One component beyond the range, 50 to 60 horizontally or 26 to 30
       vertically

A pair is clear when the first valid double-precision peak lies at least
256 (of a perfect 32,768) from every other of the five highest maxima in
height, and neither it nor a maximum ranked above it lies within one half
pel of the range limits. On every clear pair the model's first valid peak
must sit at the same integer position and within one half pel of the
double-precision peak in both components. Every valid entry must lie within
the range, every height within 128 of the double-precision height, and the
height rule and the zero test must decide as in double precision wherever
the double-precision ratio lies more than 2/256 from the threshold. The
error against the true motion is reported and not checked, because the
parabolic fit on a phase plane is biased towards whole samples. Nineteen
hand-built phase planes check the gate at ±96 and ±97 and at ±48 and ±49
half pels, the rounding of the fit at a half and just below it, the fit
limit of four eighths, the order of equal maxima, the plateau rule, the
height floor and clamp, and the zero test at its threshold and without a
valid peak.

FFT unit testbench
~~~~~~~~~~~~~~~~~~

``tsh_fft_tb`` (``dv/unit/fft``) drives one ``tsh_fft`` through
``tsh_fft_if`` with ``tsh_fft_chk`` bound. Its DPI part makes each window's
stimulus and runs the model on it. Samples are offered in raster order and
products in the order of the spectrum, either once the spectrum point has
left the engine or as soon as the window starts, so that the engine's own
hold-off of early products is exercised. Products are the model's
cross-power of the window against the window before it (pairs of one
textured scene with a shift in range), random values in
[−2\ :sup:`17`, 2\ :sup:`17`), the two extremes, or zero. Every output point
is compared with the model in its pass, index, real and imaginary part,
exponent and last flag. The expected index follows the order that the FFT
engine document gives, and the phase plane is expected conjugated, as that
document states.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Windows
     - Stimulus and timing
   * - ``random``
     - 48
     - Random windows, 10% gaps on both inputs and 10% of clocks with
       ``out_ready`` low
   * - ``impulse``
     - 48
     - Impulses, the first six at the corners and two inner positions
   * - ``constant``
     - 12
     - Zero, full-scale and random levels
   * - ``full_scale``
     - 32
     - Checkerboard, random binary, a band at the left edge and a block
       pattern, all of 0 and 65,520
   * - ``low_level``
     - 32
     - Small random values on zero or on a random level
   * - ``textured``
     - 32
     - Pairs of one value-noise scene moved by up to ±48 × ±24 pixels,
       noise of sigma 0, 8 or 32 codes
   * - ``products``
     - 32
     - All classes in turn with cross-power, random, extreme and zero
       products
   * - ``back_to_back``
     - 32
     - All classes, no gaps, ``out_ready`` high, products as early as
       possible. Clocks per window are measured.
   * - ``backpressure``
     - 48
     - 30% gaps on both inputs, ``out_ready`` low on half the clocks and for
       100 to 1,000 clocks at a time, products early in half the windows
   * - ``reset``
     - 32
     - 24 resets of one to four clocks, six each during the load, the
       spectrum, the products and the phase plane, each followed by at
       least one whole window

A test fails on a mismatch, on a simulator error (an assertion of the
checker included), after 20,000 clocks without a handshake, after 12,000
clocks for each window and reset of the test, or on an output within 500
clocks after the last window. ``back_to_back`` also fails above 5,060 clocks per window, which is
one window row of 1080p480 input (75,900 clocks) shared by its 15 windows.
The design is built with ``--x-assign unique --x-initial unique`` and run
with ``+verilator+rand+reset+2``. A test passes only on its ``PASS`` line
with exit code zero within 300 s.

Running the checks
~~~~~~~~~~~~~~~~~~

``make test-numpy`` builds the library with ``cc -O2 -shared -fPIC`` into
``build/numpy`` and runs both checks with ``/usr/bin/python3``, which must
import the distribution's NumPy (Debian package python3-numpy). A missing
NumPy fails the target. ``make test-fft`` builds the testbench into
``build/fft_tb`` with Verilator (``--binary --timing --assert``) and runs the
ten tests with seed 1 (``FFT_SEED``). A failure is reproduced with, for
example::

   build/fft_tb/tsh_fft_tb +TEST=reset +SEED=1 +verilator+seed+1 +verilator+rand+reset+2

Results
~~~~~~~

The checks were run with gcc 12, NumPy 2.2 and Verilator 5.052 against the
FFT engine RTL in the tree. ``make test-fft`` passed all ten tests, and
seeds 2 to 5 were also run by hand and passed. Every output point was
bit-exact, and ``back_to_back`` measured 4,320 clocks per window.
``check_fft`` and ``check_peaks`` passed, and the window input matched its
integer recomputation in every window.

.. list-table::
   :header-rows: 1

   * - Class
     - Forward minimum (dB)
     - Forward median (dB)
     - Against the model input (dB)
     - Inverse minimum (dB)
   * - random
     - 78.8
     - 80.5
     - 78.9
     - 83.8
   * - impulse
     - 69.4
     - 79.2
     - 68.8
     - 78.9
   * - constant
     - exact
     - exact
     - exact
     - exact
   * - full_scale
     - 80.9
     - 88.4
     - 80.9
     - 74.9
   * - low_level
     - 77.3
     - 81.7
     - 77.3
     - 83.9
   * - textured
     - 74.2
     - 77.9
     - 74.3
     - 83.8

The largest normalized magnitude error was 1.3 × 10\ :sup:`−4`. In
``check_peaks`` every clear first peak was within 0.50 half pel of double
precision, and no height differed by more than 31.1.

.. list-table::
   :header-rows: 1

   * - Set
     - Clear pairs
     - Median per sigma and largest error against double (half pels)
     - Model within a half pel of the true motion, per sigma
     - Double within a half pel of the true motion, per sigma
   * - integer
     - 180 of 180
     - 0.14 to 0.19, 0.49
     - 100%
     - 100%
   * - subpixel
     - 180 of 180
     - 0.33 to 0.36, 0.50
     - 75% to 88%, all within one pel
     - 40% to 48%
   * - gate
     - 81 of 180
     - 0.36 to 0.41, 0.50
     - not measured
     - not measured

Not covered by these checks:

* The correlation unit (``tsh_corr``) has no testbench of its own. Its
  arithmetic is checked only in the model, and its RTL only through the
  top-level tests, where the frame model calls ``tsh_corr_window``.
* The FFT testbench runs one seed in ``make test-fft``, and it does not
  measure coverage.
* The NumPy checks compare the model with double precision, not the RTL.
  The FFT RTL is compared with the model point by point only in the FFT
  testbench, and otherwise through the output of the top-level tests.

Cache unit testbench
--------------------

The reference tile cache has a testbench of its own in ``dv/unit/cache``. It
was written from the Reference tile cache document, the Topshell-TNR
interface specification (sections Reference tiles, Reference samples and
Motion estimation and filtering) and the microarchitecture document (section
Block pipeline), without reference to the cache RTL. The top module
``tsh_cache_tb`` holds ``tsh_cache``, a fill responder in place of the AXI
arbiter, one driver for each pin interface and read port, the rotation
driver and the scoreboard. The cache checker ``tsh_cache_chk`` and the
``tsh_fifo`` and ``tsh_skid`` checkers are bound in every build and run with
``--assert``.

Stimulus
~~~~~~~~

The tests drive blocks. A block has a number, whose low eight bits go out as
``seq``, a list of luma and chroma lookup regions and a list of reads. The
drivers keep the rules of the block pipeline:

* each group receives its lookups in block order, and the chroma lookups of
  a block follow its luma lookups;
* a read touches only lines that its own block has looked up, and only after
  those lookups have completed;
* ``oldest`` moves past a block once its lookups have completed and every
  response to its reads has returned, by at most four blocks per clock;
* rotation is requested with the tag of the next frame context and the next
  block number as ``first_seq``, only after every lookup of the old frame
  has completed, and held until ``done``.

Queued lookups and reads go out on consecutive clocks, so a test can present
back-to-back misses or a read on every clock.

The random stream places blocks in raster order across the frame. Each
block has the zero vector, a frame pan, a vector near that of the block
above and up to two random vectors as candidates, all within ±48 × ±24
pixels. Its luma regions are the 24 × 14 region around each candidate,
which covers the refinement steps, and the 20 × 5 top seam at the vector of
the block above. Its chroma regions are the 22 × 5 seam, the 22 × 10 region
at the final vector and, for fallback blocks, the zero-vector region.
Regions are clipped to the area that vectors in range can reach, and a
region is dropped when the block would otherwise place more lines in one
set than the set has ways. Reads follow the search on ``read_match`` (two
20 × 5 reads at every candidate and refinement step) and the MC fetch on
``read_mc`` and ``read_chroma`` (final vector, seam and, for fallback
blocks, zero vector). About 3% of the blocks pass without lookups, and
about 6% look up their lines and retire without reading them.

The full-load stream is a pan of up to ±8 × ±4 pixels with four objects of
12 block columns moving at random vectors in range. There the search of a
block waits for the prefetch of the fifth block after it, the chroma
lookups follow the search, and the MC reads wait for the chroma lookups of
the third block after it. Each wait also ends after 40 clocks per block of
lag.

Reference memory and fill responder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reference frame is a hash of a frame key, the plane and the pixel
position. The responder packs it into tile slots by the layout of the
interface specification as the beats are sent, and a new frame at a base
replaces the old content there. ``tsh_cache_fill_responder`` accepts a
request while fewer than ``MAX_OUTSTANDING_READS`` − 2 reads are
outstanding, at a programmable ready percentage. It returns each read after
a random latency, by default 1 to 300 clocks, with the beats of different
reads in random order and interleaved, and never holds R off. Beats inside
an error range return SLVERR or DECERR with random data. Error ranges cover
whole tile planes, so every line of a plane in a range is errored.
A test can hold every read and later release the held reads, which then go
out one burst after another.

Checks
~~~~~~

The following checks apply to every test.

* Read responses come in request order, at least one clock after their
  request. Sample (*c*, *r*) of a clean response equals the reference frame
  at the clamped position, computed from the frame and not from the memory
  image, with the parity-keeping column clamp for chroma.
* ``rsp_error`` is set exactly when a touched line returned an error in the
  current frame, or when the read follows the error table overflow. Every
  line under a clean response must have been filled since the last
  rotation, so a line of an earlier frame cannot be returned.
* A fill request is a read of one to eight consecutive half-tile planes of
  one page of the current frame, three beats each. It names only lines that
  a lookup of the current frame named and that have no fill outstanding, its
  ``ar_tag`` is not in use, and it is held until ``ar_ready``.
* The lines of completed lookups of blocks that have not retired never
  number more than the ways of their set, by the set mapping of the
  Reference tile cache document. A lookup that completes beyond that has
  evicted a pinned line.
* ``done`` comes only while ``request`` is high, for one clock, with
  ``oldest`` equal to ``first_seq`` and no fill outstanding or waiting.
* ``error_table_full`` is low while the frame has fewer than 16 errored
  lines and high after the overflow. ``ref_read_error`` pulses no more
  often than errored lines are seen and at least once per errored read.
* A watchdog fails a test after 20,000 clocks without progress, with the
  waiting lookup and the pinned lines of its sets in the log, and after
  3,000,000 clocks in all.

A test passes only on its ``PASS`` line with exit code zero.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Test
     - Stimulus
     - Further checks
   * - ``edges``
     - Luma and chroma lookups and reads of 20 × 5 regions partly and wholly
       outside a 1280 × 720 frame on every side and at every corner
     - Each lookup completes within 2,000 clocks
   * - ``edges_wide``
     - The reads of ``edges`` on a 4096 × 4096 frame, whose last tile
       column and half-tile row are the largest that a line address holds
     - As ``edges``
   * - ``random``
     - Three frames of about 240 blocks each (1920 × 1080 block rows 0 and
       1 at one base, rows 66 and 67 at a second base, 1920 × 136 rows 15
       and 16 at a third), 12 blocks in flight, random gaps, ``ar_ready``
       70% and beats on 80% of the clocks, five tile planes in error per
       frame
     - Errored fills occur, and no planned read leaves its lookups
   * - ``set_full`` (P5)
     - Block *n* pins every way of a luma set and then of a chroma set,
       with fills of 200 to 300 clocks. A lookup of block *n* + 1 names one
       more line of the set.
     - The lookup stalls while the fills land, for 1,000 clocks after and
       while block *n* reads, and its line is not fetched. It completes
       within 2,000 clocks of the retirement of block *n*.
   * - ``mshr_full``
     - 2 × ``MAX_OUTSTANDING_READS`` single-line misses with every fill
       held, then as many whole-tile misses
     - Reads in flight reach ``MAX_OUTSTANDING_READS`` − 2 and lookups
       stall. No read of the whole-tile misses splits a tile, and lines in
       flight reach at least ``MAX_OUTSTANDING_READS`` − 2. Everything reads
       back.
   * - ``rotation``
     - One or two block rows each of a 1920 × 1080 frame, a 960 × 544 frame
       at a second base and a new frame at the first base. Fills take 100 to
       300 clocks, and the last eight blocks of each frame retire without
       reading.
     - Fills are in flight at each rotation request
   * - ``m1``
     - Across the 8-bit wrap, blocks *n* and *n* + 1 look up one line and
       *n* retires. Block *n* + 2 then fills the other ways of the set and
       looks up one more line. Chroma, then luma.
     - The extra lookup stalls. Block *n* + 1 reads the line without a
       refetch, and the lookup completes once *n* + 1 retires.
   * - ``m2``
     - Block *n* looks up a line, then block *n* + 1 looks up lines that
       fill every way of its set and one more. Chroma, then luma.
     - Block *n* + 1 stalls until block *n* has read and retired, then both
       complete
   * - ``m3``
     - Windows of two whole tiles along one tile row, 2 × ``MAX_OUTSTANDING_READS``
       columns, with fills of 20 to 60 clocks and a beat on a quarter of the
       clocks. Luma, then chroma.
     - At least one read holds more than one line, and every line reads
       back, although fill lines free and are taken again while later beats
       of their read arrive
   * - ``m4``
     - The lower half of a tile is filled, then one lookup misses the upper
       half and the whole next tile. Luma, then chroma.
     - The valid half is not fetched again, the misses take exactly two
       reads, and both windows read back
   * - ``m5``
     - Lookups of four whole tiles at a time over one tile row with every
       fill held, as many columns as the sets hold. Luma, then chroma.
     - The lookups stall, at least ``MAX_OUTSTANDING_READS`` − 2 lines are
       in flight, and everything reads back after the release
   * - ``p1``
     - A set with two free ways, invalid after a rotation or holding lapsed
       lines, then two misses to it on consecutive clocks
     - Each missed line is fetched once, and every line reads back
   * - ``p2``
     - A window held pending, released, and looked up again by the next
       block 0 to 23 clocks later, 24 times in each group
     - Both blocks read the new data
   * - ``p3``
     - Reads of a window in the same banks on every clock while a held fill
       is released, and a read of the filled window in the clock after its
       last beat (luma) or next in the stream (chroma). The busy reads go on
       for 0 to 11 clocks more.
     - The read returns the new data
   * - ``p4``
     - Held fills of up to ``MAX_OUTSTANDING_READS`` − 2 lines released beat
       after beat, while reads on every clock keep their banks busy
     - Reads are held off at least once, and every line reads back
   * - ``error_table``
     - Sixteen errored luma lines of one block, then a 17th, then clean
       lines of both groups and a rotation. Then a line that errors, is
       evicted by a full set and is looked up again after its error range
       is removed, and the next frame.
     - A clean read still reports clean after 16 errored lines. Every read
       after the 17th reports an error, no fill follows it,
       ``error_table_full`` is high after it and low after the rotation.
       The refetched line still reports an error, and it reads clean in the
       next frame.
   * - ``full_load``
     - Four block rows of the full-load stream across a 1920 × 1080 frame,
       16 blocks in flight, reads queued on every clock, fill latency 128
       clocks
     - Reports clocks per block, reads per clock, held-off read clocks,
       fill beats per clock and traffic
   * - ``block_numbers``
     - Block *n* pins a full set, blocks *n* + 1 to *n* + 255 look up
       elsewhere, and block *n* + 256 fills the same set. Then 200 blocks
       pass without lookups and the next frame starts.
     - Block *n* + 256 completes within 3,000 clocks. A full set stays
       pinned by its block before and after the rotation.
   * - ``reset_traffic``
     - Reset during random traffic, then random traffic on a new frame with
       errors
     - As ``random``

Builds and running
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - ``CACHE_KB``
     - ``MAX_OUTSTANDING_READS``
   * - default
     - 64
     - 24
   * - small
     - 16
     - 8
   * - large
     - 128
     - 32

``make test-cache`` builds the three with ``--binary --timing --assert
--x-assign unique --x-initial unique`` and runs every line of
``dv/unit/cache/tests.list`` (test, build and seed), two at a time, with
``+verilator+rand+reset+2``. It needs ``include dv/unit/cache/cache.mk`` in
the top Makefile. A failure is reproduced by running its line again, for
example::

   build/cache_tb/default/Vtsh_cache_tb +TEST=p3 +SEED=80 +verilator+seed+80 +verilator+rand+reset+2

``+TRACE_LINE=key`` prints every fill, lookup and read of one line, where
the key is 2\ :sup:`28` × group (0 for luma) + 2\ :sup:`12` × *hr* + *tc*.

Results
~~~~~~~

``make test-cache`` runs the three builds with the seeds of the test list.
In its last full run, when ``full_load`` still only reported its clocks per
block, every one of the 49 runs passed. ``full_load`` now fails above 41
clocks per block, and its runs on the default and large builds are listed
in ``dv/unit/cache/known_failures.list``. The table gives the results of
the last full run with the ``full_load`` results of this tree. Building the three takes about
3.5 minutes each with ``--build-jobs 2``, and the runs take 71 seconds in
all.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - default
     - small
     - large
   * - ``edges``, ``edges_wide``, ``set_full``, ``mshr_full``, ``rotation``,
       ``m1``, ``m2``, ``m3``, ``m4``, ``m5``, ``p1``, ``p2``, ``p3``, ``p4``,
       ``error_table``, ``block_numbers``, ``reset_traffic``
     - pass
     - pass
     - pass
   * - ``full_load``
     - fails, 52.5 clocks per block (known failure)
     - pass, 176.7 clocks per block (no target)
     - fails, 50.4 clocks per block (known failure)
   * - ``random``
     - pass (seeds 1 and 2)
     - pass
     - pass

Each ``random`` run compares about 17,000 reads bit for bit, of which 100
to 390 report an error. The default build makes about 6,600 fills there, of
which about 2,000 hold a whole tile and 130 more than one tile.
With every fill held, the cache takes ``MAX_OUTSTANDING_READS`` − 2 read IDs
and no more, and holds a further request back itself rather than presenting
it. ``p4`` held reads off for 121 to 329 clocks per burst.

On this tree the default build's full-load stream moves 0.465 fill beats a
clock at 2.03 frame sizes, with 1.55 lines a read and 13.64 reads in flight
on average. Its clocks by cause are given in the Reference tile cache
document, section Clocks by cause. The measurements below were taken
before the stepped lookup, when the default build took 53.5 clocks per
block, and have not been taken again in full.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measure
     - default
     - small
     - large
   * - Clocks per block
     - 53.5
     - 176.7
     - 53.9
   * - Luma reads per clock (``read_match`` and ``read_mc``)
     - 0.401
     - 0.122
     - 0.399
   * - Chroma reads per clock
     - 0.060
     - 0.018
     - 0.060
   * - Clocks with a read held off (match, mc, chroma)
     - 16,345, 14,693, 10,705
     - 32,105, 34,559, 9,325
     - 16,850, 13,198, 10,403
   * - Fill beats per clock
     - 0.456
     - 0.157
     - 0.367
   * - Traffic in frame sizes
     - 2.03
     - 2.31
     - 1.64
   * - Lines per fill
     - 1.53
     - 1.15
     - 1.37
   * - Fills holding a whole tile, and more than one tile
     - 50%, 2.1%
     - 15%, 0.1%
     - 36%, 0.7%

No build reaches the 39.5 clocks per block that four pixels per clock needs,
nor the 41 clocks per block set for this stream.
The fill rate stays below the 0.76 beats per clock of the 2.5-frame case,
because reads carry about 1.5 lines (4.6 beats) on average in the default build,
so ``MAX_OUTSTANDING_READS`` − 2 read IDs at 128 clocks of latency carry at
most about 0.7 beats per clock, and less at the peaks of the stream. The stream is the testbench's own and not the trace model's
sequence, so these figures do not measure the traffic target.

Not covered
~~~~~~~~~~~

* The M1 case of the Reference tile cache document names the line for block
  *n* after block *n* + 1 has pinned it, which the lookup order of the
  interfaces forbids. ``m1`` keeps the lookups in order and checks that the
  raised pin holds the line.
* No lookup is presented while a rotation request waits. When the random
  stream requested rotation before the last lookups of the old frame had
  completed, those lookups stalled and the old frame could never retire.
  The interface specification does not say which behaviour is required.
* A run of more than 127 blocks without lookups occurs only before a
  rotation, because ``tsh_cache_chk`` requires each lookup to be within 128
  blocks of the one before.
* The victim order is not checked, only its effect on traffic. The MSHR
  count is not visible at the ports and is inferred from stalled lookups.
  Data of errored reads is not compared.
* The widest frame is 1920 pixels, so tile pitches above 128 tiles and pins
  past a few thousand blocks per frame are not exercised.
* Coverage is not collected, and each test runs one seed per build, two for
  ``random`` on the default build.
