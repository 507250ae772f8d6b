Correlation and peak unit
=========================

The correlation unit (``tsh_corr``) turns the decimated luma of every frame
with EN set into window spectra and, for frames that are not restarted, into
the four phase-plane peaks of every window. It reads each window from DEC,
feeds it to the FFT engine (see the FFT engine document), normalizes the
forward spectrum, writes it to the frame's SPEC slot, multiplies it by the
conjugate of the previous frame's spectrum and returns the product to the
engine for the inverse transform. The phase plane that comes back is searched
for local maxima, the best four are refined by a parabolic fit, and the
results go into a peak table that the matcher reads through
``tsh_peak_if``. The arithmetic of every step is specified in the section
"Correlation peaks" of the interface specification.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tsh_corr``
     - Staging words, error queues and marks, engine channel split, events
   * - ``tsh_corr_sched``
     - Window-row events, frame fields, one job per window for every stage
   * - ``tsh_corr_dec``
     - DEC reads and the window samples towards the engine
   * - ``tsh_corr_spec``
     - Previous-spectrum reads and the spectrum write-out
   * - ``tsh_corr_product``
     - Unit magnitude, cross-power and the low-frequency clear
   * - ``tsh_corr_norm``
     - Reciprocal square root from a 96-entry seed table and one Newton step
   * - ``tsh_corr_peaks``
     - Row store, 3 × 3 local maximum test and the ranking of four peaks
   * - ``tsh_corr_fit``
     - Parabolic fit, range gate, heights and the zero test
   * - ``tsh_corr_divider``
     - Serial restoring divider, one quotient bit per clock
   * - ``tsh_corr_table``
     - Double-banked peak table and the ``tsh_peak_if`` responses
   * - ``tsh_corr_pkg``, ``tsh_corr_tables_pkg``
     - Job and candidate types, and the generated seed table

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction or interface
     - Meaning
   * - ``MAX_LINE_WIDTH``
     - parameter
     - Sizes the peak table and the error marks to floor(``MAX_LINE_WIDTH``/128)
       window columns and 32 window rows
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``window``
     - ``tsh_window_if.correlation``
     - Window-row events and short-frame ends from the ingress, and
       ``retire`` back to it when an event leaves the queue
   * - ``ctx``
     - ``tsh_ctx_if.unit``
     - Frame contexts, read when an event arrives
   * - ``fft``
     - ``tsh_fft_if.client``
     - The FFT engine
   * - ``dec_rd``, ``spec_rd``
     - ``tsh_axi_rd_if.client``
     - DEC and SPEC reads, class other
   * - ``spec_wr``
     - ``tsh_axi_wr_if.client``
     - SPEC writes, class other
   * - ``peaks``
     - ``tsh_peak_if.table_side``
     - Peak table towards the matcher
   * - ``events``
     - out, ``events_t``
     - ``aux_read_error`` for every DEC or SPEC read beat other than OKAY
       and ``write_error`` for every SPEC write response other than OKAY,
       each a one-clock pulse. Every other field is 0.

Window jobs
-----------

An event enters a six-entry queue together with the fields of its frame
context (RESTART, PEAK_FRAC and the DEC, SPEC read and SPEC write bases),
because the context may retire before the frame's last window is done. The
scheduler turns a window-row event into one job per window, left to right,
one per clock, and pushes each job into the queue of every stage at once.
A job carries the tag, the window row and column, whether the window is
correlated (the frame is not restarted), the table bank and the error-mark
parity of its frame. Bank and parity flip with every new tag. A
``frame_end`` event only takes part in that change of frame.

An event leaves the queue when the last job of its row is dispatched. A
``frame_end`` event leaves in the clock in which it reaches the head when its
frame already has a dispatched job, and otherwise at the change of frame
described below. Events are retired in the order in which they arrived, at
most one a clock, and ``window.retire`` pulses once for each: a row event
once the DEC reads of its last window have ended, a ``frame_end`` event once
it has left the queue, and neither before every earlier event has retired.
The ingress counts the events it has started and not yet seen retire, and
holds its input off before the queue can fill (see the section "Correlation
hold-off" of the ingress document). The queue therefore never holds more
than four events, and no event is ever overwritten.

Bank and parity flip once for every frame that the scheduler starts, at its
first job or at the ``frame_end`` event of a frame without a window, whatever
the tag. A job is in flight from its dispatch until its fit has written the
table. The change of frame waits until all of the following hold:

* No job of the frame two back is in flight. That frame used the same bank,
  and the claim would drop its late table writes.
* If the frame before had exactly one job, that job is no longer in flight.
  The new frame's DEC reads set the marks of the parity that the fit of that
  job still has to read.
* The write-out queue is empty and every SPEC write has its response. The
  new frame's SPEC loads read the spectra of the frame before, and AXI does
  not order a read after a write without its response.

The write-out of a window ends soon after its product, while the engine still
has both inverse passes of that window to run, so the last condition delays
the first DEC reads of a frame by little. The first two only bind after a
frame of at most one window, whose successor then waits for the whole
latency of that window. Frames of one window therefore run below the engine
rate. At the 1080p480 raster the last window of a frame is done about 100
lines before the next frame's first row event, and no condition binds.

.. list-table::
   :header-rows: 1

   * - Stage
     - Job queue
     - Starts
     - Ends
   * - DEC reads
     - 2
     - at once
     - after the window's 1,024th sample is taken by the engine
   * - SPEC load
     - 2
     - when the write-out of the window before has freed the staging words
     - when its eight bursts have landed, or at once for a restarted frame
   * - Product
     - 2
     - when its load has ended and the engine sends the spectrum
     - with the staging write of the 1,024th point
   * - Write-out
     - 2
     - when its product has ended
     - with the last data beat
   * - Fit
     - 3
     - when the peak search of the window is complete
     - with the table write

Every stage handles its jobs in order, and no stage waits on a later job,
so the queues cannot deadlock. Each window's DEC and SPEC read errors travel
to the fit in two one-bit queues of four entries.

DEC reads
---------

A window is 2,048 contiguous bytes, read as eight bursts of eight beats at
the window's address. Two bursts may be outstanding, one in each slot of a
16-beat landing buffer, and the slot number is the read's ``ar_tag``, so the
beats of the two bursts may interleave. The buffer word read last stays on
the RAM output while its 16 samples go to ``fft.sample`` one per clock, and
the next word is read in the clock of its last sample. A slot is freed when
its last word is read. The bursts of the next window start once the last
sample of the current one has gone to the engine.

The engine takes a sample only where its inverse row pass has already read
the buffer, so the DEC reads of a window run during the inverse row pass of
the window before and mostly wait in the landing buffer.

Spectrum, product and staging
-----------------------------

The staging store holds one window spectrum as 128 words of 256 bits, word
*b* being SPEC beat *b* (eight points of one spectrum row *v*). The store is
used in turn by three stages:

#. The SPEC load writes the previous frame's spectrum beat by beat, at the
   word given by the burst and the beat count of its slot. Two bursts of 16
   beats may be outstanding, and a burst is issued only when the write-out
   of the window before has read every word it will overwrite.
#. The product reads the word of each spectrum point, takes the previous
   point from its lane, and writes the word back with the new point in that
   lane. The same word comes back 32 points later, long after the write.
#. The write-out reads the words in order into a two-entry queue and writes
   them as eight bursts of 16 beats, each address accepted before its data.
   Responses are matched to windows through an eight-entry queue, which also
   limits the bursts without a response.

The spectrum points arrive from the engine in column order, so the store
also converts them to the row order of SPEC. The product stage is a
pipeline that stops as a whole when the engine holds the product off:

.. list-table::
   :header-rows: 1

   * - Stages
     - Work
   * - 1 to 2
     - *a*\ ² and *b*\ ², then *q*
   * - 3 to 4
     - even exponent 2\ *k* of *q*, then the mantissa *M*
   * - 5 to 11
     - seed, seed squared, rounding, *M* times the square, Newton factor,
       product, rounding to R\ :sub:`1`
   * - 12 to 13
     - *a* and *b* times R\ :sub:`1`, then rounding to 14 fraction bits
   * - 14
     - staging read, previous point, staging write
   * - 15
     - four cross products
   * - 16
     - G rounded, limited and cleared at the nine lowest points and for
       restarted frames, in the output register towards ``fft.product``

Multiplies and the adds that use them always sit in different stages.

Peak search
-----------

Phase-plane points arrive row by row, with *x* bit-reversed inside each row.
They are kept in six row stores of 32 points: rows 0 and 1 in their own
stores for the tests that wrap around, the other rows in four rotating
stores. Row *r* is tested once row *r* + 1 is complete, and rows 31 and 0 at
the end. A test slides a 3 × 3 window along the row, one point per clock
after two clocks of preload, and an accepted local maximum is inserted into
the sorted list of four in the next clock, together with its four
neighbours for the fit. The point (0, 0) is kept for the zero test. A row
store is written again only when the rows that need it have been tested, so
a fast phase plane is held off with ``out_ready`` rather than lost. The
three rows of the window always read the same column, so each store is read
once per clock and the window rows choose among the six values. A window
is tested in about 34 clocks per row, well inside the time the engine takes
to produce the next window.

Fit and table
-------------

The fit takes the four candidates, in order, through two divisions each,
one for *x* and one for *y*, on a serial divider that gives a quotient bit
per clock. It then applies the range gate, computes the heights, compacts
the kept peaks to the front and forms the zero test. A window takes about 45
clocks. A DEC or SPEC read error of the window, a mark on the previous
frame's spectrum of the window, or a restarted frame leaves the entry with no
peak and the fallback admitted.

The error marks hold one bit per window for each frame parity. A DEC read
error sets the mark of the window in its frame's parity when its DEC reads
end, and a clean window clears it. A SPEC write error sets it as well. The
next frame reads the other parity's mark at its fit.

The peak table has two banks of 32 × floor(``MAX_LINE_WIDTH``/128) entries of
128 bits: the admit bit, the number of valid peaks and four peaks of a
16-bit height, an 8-bit horizontal and a 7-bit vertical component. A frame
claims the bank its predecessor did not use when its first job is
dispatched, which empties the bank and gives it the frame's tag. Entries are
written in window order, so a bank only records the last window written.

A request with ``req_tag`` *t* is answered from the bank whose tag is *t* − 1.
``rsp_valid`` follows ``req_valid`` by exactly one clock, and requests may
come in every clock. ``rsp_ready`` is high when that bank holds the window,
that is, when its last written window is at or after the requested one in
window order. With ``rsp_ready`` low no peak is valid and
``rsp_zero_admit`` is high.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A request for a window in the clock its entry is written
     - Not ready. The next request sees the entry.
   * - Frame *N* + 1 sends no event (EN clear), and frame *N* + 2 follows
       frame *N*
     - Frame *N* + 2 takes the bank and parity that frame *N* did not use,
       and its first job waits for no job of frame *N*
   * - The ``frame_end`` event of frame *N* + 2, which has no window, while
       the matcher of frame *N* + 1 still asks for the peaks of frame *N*
     - The bank is emptied for frame *N* + 2 at its change of frame, and the
       later requests of frame *N* + 1 find their windows not ready
   * - The ``frame_end`` event of a frame that has a dispatched job reaches
       the head
     - It leaves the queue and retires in that clock, or as soon as the
       events before it have retired
   * - The SPEC load of window *w* of a frame while the write of window *w*
       of the frame before waits for its response
     - Cannot occur. The frame's first job waits for every SPEC write
       response of the frames before.
   * - A SPEC write error arrives for a window whose mark was just cleared
     - The mark is set, because the clear of a window always precedes its
       write-out

Throughput
----------

A window occupies the engine for 4,387 to 4,472 clocks, so a window row of 15
windows takes about 66,000 clocks against the 75,900 clocks of 128 lines at
the 1080p480 raster. The DEC and SPEC reads of a window need two IDs each at
most, and with the two IDs reserved for the other class they are spread over
more of the window time without slowing the engine much.

The engine's rate does not depend on the frame width. A window column covers
128 pixels, so at the 1080p480 ratio of line time to width (592.6 clocks for
1,920 pixels) a window row brings 128 × 592.6 / 15 = 5,057 clocks of input
for each window. The engine takes 4,387 to 4,472 clocks a window when windows
follow each other, which is 80.5% of the 1080p480 frame (``make test``, test
``fft_busy``). A restarted frame costs the same, because its product is
cleared rather than skipped. An input without blanking is faster than the
engine. A 1920 × 1080 frame at one beat a clock lasts 518,400 clocks against
526,440 to 536,640 clocks of windows, and a 1920 × 256 frame lasts 122,880
clocks against 131,610 to 134,160. The backlog then grows with every frame
until the ingress holds the input off, and from then on the input runs at
the rate of the engine.

The unit keeps working after the frame has left the block. A window row
event arrives once the DEC writes of the row have their responses, which for
the last row of a frame is about when its last line is received, and the
spectrum of each window is written only after the two forward passes and the
product. Between the last DEC read beat of a window and the first SPEC write
of that window the unit makes no memory access for about 3,400 clocks when no
other window is queued (3,360 clocks were seen for a 128 × 128 restarted
frame in the top-level testbench). The last window of a row of *n* windows
writes its spectrum about 4,400 × *n* clocks after the row event. A check
that waits for a quiet memory port before it reads the SPEC slots must
therefore wait longer than one window time.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Store
     - Shape
     - Wrapper
   * - Staging words
     - 128 × 256
     - ``tsh_ram_1r1w``
   * - DEC landing buffer
     - 16 × 256 (flip-flops)
     - ``tsh_ram_1r1w``
   * - Peak table, ``MAX_LINE_WIDTH`` 1920
     - 960 × 128
     - ``tsh_ram_1r1w``

The row stores (six rows of 32 points of 20 bits), the error marks and the
queues are flip-flops.

Checker
-------

``tsh_corr_chk`` is bound to every ``tsh_corr`` by ``tsh_corr_binds``.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Window events
     - ``row_ready`` and ``frame_end`` never coincide, a window row has 1 to
       32 columns, the event queue is never pushed while full, at most one
       event retires a clock, and the events taken less those retired equal
       the events queued or waiting to retire
   * - Frame change
     - A claim and the first job of a frame come only with no job of the
       claimed bank in flight, with the write-out queue empty and no SPEC
       write without its response, and every table write is owned by its
       bank
   * - Reads and writes
     - Every DEC read, SPEC read and SPEC write lies inside the window of
       its job, with its burst length, and crosses no 4 KiB boundary
   * - Handshakes
     - A read or write address held off stays unchanged, and so does write
       data
   * - Peak table
     - ``rsp_valid`` comes exactly one clock after ``req_valid``,
       ``rsp_ready`` only for a window written into the answering bank since
       its claim, and two live banks never share a tag
   * - Staging words
     - Never read by two stages or written by two stages in one clock
   * - Window errors
     - A window's errors are queued before its fit takes them, and the
       queues never overflow
   * - Events
     - Only ``aux_read_error`` and ``write_error`` are driven
