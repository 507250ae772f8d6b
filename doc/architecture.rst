Topshell-TNR microarchitecture
==============================

The block is a chain of units joined by SystemVerilog interfaces. Pixels
enter through the ingress, wait in the pixel line buffer while the motion
path and the filter work on them, and leave through the writer, which also
writes them to DDR as the next reference. Control holds the registers and
hands each frame its configuration. The AXI arbiter is the only unit at the
memory port.

.. code-block:: text

    s_axis --> ingress --> line buffer <------------- filter <-- MC fetch <--+
                 |           |     ^  |                 |  ^          ^      |
                 | decimated | cur |  +--> writer --> m_axis          |      |
                 | luma      v     |         | tiles, vectors | records      |
                 |         candidate matcher-+----------------+---> stats    |
                 |           ^    |          |                               |
                 |     peaks |    | regions  |       reference tile cache ---+
                 v           |    v          v                 | fills
           AXI arbiter <-- correlation <--> FFT engine          |
            (m_axi) <-------------------------------------------+
            control (APB4, shadow registers, rotation, irq) reaches every unit

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Described in
   * - Ingress
     - ``tsh_ingress``
     - Ingress
   * - Pixel line buffer
     - ``tsh_linebuf``
     - Pixel line buffer
   * - Candidate matcher
     - ``tsh_matcher``
     - Candidate matcher
   * - SAD search engine
     - ``tsh_search``
     - SAD search engine
   * - Reference tile cache
     - ``tsh_cache``
     - Reference tile cache
   * - MC fetch
     - ``tsh_mcfetch``
     - MC fetch
   * - Recursive filter
     - ``tsh_filter``
     - Recursive filter
   * - Noise and scene statistics
     - ``tsh_stats``
     - Noise and scene statistics
   * - FFT engine
     - ``tsh_fft``
     - FFT engine
   * - Correlation and peak
     - ``tsh_corr``
     - Correlation and peak unit
   * - Writer
     - ``tsh_writer``
     - Writer
   * - Control
     - ``tsh_ctrl``
     - Control
   * - AXI arbiter
     - ``tsh_axi_arb``
     - AXI arbiter

The shared widths, types and register offsets are in ``tsh_pkg``. The
memory wrappers ``tsh_ram_sp`` and ``tsh_ram_1r1w`` hold every array.

Frame contexts
--------------

Control keeps a ring of four frame contexts (``frame_ctx_t``), indexed by a
two-bit tag. When the ingress accepts a beat with ``tuser`` it raises
``start`` on ``tsh_ctx_if`` together with ``input_error`` (the frame being
ended was errored, including a short frame detected by this very start).
Control presents the context the new frame will get on ``next`` and its tag
on ``start_tag`` throughout, and in the clock of ``start`` it writes ``next``
into the ring at ``start_tag`` and marks it live. ``next`` is computed from
registered state and ``input_error``, so the ingress latches it in the same
clock. While ``full`` is high the ingress must not accept a start of frame.

Every line carries its frame's tag through the line buffer, and every later
unit reads ``ctx[tag]`` when it starts work on that frame. The writer raises
``retire`` with the tag once the frame's last beat has left and every write
of the frame has its response, which frees the entry.

The context holds the committed registers and the resolved addresses:
``ref_wr_base`` (buffer *R* at its commit base), ``ref_rd_base`` (the base at
which the previous frame with EN set wrote its buffer), and the write and
read slot addresses of DEC, SPEC and VEC, with the slot offset already added.
``tile_pitch_log2`` is ceil(log2(WIDTH/16)), so the tile row pitch is
512 << ``tile_pitch_log2`` bytes.

Line buffer ports
-----------------

The line buffer is a ring of ``LB_LINES`` (80) line slots stored in
``LB_BANKS`` (20) banks. Each bank is one single-port RAM of
``MAX_LINE_WIDTH``/16 words of 16 pixels (384 bits, a pixel packed as in the
stream), so a word is four stream beats. A bank holds one line of a frame
wider than ``MAX_LINE_WIDTH``/2, two lines of a frame up to half that width
and four lines of a frame up to a quarter of it, so the buffer holds 20, 40
or 80 lines of a frame.

The ingress writes through ``tsh_lb_wr_if``. It presents words of one line in
column order, with ``meta`` (tag, line number, and ``eof`` when the line is
line HEIGHT − 1) on every word and ``last`` on the line's last word. The line
buffer picks the slot. ``ready`` is low while the buffer holds as many lines
as the layout of the frame allows, or while a line of a frame of another
layout waits for the buffer to empty, and a word is written in the clock of
``valid`` and ``ready``. At ``last`` the slot's ``meta`` is recorded and ``written`` (the
count of completed lines, modulo 2^16) increments. ``mark_eof`` sets ``eof``
in the meta of the most recently completed line, for a frame ended early. It
is never raised in the clock of a ``last``.

Line *n* of the unbounded line count lives in slot *n* mod 80. The 16-bit
counts wrap at a value that is not a multiple of 80, so every client keeps
its own wrapping slot counter beside its line count. Readers and the filter
use ``tsh_lb_port_if``: a request (``req_slot``, ``req_col``, and for a write
``req_write`` and ``req_wdata``) is taken in the clock of ``req_valid`` and
``req_ready``, and read data returns on ``rsp_valid`` exactly
``LB_READ_LATENCY`` (2) clocks later, in request order. A write returns no
response, and only the filter port writes. ``req_ready`` depends on the other
ports' requests in the same clock, so a client must not make ``req_valid``
depend on ``req_ready``. The ingress write
always wins its bank, then the writer's raster port, then the other ports in
round-robin order. A port may only touch lines that have been written and not
released.

``tsh_lb_status_if`` carries the counts. ``written`` and ``released`` come
from the line buffer. ``processed`` comes from the filter and counts the lines
whose pixels are final, in whole block rows (and up to the end of a frame
ended early). ``processed_cols``, also from the filter, counts the blocks of
the block row starting at ``processed`` that have retired, in column order,
and is zero whenever ``processed`` moves. Word *bx* of every line of that row
is final once ``processed_cols`` is above *bx*. The writer's raster port
reads no line at or beyond ``processed``, and its tile port reads beyond it
only in such final words.
``release_line`` from the writer frees the oldest line.

Writer duties
-------------

The writer emits every line below ``processed`` on ``m_axis`` in order, with
``tuser`` on the first beat of line 0 and ``tlast`` on the last beat of each
line. For frames with EN set it reads every complete block row again through
its tile port, in tile order and once for each plane, and writes each tile's luma and chroma
as two six-beat bursts. It takes one record per block from
``tsh_record_if`` for every block row of a frame with EN set and writes the
records of each complete block row to VEC. It releases a line once the line
has been emitted and, where its block row is tiled, read for the tiles.

Decimation and windows
----------------------

The ingress decimates on the fly. For the first line of each group of four
it writes the horizontal sum of every beat's four luma samples into an
accumulator row, adds the next two lines' sums, and on the fourth line
emits the finished 16-bit sample instead of storing it. Sixteen samples make
a 32-byte beat, and each window's 64-byte decimated row is one two-beat
burst. When the last decimated row of a window row has been written and
every write of it has its response, ``tsh_window_if`` pulses ``row_ready``.

Memory arbiter
--------------

Each memory client has its own ``tsh_axi_rd_if`` or ``tsh_axi_wr_if``.

.. list-table::
   :header-rows: 1

   * - Client
     - Direction
     - Class
   * - Cache fills
     - read
     - pixel
   * - Previous vectors (matcher)
     - read
     - pixel
   * - Previous spectra (correlation)
     - read
     - other
   * - Decimated luma (correlation)
     - read
     - other
   * - Reference tiles (writer)
     - write
     - pixel
   * - Vector field (writer)
     - write
     - pixel
   * - Decimated luma (ingress)
     - write
     - other
   * - Spectra (correlation)
     - write
     - other

A read client presents ``ar_addr``, ``ar_len`` and its own ``ar_tag``. The
arbiter gives the read a free ID from the pool, records the client and tag
under it, and returns every beat with ``r_tag``. IDs free at the last beat.
Pixel-class reads may hold at most ``MAX_OUTSTANDING_READS`` − 2 IDs, so two are
always left for the other class. Within the pixel class grants alternate, and
a waiting request of the other class is granted after at most
``ARB_WAIT_LIMIT`` (4) pixel grants. Clients accept R beats and B responses
without backpressure.

A write client presents its address and length and then its data. The
arbiter passes one burst at a time to the port, address first and every data
beat of that burst before the next burst's, with the same priority and wait
limit as the reads. All writes use ID 0, and an order queue routes each B
response to the client whose burst it answers.

Block pipeline
--------------

Every block of every frame that reaches the line buffer passes once, in
raster order, through the matcher, the MC fetch and the filter, including
the blocks of frames with EN clear, of restarted frames and of the partial
last block row of a short frame. Block numbers (``block_seq_t``, eight bits)
count every block in that order and wrap. Frames whose blocks need no
search travel as PASS jobs, which cost the units a clock or two each.

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Carries
   * - ``tsh_cache_pin_if`` (two)
     - matcher to the luma and the chroma group of the cache
     - A region lookup (*x*, *y*, width, height in pixels, clamped by the
       cache) for block ``seq``. ``ready`` completes it once every line of
       the region is valid or pending and pinned for the block. Luma lookups
       are the prefetched footprint, chroma lookups are made at the decision.
       Each group sees its lookups in block order.
   * - ``tsh_cache_read_if`` (three)
     - search engine and MC fetch (luma), MC fetch (chroma), to the cache
     - A 20 × 5 region at (*x*, *y*), which may lie partly or wholly outside
       the frame. The response holds sample (*c*, *r*) of the region in bits
       12 × (20\ *r* + *c*) upwards, clamped as the interface specification
       defines (parity kept in chroma), and ``rsp_error`` when a line it
       touches is errored. Responses come in request order, at least one
       clock later, and cannot be held off. A read may only touch lines
       looked up for its block.
   * - ``tsh_rotate_if``
     - matcher and MC fetch to the cache
     - ``request`` with the tag of the frame about to read the reference and
       ``first_seq``, its first block number, held until ``done`` pulses.
       It is raised only once every lookup of the older blocks has
       completed, because a lookup left waiting would keep ``oldest`` from
       ever reaching ``first_seq``.
       The cache waits until ``oldest`` reaches ``first_seq`` and no fill is
       outstanding, invalidates every line and serves the new frame.
       ``oldest`` is the number of the oldest block whose reads are not yet
       complete, driven by the MC fetch.
   * - ``tsh_search_if``
     - matcher to the search engine
     - A block's clamped, merged candidates (``req_keep`` marks the kept
       entries in list order), predictor, LAMBDA and current luma (pixel
       (*i*, *j*) in bits 12 × (16\ *j* + *i*) upwards). The result returns in
       request order with the final vector, its cost and SAD, the SAD at
       the reference vector of the half-pel confidence (``rsp_reference``),
       the largest SAD of its integer steps (``rsp_step_sad``), the zero SAD
       and whether any read returned an error.
   * - ``tsh_job_if`` (two)
     - matcher to MC fetch, MC fetch to filter
     - One job per block, with its mode, its block record, the number of
       lines of its block row (``lines``, below 8 only in a partial row),
       ``last_row`` when no line of the frame follows the block row,
       ``row_end`` and ``frame_end`` on the last block of a row and of the
       frame, ``reads`` when the MC fetch must read, and the vector and
       usability of the block above and the block on the left for the
       seams. The MC fetch passes every job on in order, turning it into a
       PASS job with a zero record and ERROR set when one of its reads
       returned an error. The matcher watches the second interface to learn
       every block's final vector and mode.
   * - ``tsh_pred_if``
     - MC fetch to filter
     - For every FILTER or FALLBACK job, rows 0 to 8 of *M* (17 pixels each,
       pixel *i* in bits 24\ *i* upwards packed as on the stream), and for a
       FALLBACK job then rows 0 to 8 of *Z* with ``zero`` set. ``last`` marks
       the block's final row.
   * - ``tsh_record_if``
     - filter to writer
     - The final record of every block of a frame with EN set, in order.

The filter starts a block row once line 8\ *m* + 8 is in the line buffer or
the frame is known to end after line 8\ *m* + 7, writes each filtered block
back in place, and raises ``processed`` by the block row's lines after its
last block.

Pipeline timing
---------------

At the 1080p480 raster a line lasts 592.6 clocks and a block row of eight
lines 4,741 clocks, so each of the 120 blocks of a 1920-pixel row gets 39.5
clocks while lines arrive. The vertical blanking of 45 lines raises the
average to the 41 clocks of the requirements, but the 20 lines that the line
buffer holds of such a frame cannot hold the lag that a slower unit would
build up over a frame. The matcher, the
MC fetch and the filter must each sustain 39.5 clocks per block or less.

The line buffer sets the latency limit. Block row *m* becomes eligible at
time *E*, when line 8\ *m* + 7 has been written. With *C* lines held in the
layout of the frame (20 at 1920 pixels), line 8\ *m* + *C* needs the slot of
line 8\ *m*, and at 1920 pixels it asks for it about 7,200 clocks after *E*. Before
that the last block of row *m* must retire in the filter, and line 8\ *m*
must leave ``m_axis`` (480 clocks) and be tiled. Because the tile writer
follows ``processed_cols``, tiling adds only a few clocks after the row's
last block, and line 8\ *m* is released about 490 clocks after the row is
processed.

The table gives the events of a searched block row in steady state and of
the first block row of a searched frame, in clocks after *E*, as the
testbench's performance monitor reports them for the test ``throughput``
(``make test``, which runs it with ``+PERF``). Row 0 waits for the rotation
and then misses in the cleared cache, which is why it is the tightest row of
a frame.

.. list-table::
   :header-rows: 1

   * - Event
     - Row 2 onwards
     - Row 0
   * - First job leaves the matcher
     - 250
     - 424
   * - First job reaches the filter
     - 430
     - 608
   * - First filter write-back and first tile read
     - 625 and 656
     - 640 and 671
   * - Last job leaves the matcher
     - 4,027
     - 5,332
   * - Row processed
     - 4,463
     - 5,573
   * - Last tile read
     - 4,480
     - 5,590
   * - Line 8\ *m* released
     - 4,951
     - 6,061
   * - Line 8\ *m* + 20 asks for its slot
     - 7,228
     - 7,228
   * - Slack
     - 2,277
     - 1,167

.. list-table::
   :header-rows: 1

   * - Stage
     - Clocks per block, row 2 onwards
     - Clocks per block, row 0
   * - Matcher (jobs out)
     - 31.7
     - 41.2
   * - MC fetch (jobs in)
     - 32.2
     - 41.2
   * - Filter (jobs in)
     - 32.9
     - 40.9

Narrow frames have few blocks per row, so the latency from *E* to the first
job and the work at the start of every row weigh more. On the 128-pixel
frames of the test ``truncated_long`` (39.5 clocks a line, 316 clocks a block
row, ``make test``, which runs it with ``+PERF``), the rows of its last
searched frame are processed between 910 and 3,575 clocks after *E*. The
matcher waits for the search engine and averages 56.3 clocks per block, so a
row of eight blocks takes about 490 clocks against the 316 clocks of its
input, and the lag grows by about 180 clocks a row. The QUARTER layout holds
80 lines of such a frame, and the 128-line frame holds at most 65 of them
without holding the input off. At the same rate a second searched frame of
that size directly after it would fill the buffer within a few block rows.
No test runs such a sequence.

Pass rows, as in a restarted frame, take 5 clocks per block in every stage
and are processed 623 clocks after *E*. The tile writer then needs about
1,930 clocks of its own for the row's 120 tiles.
