Writer
======

The writer (``tsh_writer``) emits the final lines of the pixel line buffer on
``m_axis``, writes the frames with EN set to DDR as reference tiles, and
writes their vector fields. It frees each line once it has been emitted and
tiled, and it retires a frame context once the frame has left the output and
all writes of the frame have their responses. It contains six modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tsh_raster_out``
     - Raster reads, prefetch FIFO, beat selection and the output slice
   * - ``tsh_row_scan``
     - Block rows and frame end jobs from the line meta, job ring
   * - ``tsh_frame_scan``
     - Frame order and the last line of each frame, from the line meta
   * - ``tsh_tile_writer``
     - Tile reads, plane packing and the reference tile write client
   * - ``tsh_vec_writer``
     - Record collection and the vector field write client
   * - ``tsh_frame_retire``
     - Frame order, ``frame_done``, ``retire`` and ``output_active``

The top module holds the line release and the write error event. The job
type and the burst counters are in ``tsh_writer_pkg``.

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
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - Video output handshake
   * - ``m_axis_tdata``
     - out, 96 bits
     - Four pixels
   * - ``m_axis_tuser``, ``m_axis_tlast``
     - out
     - Start of frame and end of line
   * - ``ctx``
     - ``tsh_ctx_if.writer``
     - Committed contexts, ``retire`` and ``retire_tag``
   * - ``lb_status``
     - ``tsh_lb_status_if.writer``
     - Line counts, ``processed_cols``, line meta and ``release_line``
   * - ``raster``
     - ``tsh_lb_port_if.client``
     - Line buffer reads for the output stream
   * - ``tile``
     - ``tsh_lb_port_if.client``
     - Line buffer reads for the reference tiles
   * - ``records``
     - ``tsh_record_if.sink``
     - One block record per block of a frame with EN set
   * - ``tile_wr``
     - ``tsh_axi_wr_if.client``
     - Reference tile writes
   * - ``vec_wr``
     - ``tsh_axi_wr_if.client``
     - Vector field writes
   * - ``events``
     - out, ``events_t``
     - ``frame_done`` and ``write_error``, other fields zero
   * - ``output_active``
     - out
     - A frame is being emitted
   * - ``ref_done``, ``ref_done_tag``
     - out, 1 and 2 bits
     - Every reference tile write of a frame with EN set has its response

``MAX_LINE_WIDTH`` sizes the column counters. The FIFO depths and the job
ring do not depend on it.

Output stream
-------------

The raster reader follows the line count ``fetch_seq`` and a wrapping slot
counter. While ``fetch_seq`` is below ``processed`` it reads the meta of
that line and the width of its frame, and registers a line descriptor (slot,
last word WIDTH/16 − 1, and whether *y* is 0). A second register holds the
line being read. When the last word of a line is requested the next
descriptor moves up in the same clock, so consecutive lines and frames are
read without a gap.

A word is requested while fewer than two words are in the prefetch FIFO or in
flight. ``req_valid``, ``req_slot`` and ``req_col`` come from registers and
that count, and do not depend on ``req_ready``. The start-of-frame and
end-of-line flags of a request travel through a two-stage pipeline beside the
line buffer latency and are written into the FIFO with the response. The
head word leaves as four beats, beat *b* taken from bits 96\ *b* + 95 to
96\ *b*, into a ``tsh_skid`` slice that drives ``m_axis``. ``tuser`` is set on
beat 0 of word 0 of a line with *y* = 0 and ``tlast`` on beat 3 of the last
word. The slice holds a beat with stable data for as long as
``m_axis_tready`` is low, and its flags are gated with ``m_axis_tvalid``
because the slice data register has no reset.

With ``m_axis_tready`` high a word is popped once in four clocks and its
successor is requested in the next clock. That word arrives three clocks
later, one clock before it is needed, so the stream runs at one beat per
clock across line and frame boundaries. A line becomes visible on ``m_axis``
six clocks after ``processed`` passes it, if the output is idle.

The count ``emitted`` increments when a beat with ``tlast`` leaves ``m_axis``.
It drives the line release and the frame end.

Block rows and frame ends
-------------------------

The scanner walks each written line once, one line per clock, in the order
of the line count. It reads the line's meta and the EN bit of its frame. It
does not wait for ``processed``, so the vector writer can take records while
the line is still being processed. A line with *y* mod 8 = 0 opens a block
row. A line with *y* mod 8 = 7 closes it as complete, and a line with ``eof``
set closes it as incomplete unless *y* mod 8 = 7. One clock after a line with
``eof``, the scanner ends the frame.

A frame that the input ends early gets ``eof`` on its last line from
``mark_eof``, which can arrive after the scanner has passed that line. The
scanner keeps the slot of the newest line it has taken and watches the
``eof`` bit of that line's meta while the line's row is open. In its first
step with the bit set, the scanner closes the row as incomplete, and it ends
the frame in the step after. These are the same jobs as for a line that
carried ``eof`` when it was taken. The row must not wait for the next frame, because the line buffer
writes the first word of a frame in another layout only when it holds no
line, and the open row's lines are released only after the tile writer has
passed the row's job.

The frame end of a frame that the input ends early after a complete row
still waits for the next frame's line 0, since no row is open. So does every
frame whose mark arrives while the scanner is stalled by a full ring and
after line 0 of the next frame has been written. Line 0 then finds the frame
still open. The scanner closes an open row as incomplete, ends the frame,
and only then takes line 0. This works because ``mark_eof``
and the next frame's first line both come from the same start of frame at
the input. The complete rows of such a frame are tiled and released without
waiting for its frame end.

Each row and each frame end becomes a job in an eight-entry ring that the
tile writer and the vector writer read through separate pointers. A job holds
the tag, EN, the complete flag, the block row *y*/8 and the number of lines.
The scanner stalls while either reader is eight jobs behind. Its frame end
jobs give the writers the point at which each frame's burst targets are
taken, and they do not reach the retire tracker.

Frame order
-----------

The frame scanner (``tsh_frame_scan``) gives the retire tracker the order of
the frames and the last line of each. It follows the line count with its own
slot counter and takes every line in the clock after it is written. It
pushes into no queue and never stalls, so it is never more than one line
behind ``written`` and the job ring has no effect on ``frame_done``.

A taken line with *y* = 0 opens a frame and reports its tag. A frame is
closed, with its tag and the line count of its last line, in the clock after
its line with ``eof`` was taken, or in the clock in which line 0 of the next
frame is taken while the frame is still open. The second case is a frame
that the input ended early. The frame scanner does not watch for a late
``mark_eof``. The mark is never set in the clock in which its line is
written, so the frame scanner never sees it, and a frame ended early is
closed when the next frame's first line is written, as the interface
specification states in Shadow registers and commit.

Reference tiles
---------------

The tile writer handles jobs in order. A job that is a frame end records the
number of tile bursts issued so far as the frame's target. A row that is
incomplete, or belongs to a frame with EN clear, is passed over. A complete
row of a frame with EN set is tiled:

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - ``TILE_IDLE``
     - Latch the block row, WIDTH/16 − 1, ``tile_pitch_log2`` and
       ``ref_wr_base`` of the frame
   * - ``TILE_OFFSET``
     - Row offset *ty* << (9 + ``tile_pitch_log2``)
   * - ``TILE_BASE``
     - Tile address ``ref_wr_base`` + row offset
   * - ``TILE_WAIT``
     - Wait until ``processed`` has reached the row's first line
   * - ``TILE_READ``
     - For each tile column, read rows 0 to 7 for luma and then rows 0 to 7
       again for chroma, once the column is final

The tile writer follows the filter through the row instead of waiting for
the whole row. Tile column *bx* is final once the row is below ``processed``,
or once the row starts at ``processed`` and ``processed_cols`` is above *bx*,
because the filter writes block *bx* only into word *bx* of the row's lines
and retires blocks in order. Two registered flags hold whether the current
column and the next one are final. They can lag ``processed_cols`` by two
clocks, which only delays a read.

Each word is read once per plane, so a tile costs 16 reads. The reads keep
the line buffer at 16 words per tile and avoid a 1,536-bit chroma buffer. The
plane's samples (Y or C of the 16 pixels, sample *c* in bits 12\ *c* + 11 to
12\ *c*) enter a four-entry row FIFO. A read is issued only while fewer than
four rows are in the FIFO or in flight, so a response always finds room.

Four rows of 192 bits fill three beats. Row 0 of each half tile is held. Row
1 completes beat 0 with its low 64 bits and leaves 128 bits held. Row 2
completes beat 1 with its low 128 bits and leaves 64. Row 3 completes beat 2.
Sample *n* = 16\ *r* + *c* of the plane therefore lands in bits 12\ *n* + 11 to
12\ *n*, and rows 4 to 7 repeat the pattern in beats 3 to 5. The beat goes to
a ``w_data`` register with ``w_last`` on beat 5 and all strobes set.

The address of a plane is registered with the first read of that plane, as
the tile address plus 2048 for chroma, with ``aw_len`` 5. The first read of a
plane waits while the previous address has not been accepted. After the
chroma plane the tile address steps by 192, or to the next 4 KiB page after
the eighth tile column of a page. Note that the address of a
burst can be accepted before its data is read. The arbiter then waits for
the data, which depends only on line buffer reads through the tile port and
not on the progress of another unit.

At one read per clock a tile takes 16 clocks, against the 39.5 clocks of a
block at the 1080p480 raster, so the tile writer keeps up with the filter and
a searched row is tiled a few clocks after its last block retires. A pass
row, which the filter retires in about 600 clocks, is tiled at the tile
writer's own rate of at least 1,920 clocks for 120 tiles. The tile port loses
the clocks in which the ingress, the raster port or another shared port is
granted the same line buffer bank, and the clocks in which the write channel
holds its data off.
The row's lines are counted as tiled (``tile_free``) when the response to its
last read returns. Rows that are passed over advance ``tile_free`` through
the same two-stage pipeline, so it moves in line order.

Vector field
------------

The vector writer takes one record per block for each row job of a frame
with EN set, complete or not, and for no other job. ``records.ready`` is high
only while a row is collected and its beat register has room, so the
constant record that the top drives until the matcher is built is taken
only at that rate. Record *bx* goes into lane *bx* mod 8 of the beat register
as a ``vec_record_t`` word (MV, VALID, ERROR and CONFIDENCE, reserved bits
zero). A beat is complete after lane 7 or the row's last block.

The beats of a complete row go into a two-entry FIFO with their strobes, 4
bytes per filled lane. Beats of an incomplete row are dropped. Bursts are two
beats long, and one beat long at the end of a row with an odd beat count.
Their address, ``vec_wr_base`` + *by* × 1024 + 64 × burst, is raised only once
the last beat of the burst is in the FIFO. A burst that holds the write port
therefore does not wait for the matcher. A 1920-pixel row of 120 records makes
15 beats in eight bursts. The first beat of a burst can stand on ``w_valid``
before its address is accepted, and the arbiter takes it after the address.

Line release
------------

The top keeps a release count. It pulses ``lb_status.release_line``
for the oldest held line while that line is below both ``emitted`` and
``tile_free``, at most once per clock. Lines of rows that are not tiled are
released once emitted. ``tile_free`` does not pass the scanner, so no line is
released before its meta has been read.

Frame done and retire
---------------------

The retire tracker keeps the frames in the order the frame scanner opened
them and, per tag, the last line, the closed flag, the tile and vector burst
targets and whether each writer has passed the frame end.

.. list-table::
   :header-rows: 1

   * - Output
     - Condition
   * - ``events.frame_done``
     - The oldest frame not yet done is closed and its last line has left
       ``m_axis``. Pulsed in the clock after the last beat, or two clocks
       after the frame scanner closes the frame if that is later.
   * - ``ctx.retire``
     - The oldest done frame has its frame end passed by both writers, and
       the response count of each client has reached its target. Pulsed with
       ``ctx.retire_tag`` at least one clock after ``frame_done``.
   * - ``events.write_error``
     - A response other than OKAY on either client, in the clock after it
   * - ``output_active``
     - Frames started at the output (beats with ``tuser``) differ from
       frames done. It stays set after the last beat of a frame that the
       input ended early, until that frame's ``frame_done``.

A frame of full height is closed shortly after its last line is written,
long before that line is processed and read out, so its ``frame_done``
pulses in the clock after its last beat leaves ``m_axis``, whatever the
backlog of the tile and vector writers. A frame that the input ended early
is closed in the clock in which the frame scanner takes the next frame's
line 0, and its ``frame_done`` pulses no more than two clocks after that
take or in the clock after its last beat, whichever is later.

Only the context retire waits for the writers. It needs both frame end jobs
to have left the ring and every tile and vector burst of the frame to have
its response, so a slow write channel delays the retire, STATUS FRAMES and
the reuse of the context, and never ``frame_done``.

IRQ_STATUS FRAME_DONE, FRAME_OUT and ``irq`` are registered by control from
``events.frame_done`` and change together, two clocks after the last beat of
a frame of full height. STATUS OUT_FRAME clears one clock earlier, with
``events.frame_done``. CONFIDENCE, PEAK_LATE and HIST are published when a
frame's last job enters the filter, which is before its last line is
processed. At FRAME_DONE they therefore hold the values of the frame or of a
later one. They hold a later frame's values only when a frame that fits in
the line buffer follows and is filtered while the output holds off the last
line of the first.
STATUS FRAMES falls at the retire, and the ERROR WRITE bit of a frame's own
writes is set with their responses, so either can change after FRAME_DONE.

``ref_done`` pulses for one clock, with the frame's tag on ``ref_done_tag``,
once the tile writer has passed the frame end of a frame with EN set and the
tile response count has reached that frame's target. The candidate matcher
waits for it before the cache rotates to the new reference. The tracker
keeps its own pointer over the frame order for this, so frames are reported
in the order they opened, and a frame with EN clear moves the pointer
without a pulse. A frame is reported no later than its retire, because
retire needs the same tile condition, and the report does not wait for the
output or the vector field.

Writes use one ID, so responses on a client return in burst order, and the
writer only counts them. A frame with EN clear issues no bursts, so its
targets are met as soon as the frames before it have retired. A response
with an error still counts, because the data is not written again.

State
-----

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Reset
     - Meaning
   * - ``fetch_seq``, ``fetch_slot``
     - 16, 7
     - 0
     - Next line for the raster reader and its slot
   * - ``emitted``
     - 16
     - 0
     - Lines that have left ``m_axis``
   * - ``scan_seq``, ``scan_slot``
     - 16, 7
     - 0
     - Next line for the row scanner and its slot
   * - ``last_slot``
     - 7
     - 0
     - Slot of the newest line taken by the row scanner
   * - ``frame_seq``, ``frame_slot``
     - 16, 7
     - 0
     - Next line for the frame scanner and its slot
   * - ``start_seq``, ``start_slot``
     - 16, 7
     - 0
     - First line of the tile writer's current row and its slot
   * - ``tile_free``
     - 16
     - 0
     - Lines whose tile reads are done
   * - ``release_seq``
     - 16
     - 0
     - Lines released
   * - ``planned`` (tiles, vectors)
     - 16 each
     - 0
     - Bursts issued by each client
   * - ``response_count`` (tiles, vectors)
     - 16 each
     - 0
     - Responses received by each client
   * - ``open_ptr``, ``done_ptr``, ``retire_ptr``, ``ref_ptr``
     - 3 each
     - 0
     - Frame order pointers of the retire tracker

Line counts wrap at 2\ :sup:`16`. Every slot is kept by a counter of
``LB_SLOT_BITS`` (7) bits that wraps at ``LB_LINES`` (80) and is not derived
from a line count. Comparisons between line
counts take the difference and its sign bit.

Limits
------

A frame that the input ends early is recognized only when the next frame's
first line is written. Its ``frame_done`` and its retire wait for that line,
and a frame ended early that is the last input before the stream stops is
not retired until a new frame starts. Its open row is closed on the mark
and does not wait.

The vector writer takes the records of a row from the clock after the row's
last line is written (or, for an incomplete row, after the row is closed).
A record source must be able to wait that long. Records are written as they
are received, so a restarted frame has a zero vector field only if its
records are zero.

Checker
-------

``tsh_writer_chk`` is bound to every ``tsh_writer``. The FIFO and slice
checkers are bound to its queues and its output slice as well.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Reset
     - ``m_axis_tvalid``, both ``aw_valid``, ``tile_wr.w_valid`` and
       ``retire`` are low in the clock after reset
   * - Output stream
     - A beat held off by ``m_axis_tready`` stays unchanged, each line has
       WIDTH/4 beats, ``tuser`` is on beat 0 of line 0 and nowhere else, and
       each beat belongs to a line below ``processed``
   * - Raster and tile reads
     - No raster read of a line at or beyond ``processed``, no tile read of
       a line beyond it except in a column below ``processed_cols`` of the
       row at ``processed``, no read below ``released``,
       slots follow the line count, columns are below WIDTH/16, reads only,
       responses return two clocks after the grant and always find FIFO room
   * - Scan
     - Lines of a frame follow each other from line 0, the job ring and the
       frame order do not overflow, and a row that is open when its newest
       line has ``eof`` is closed in the next clock in which the ring has
       room
   * - Frame order
     - The frame scanner is never more than one line behind ``written``,
       opens a frame only at line 0 and never takes a line of a closed frame
       other than line 0
   * - Frame done
     - The checker takes each frame end from the meta of a line in the
       clock in which ``written`` counts that line, before a late mark can
       be present: a line with ``eof`` ends its own frame, and a line 0
       while a frame is open ends that frame. ``frame_done`` pulses only for
       a frame whose last line has left ``m_axis`` and whose end is known,
       and no more than two clocks after the later of its last beat on
       ``m_axis`` and the clock in which ``written`` counts the line that
       ends it
   * - Release
     - ``release_line`` only for lines that have been emitted and tiled, and
       ``released`` follows the pulses
   * - Tile bursts
     - Held addresses and data are stable, ``aw_len`` is 5, ``w_last`` on each
       sixth beat, strobes full, and each address starts a tile plane of the
       packed layout inside the frame's reference buffer (tile row below HEIGHT/8, tile column
       below WIDTH/16) for a live context
   * - Vector bursts
     - Held addresses and data are stable, bursts of at most 16 beats whose
       ``w_last`` matches ``aw_len``, addresses inside the frame's VEC slot and
       row, strobes set for the lanes of existing blocks only
   * - Records
     - No more records taken than blocks in the rows collected so far
   * - Responses and retire
     - No response without an outstanding burst, ``retire`` once per frame
       for a live context after its ``frame_done``, with all bursts of the
       frame answered
   * - Events
     - Only ``frame_done`` and ``write_error`` are driven, and
       ``write_error`` follows an error response by one clock
