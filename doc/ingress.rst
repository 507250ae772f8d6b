Ingress
=======

The ingress (``tsh_ingress``) receives the video input, makes every frame
into a frame of the format committed at its start, and writes its lines into
the pixel line buffer as 16-pixel words. For frames with EN set it also
decimates the luma by 4 in both directions and writes the decimated image to
the DEC slot of the frame. It contains three modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tsh_ingress_framer``
     - Frame and line length checks, frame start, line buffer words
   * - ``tsh_decimator``
     - 4 x 4 box sums, accumulator row, packing into 32-byte beats
   * - ``tsh_dec_writer``
     - Queues, AXI write client, response count and window-row events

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
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - Video input handshake
   * - ``s_axis_tdata``
     - in, 96 bits
     - Four pixels
   * - ``s_axis_tuser``, ``s_axis_tlast``
     - in
     - Start of frame, end of line
   * - ``ctx``
     - ``tsh_ctx_if.ingress``
     - Frame start towards control
   * - ``lb``
     - ``tsh_lb_wr_if.ingress``
     - Line words towards the line buffer
   * - ``dec_wr``
     - ``tsh_axi_wr_if.client``
     - Decimated luma writes towards the AXI arbiter
   * - ``window``
     - ``tsh_window_if.ingress``
     - Window-row events towards the correlation unit, and ``retire`` from
       it when an event has left its queue
   * - ``events``
     - out, ``events_t``
     - ``short_line``, ``long_line``, ``short_frame`` and ``long_frame``
       pulses. Every other field is 0.
   * - ``dec_write_error``
     - out
     - One-clock pulse for every decimated-luma write response other than
       OKAY
   * - ``input_active``
     - out
     - High while a frame is being received (STATUS.IN_FRAME)

``MAX_LINE_WIDTH`` sizes the beat counter and the accumulator row. The queue
depths of the DEC writer are fixed and do not depend on it.

Input handshake
---------------

The framer works directly on the beat at ``s_axis`` and looks at its
``tuser`` before it takes the beat. There is no register slice in front of
it, because the commit of a new frame must fall in the clock in which the
beat with ``tuser`` is accepted at the port. A beat with ``tuser`` that must
wait (for padding, a free context or a free word register) is held off with
``s_axis_tready`` low. ``s_axis_tready`` is therefore formed combinationally
from ``s_axis_tuser`` and registers of the ingress, the line buffer
(``lb.ready``), the DEC writer (room) and control (``ctx.full``). It does not
depend on ``s_axis_tvalid``, so while the input is idle it shows whether a
beat without ``tuser`` would be taken.

Framer
------

The framer keeps the beat count of the current line, the line number *y*,
and the frame fields latched at the start (EN, tag, WIDTH/4 − 1, HEIGHT − 1,
the window counts and ``dec_wr_base``). Beats of a line are counted from 0.
It emits at most one beat per clock.
An emitted beat is either the input beat or, while a short line is padded,
a copy of the last beat emitted. A beat is emitted only when the
word register can take it, which is the case unless a complete word waits for
``lb.ready``, and when the DEC queue has room.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Input beats
   * - IDLE
     - No frame. Entered at reset and when a frame ends early.
     - Dropped without an event until one with ``tuser``
   * - LINE
     - Receiving line *y*
     - Taken and emitted
   * - PAD
     - Completing a short line
     - Held. Copies of the last beat are emitted.
   * - TAIL
     - Line cut after beat WIDTH/4 − 1, dropping up to ``tlast``
     - Dropped
   * - DROP
     - Line HEIGHT − 1 is complete
     - Dropped until one with ``tuser``, LONG_FRAME on the first

A beat with ``tuser`` is accepted as a start of frame in IDLE, TAIL, DROP and
at a line boundary in LINE, when ``ctx.full`` is low and the beat can be
emitted. In that clock ``ctx.start`` is raised, the context on ``ctx.next``
and the tag on ``ctx.start_tag`` are latched, and the beat is emitted as beat
0 of line 0. Frames therefore follow each other without a bubble.
``ctx.input_error`` is high in that clock if the frame that ends had an input
event, or if it ends early (a start seen in LINE, or in TAIL before line
HEIGHT − 1 is complete). It is formed from registers only.

The length rules are those of the section "Frame format and length checks"
of the interface specification.

.. list-table::
   :header-rows: 1

   * - Input
     - Action
     - Event
   * - ``tlast`` on beat WIDTH/4 − 1
     - Line complete
     - none
   * - ``tlast`` on an earlier beat
     - PAD until beat WIDTH/4 − 1 is emitted
     - ``short_line``
   * - No ``tlast`` on beat WIDTH/4 − 1
     - Line complete, TAIL until ``tlast``
     - ``long_line``
   * - ``tuser`` on the input in the middle of a line
     - PAD, then the start is taken at the line boundary
     - ``short_line``
   * - ``tuser`` on the input at a line boundary before line HEIGHT − 1
     - The frame ends after its last received line
     - ``short_frame``
   * - A beat without ``tuser`` in DROP
     - Dropped
     - ``long_frame``, once per frame

Every event is a one-clock pulse in the clock after the beat or state that
caused it. ``input_active`` is high in LINE and PAD, and in TAIL before line
HEIGHT − 1 is complete. It rises in the clock after the start and falls in
the clock after the last beat of the frame's last line is emitted, or after
an early end is seen.

Line buffer words
-----------------

Emitted beats fill a 384-bit word register. Beat *b* of a word is written
into bits 96\ *b* + 95 to 96\ *b*, so pixel *i* of the beat is pixel 4\ *b* + *i*
of the word. The register also holds ``col`` (the word index in the line),
``last`` (the line's last word) and ``meta`` (tag, *y* and ``eof`` for
*y* = HEIGHT − 1), all taken from the beat that fills it. ``lb.valid`` rises
in the clock after the fourth beat and stays high until ``lb.ready``. In that
clock the first beat of the next word can already be emitted, so words
follow every four clocks at full rate.

When a frame ends early, ``lb.mark_eof`` is raised for one clock once the
frame's last word has been accepted. It is held back while a word with
``last`` waits in the register, so it never coincides with ``lb.last``.

.. list-table::
   :header-rows: 1

   * - Step
     - Clock
   * - Beat accepted on ``s_axis`` and emitted
     - 0
   * - Word with this beat as its fourth presented on ``lb``
     - 1

Decimation
----------

The decimator sees every emitted beat of a frame with EN set, whether the
frame is restarted, bypassed or filtered. Beat *b* of line *y* covers the
four pixels of decimated column *dx* = *b*, and the four beats of a word
make one accumulator entry of four 16-bit lanes. The pipeline has three
registered stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Input
     - Luma of the four pixels, beat index and *y*. The window checks and
       the horizontal sum of four 12-bit samples (14 bits) are formed from
       this register. The accumulator entry of the word is read at its first
       beat.
   * - Sum
     - The horizontal sum is added into its lane. Lines with *y* mod 4 = 0
       start from zero, the other lines from the entry read.
   * - Accumulate
     - At the fourth beat the entry is written back on lines with *y* mod 4
       of 0 to 2. On lines with *y* mod 4 = 3 the four lanes are the finished
       samples and go to the packer.

A sample is the sum of 16 samples of 12 bits, at most 65,520, so it fits its
16 bits without saturation. The accumulator is one ``tsh_ram_1r1w`` of
``MAX_LINE_WIDTH``/16 words of 64 bits (120 words at the default width). A
word is read at its first beat and written three clocks after its fourth, so
a read and a write of the same entry are always a line apart. Words outside
whole windows (*dx* of 32 × floor(WIDTH/128) and above, or *y* of
128 × floor(HEIGHT/128) and above) use no RAM cycle and produce no sample.

The packer collects four words, 16 samples, into a 256-bit beat with sample
*k* in bits 16\ *k* + 15 to 16\ *k*. The second beat of a window's decimated
row completes a burst, and its address is formed as::

   dec_wr_base + wy * 65536 + wx * 2048 + (dy % 32) * 64

where *wx* and *wy* are the window column and row and *dy* is *y*/4. The
base, the tag and the window count are taken over from the framer when the
first beat of a frame reaches the accumulate stage, because the framer
already holds the next frame's context while the last words of a frame
drain.

A short frame emits only whole lines, so every burst it starts is complete.
Samples of a line group that the frame did not finish are never written.

Decimated luma writes
---------------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Depth
     - Entry
   * - Samples
     - 128 beats in a ``tsh_ram_1r1w``, then a stage of 3
     - 256-bit data beat
   * - Bursts
     - 68
     - Address, tag, window row, window count, last-row and row-final flags,
       or the end of a short frame
   * - Row events
     - 2
     - Response count to wait for, tag, window row, window count, last row,
       frame-end flag

The address of a burst enters its queue in the clock in which its second
data beat enters the sample queue, so a burst is never offered before all of
its data is present. ``aw_valid`` is raised for the burst at the head with
``aw_len`` 1. It waits while 32 writes are without a response, and a burst
that ends a window row also waits while the row-event queue is full. Data
beats follow only for bursts whose address has been accepted, with ``w_last``
on the second beat and every strobe set. Bursts leave in the order of the
decimated rows, window by window from left to right.

Write responses arrive in order because every write uses ID 0. The writer
counts accepted addresses and responses with wrapping six-bit counters. When
the burst that ends a window row (decimated row 31 of the window row, last
window column) is accepted, an event is queued with the address count after
it. When the response count reaches that number, every burst of the window
row has its response, and ``window.row_ready`` pulses in the next clock with
the tag, the window row, the number of window columns and ``last_row``
(window row floor(HEIGHT/128) − 1). ``window.columns`` has six bits and
holds floor(WIDTH/128), from 1 to 32. A response other than OKAY pulses
``dec_write_error`` in the next clock and still counts, so the row event is
not lost.

A frame with EN set that ends early (see Framer) is closed by a
``window.frame_end`` pulse with its tag, after the ``row_ready`` pulses of
all its window rows. The framer raises the end in the clock after the start
of frame that ends it. The writer delays it by two more clocks, past the
decimator's stages, so that it enters the burst queue behind the frame's
last burst, and at the head of that queue it moves to the event queue
without a write of its own. It pulses once every write queued before it has
its response. In that clock ``row_ready`` is low and only ``tag`` is
meaningful. A frame that ends with line HEIGHT − 1 gets no
``frame_end``, because its last window row carries ``last_row``. A short
frame that ends after line 128 × floor(HEIGHT/128) − 1 gets both.

Data beats are written into the sample RAM as they arrive. The stage is a
three-entry flip-flop queue whose head drives ``w_data``. A RAM read is
started while the RAM holds a beat and the stage, counting the read in
flight, has a free entry. The decision uses registered counts only, so
``w_ready`` does not reach the RAM enable, and the stage still passes one
beat per clock. The burst queue holds one entry for every two sample beats
and one frame end for each frame context, so it cannot fill before the
sample queue does.

Room is registered and falls once more than 126 beats are queued (RAM, read
in flight and stage), or while the correlation is owed three events (see
Correlation hold-off). The margin of two covers the beat that can still leave
the decimator after the framer sees room fall. While room is low the framer
emits no beat. No sample is dropped, and the hold-off lowers
``s_axis_tready`` like any other stall.

At full rate the queue fills by two beats every 32 clocks on the fourth line
of each line group and takes nothing on the other three lines, 30 beats per
group at a width of 1920. At the 1080p480 raster a group lasts 2,370.4
clocks, so the 127th beat after the first beat of a group arrives 9,577
clocks after it. A write stall (AWREADY or WREADY low at the port) is
absorbed by the queue as long as its writes start to drain before that
beat. After the stall the arbiter serves up to four pixel-path bursts before
each decimated luma burst, so the queue alone absorbs a stall of somewhat
less than 9,577 clocks, about 16 line times.

The block as a whole absorbs less, because the reference tiles of a block row
are written from the line buffer and its lines are held while the tile
writes wait. At the 1080p480 raster the block absorbs a write stall of 4,480
clocks (7.5 line times) without holding off the input, measured with the
stall beginning at the first decimated beat of line 515 of a restarted frame
(``make test``, test ``write_stall``). That edge was measured before the tile
writer read each block column as soon as it is final, and a stall of 4,520
clocks is now absorbed as well. A longer stall holds the input off until
the line buffer has a free slot again. The queue held at most 90 beats
in the stalls measured, up to 9,560 clocks long, so room stayed high.

Correlation hold-off
--------------------

The correlation unit takes window events without a handshake, into a queue
of six entries, and reads the DEC slot of a window row only after its event.
The DEC writer therefore counts the events it owes the correlation, the
window rows for each of the two DEC slots and the frame ends on their own. A
slot bit is kept for every context tag, taken at the start of each frame from
a parity that inverts at every start with EN set, as the slot parity of
control does. A count goes up when a burst that ends a window row, or the end
of a short frame, enters the burst queue, and down with every
``window.retire`` pulse. Retires come in the order of the events, so the kind
and slot of each are taken from a small queue filled as the events start.
Bursts and frame ends that wait in the burst queue, writes without a
response, the row-event queue and the ``window`` pulse itself are all inside
the counts. Two rules hold the input off:

* Room is low in every clock in which three or more events are owed in
  all. While room is low the framer emits nothing, so the
  hold-off stops padding and the start of a frame as well as the input.
* A start of frame is held while the slot that the next frame with EN set
  will write still owes a window row. Such a row belongs to the frame before
  the previous one, and the correlation has not read it yet. A frame end has
  no DEC data and never holds a start.

Both registers are loaded from the next values of the counts, so they follow
the counts without a clock of delay, and ``s_axis_tready`` still comes from
registers only. Frames with EN clear are held too.

An event decided by a beat enters the burst queue exactly three clocks after
that beat (the decimator's three stages, or the framer's end register and the
writer's two delay clocks). Once the framer stops emitting, events can still
come from the last four beats emitted and from a start of frame that reaches
the port while the input is held, which ends the current frame at once. That
is at most two events: the window row ended by one of those beats and the end
of the frame, either the one the last start ended or the current one. Every
line has at least 32 beats and a frame ends only at a line boundary, and
window rows are 128 lines apart, so four beats cannot decide more. At most
two events are owed when the last beat is emitted, so at most four are ever
owed, and the correlation's queue of six is never full. The counts and the
bound do not depend on the number of window columns, so they hold for every
``MAX_LINE_WIDTH`` from 640 to 4096.

.. list-table::
   :header-rows: 1

   * - Input
     - Events owed at most
     - Held off
   * - 1080p480 raster, within a frame
     - 1
     - never
   * - 1080p480 raster, at the start of a frame
     - 1, a window row of the other slot
     - never
   * - 640-pixel frames at the 1080p480 ratio
     - 1
     - never
   * - A frame cut short at the raster timing
     - 2, its last row and its end
     - never
   * - Input faster than the engine (no blanking, any size)
     - 4
     - yes, until the oldest row event retires, and at a start until the
       slot is free

At the raster the DEC reads of a row's last window end at most 15 window
times (67,080 clocks) plus the write latency of the row after its last burst
enters the queue, while the next row's last burst comes 75,852 clocks later.
The last row of a frame (its last burst at line 1023) retires about 115 lines
later, and the next frame's first row follows 229 lines after it. The slot of
a new frame last owed an event in the frame before the previous one. At 640
pixels a row has five windows, which retire within about 23,400 clocks
against 25,284 clocks of input a row. A restarted frame has the same events
and costs the engine the same time. At any input rate the correlation stays
within four window rows and three windows of the input.

No queue depth alone is enough, because an input without blanking gains
8,000 to 18,200 clocks on the engine with every 1080-line frame for as long
as it runs. The hold-off is therefore the mechanism, and the queue depth only
has to cover its bound.

Checker
-------

``tsh_ingress_chk`` is bound to every ``tsh_ingress`` and
``tsh_ingress_queue_chk`` to every ``tsh_dec_writer``. The FIFO checker is
bound to the flip-flop queues as well.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Input stream
     - A beat held off by ``s_axis_tready`` stays unchanged
   * - Known controls
     - No control output is unknown after reset
   * - Frame start
     - ``ctx.start`` exactly in the clocks that accept a beat with ``tuser``
       at the port, never while ``ctx.full``, the committed format is in
       range and ``input_error`` is known
   * - Line words
     - A held word is stable, columns count from 0, ``last`` is on word
       WIDTH/16 − 1 exactly, ``meta`` is constant within a line, lines of a
       frame follow each other from line 0, line 0 carries the tag after the
       previous frame's, and ``eof`` marks line HEIGHT − 1
   * - End of frame
     - ``mark_eof`` is a single pulse, never with a valid ``last`` and never
       inside a line
   * - DEC bursts
     - Held addresses and data are stable, ``aw_len`` is 1, addresses are
       64-byte aligned and inside the frame's slot, data never runs ahead of
       its address, ``w_last`` is on every second beat and strobes are full
   * - Sample queue
     - Every beat leaves once and in order, the RAM is never written while
       full or read while empty, the count stays within 128 and room follows
       it
   * - Responses
     - The response count never passes the address count, and
       ``row_ready`` and ``dec_write_error`` follow a response
   * - Window events
     - Every ``row_ready`` and ``frame_end`` is the next event of the
       checker's own order, which gets a window row when line
       128\ *r* + 127 of a frame with EN set is emitted up to the right edge
       of its last window and a frame end when such a frame ends early. A window row carries the frame's tag,
       row *r*, floor(WIDTH/128) columns and ``last_row`` for the last
       window row, and pulses only after the burst at its last decimated
       row and window column has its response. A frame end carries the tag
       of the frame that ended
   * - Owed events
     - The counts never pass four together and never go below zero, room is
       low whenever three or more events are owed, no beat is emitted then,
       and no start is taken while the slot of the next frame owes a window
       row
   * - Events
     - Only the four input events are driven, each for one clock
