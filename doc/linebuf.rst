Pixel line buffer
=================

The pixel line buffer (``tsh_linebuf``) is the only full-width pixel store in
the block. Its storage is ``LB_BANKS`` (20) banks, each one single-port RAM
of ``MAX_LINE_WIDTH``/16 words. A word holds 16 pixels of 24 bits (384 bits,
packed as in the stream), which is four stream beats. The buffer is a ring of
``LB_LINES`` (80) line slots. A frame of full width takes a whole bank per
line, and a narrower frame places two or four lines in each bank, so the
number of lines held grows as the lines get shorter. The ingress writes every
line into the next slot of the ring. The writer reads lines out through its
raster port and a second time through its tile port, the candidate matcher
reads through its own port, and the filter reads and writes back through a
fourth port.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Interface
     - Meaning
   * - ``clk``
     - 1 bit
     - Clock
   * - ``rst_n``
     - 1 bit
     - Synchronous reset, active low
   * - ``ctx``
     - ``tsh_ctx_if.unit``
     - Committed frame contexts, for the width of each line's frame
   * - ``wr``
     - ``tsh_lb_wr_if.linebuf``
     - Line writes from the ingress
   * - ``status``
     - ``tsh_lb_status_if.linebuf``
     - Line counts, line meta and ``release_line``
   * - ``raster``
     - ``tsh_lb_port_if.linebuf``
     - Writer output stream, read only
   * - ``tile``
     - ``tsh_lb_port_if.linebuf``
     - Writer tile reads, read only
   * - ``matcher``
     - ``tsh_lb_port_if.linebuf``
     - Candidate matcher, read only
   * - ``filter``
     - ``tsh_lb_port_if.linebuf``
     - Filter reads and in-place writes

The parameter ``MAX_LINE_WIDTH`` (640 to 4096, a multiple of 64) sets the
bank depth. A port that has no client yet is tied off at the top with
``req_valid`` low.

Line ring
---------

Lines are numbered in the order they complete. Line *n* is placed in slot
*n* mod 80, where *n* is the unbounded count. The line buffer keeps a
wrapping slot counter for the line being written and never forms a modulo.
Note that ``written`` and ``released`` wrap at 2\ :sup:`16`, which is not a
multiple of 80, so the slot of a line cannot be taken from the low bits of
those counts. Every client must advance its own wrapping slot counter once
per line.

Slot *s* lies in bank *s* mod 20 and is part *p* = floor(*s*/20), from 0 to 3,
of that bank. The layout sets how much of a bank a line takes and so how
many lines the buffer can hold, its capacity *C*. It is chosen from the
committed width *W* of the line's frame, with *D* = ``MAX_LINE_WIDTH``/16
words per bank.

.. list-table::
   :header-rows: 1

   * - Layout
     - Frame width *W*
     - Lines per bank
     - Capacity *C*
     - Word address of column *c* in slot *s*
   * - FULL
     - above ``MAX_LINE_WIDTH``/2
     - 1
     - 20
     - *c*
   * - HALF
     - above ``MAX_LINE_WIDTH``/4, up to ``MAX_LINE_WIDTH``/2
     - 2
     - 40
     - (*p* mod 2) × *D*/2 + *c*
   * - QUARTER
     - up to ``MAX_LINE_WIDTH``/4
     - 4
     - 80
     - *p* × *D*/4 + *c*

Any *C* consecutive slots of the ring map to different words, because *C*
divides 80, so the lines held never share a word. At the default build the
QUARTER layout serves frames up to 480 pixels wide and the HALF layout frames
up to 960 pixels.

The buffer has one layout at a time. A word from the ingress is written at
its ``col`` in the slot of line ``written``. Its first word needs a free slot,
which is the case while ``written`` − ``released`` is below *C*, and the
layout of its frame (from ``ctx[meta.tag].width``) must be the buffer's, or
the buffer must hold no line. That first word then sets the buffer's layout.
``wr.ready`` is low while either condition is false, so the first line of a
frame of another layout waits until every earlier line has been released.
Once a line has started it cannot lose its slot, because the count of held
lines only falls and the layout stays until the line completes. No per-line
state is kept.

At ``last`` the word's ``meta`` is recorded for the slot and ``written``
increments. ``mark_eof`` sets ``eof`` in the meta of line ``written`` − 1 and
must not be raised in the clock of an accepted ``last``. ``release_line``
frees the oldest held line and increments ``released``. It must only be
raised while ``written`` differs from ``released``. A line may be released in
the clock of its last read grant, because that read has sampled the RAM
before the ingress can reach the slot.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Reset
     - Meaning
   * - ``written``
     - 16
     - 0
     - Completed lines, wrapping
   * - ``released``
     - 16
     - 0
     - Released lines, wrapping
   * - ``held``
     - 7
     - 0
     - ``written`` − ``released``, from 0 to *C*
   * - ``layout``
     - 2
     - FULL
     - Layout of the lines held
   * - ``slot_free``
     - 1
     - 1
     - ``held`` below *C*
   * - ``empty``
     - 1
     - 1
     - ``held`` is zero
   * - ``write_slot``
     - 7
     - 0
     - Slot of line ``written``
   * - ``done_slot``
     - 7
     - 79
     - Slot of line ``written`` − 1, for ``mark_eof``
   * - ``meta``
     - 80 x 16
     - 0
     - Meta of the line in each slot (``tag``, ``y``, ``eof``)
   * - ``turn``
     - 20 x 3
     - tile first
     - One-hot round-robin pointer per bank

Ports and arbitration
---------------------

Every bank takes one access per clock and arbitrates on its own, so accesses
to different banks never wait for each other. A request names a slot, and its
bank and word address follow from the slot, the column and the layout as in
the table above. In a bank the ingress write wins, then the raster port, then
the tile, matcher and filter ports in round-robin order. A shared port that
is granted passes the bank's turn to the next shared port. ``req_ready`` is
the grant itself. It is only asserted with ``req_valid`` and depends
combinationally on the requests of every port in that clock. A client must
not make ``req_valid`` depend on ``req_ready``. A refused request may be
withdrawn or changed. Each port can be granted every clock.

Only the filter port writes. A filter write with ``req_write`` stores
``req_wdata`` at (``req_slot``, ``req_col``) in the clock of its grant and
returns no response. The raster, tile and matcher ports are read only and
their ``req_write`` and ``req_wdata`` are ignored. A port may only touch a
slot whose line has its first word and has not been released. That includes
the line being written, so the matcher can read the words of a line that have
already arrived.

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - 0
     - Grant, RAM enable and address (``req_ready`` high)
   * - 1
     - RAM read, 20-to-1 bank multiplexer, response register
   * - 2
     - ``rsp_valid`` and ``rsp_data``

A read returns exactly ``LB_READ_LATENCY`` (2) clocks after its grant.
Responses on a port therefore come back in request order without a queue. A write by the
ingress or the filter is seen by every read granted in a later clock.

Sustained rates
---------------

At the 1080p480 raster the ingress writes one word every four clocks and the
raster port reads one word every four clocks. Neither waits for another port.
The ingress always wins its bank, and the raster port only loses to the
ingress. In the FULL layout the two never meet on a bank in legal operation,
because the raster port reads lines below ``processed``, which are held, and
the bank being written holds no held line. Per block (39.5 clocks) the matcher
reads 8 words in the slots of the next block row, and the filter makes 25
accesses and the tile port 16 reads in the nine slots of the row being
filtered, because the writer tiles each column as soon as the filter has
retired it. That is under six accesses per bank and block. Each bank sees at
most one ingress or raster access in four clocks, and the shared ports
otherwise lose only the clocks in which two of them ask for the same bank.

In the HALF and QUARTER layouts lines 20 apart share a bank. The 17 lines
that the matcher, the filter and the tile port work on at one time still lie
in different banks, but the ingress and the raster port can meet them, or
each other, when more than 20 lines are held. A port then loses the clock to
the one ahead of it and asks again. The lines are short in these layouts,
so each bank still sees at most one ingress word and one raster word in four
clocks.

RAM shapes
----------

Each bank is one ``tsh_ram_sp`` of ``MAX_LINE_WIDTH``/16 words of 384 bits,
and the wrapper tiles it from the ASAP7 macros. The table gives the tiling
that the wrapper chooses at three sizes.

.. list-table::
   :header-rows: 1

   * - ``MAX_LINE_WIDTH``
     - Words per bank
     - Macro
     - Macros per bank
     - Macros in total
     - Bits stored
     - Macro bits
   * - 640
     - 40
     - ``fakeram7_64x28``
     - 14
     - 280
     - 307,200
     - 501,760
   * - 1920
     - 120
     - ``fakeram7_128x64``
     - 6
     - 120
     - 921,600
     - 983,040
   * - 4096
     - 256
     - ``fakeram_256x128``
     - 3
     - 60
     - 1,966,080
     - 1,966,080

Timing
------

``wr.ready`` is the ``slot_free`` and ``empty`` registers combined with the
layout of ``ctx[wr.meta.tag].width``. The layout of each of the four contexts
is decoded from its width in parallel, so a four-to-one multiplexer of two
bits and one comparison follow the tag. ``wr.ready`` depends on ``wr.meta``
in the same clock and never on ``wr.valid``.

The bank and part decode of each port's slot, the part offset adder, the
grant and the RAM address and write-data multiplexers lie between the port
requests and the macro inputs in clock 0, and the four 20-to-1 response
multiplexers lie between the macro outputs and the response registers in
clock 1. Clients should drive ``req_valid``, ``req_slot`` and
``req_col`` from registers, because ``req_ready`` returns to them in the same
clock.

Checker
-------

``tsh_linebuf_chk`` is bound to every instance of ``tsh_linebuf``. It keeps
its own line counts, slot counters and layout from the port traffic and the
frame widths, a flag per slot that is set by the first word of the slot's
line and cleared by its release, and a copy of every word written, kept by
slot and column so that two slots placed on one word would be found.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``counts_match``
     - ``written`` and ``released`` follow the completed and released lines
   * - ``released_behind_written``
     - ``release_line`` only while a line is held
   * - ``held_within_ring``
     - ``written`` − ``released`` never above the capacity of the layout
   * - ``ready_while_slot_free``
     - ``wr.ready`` is high exactly while fewer lines than the capacity are
       held and the layout of the offered word's frame is the buffer's, or no
       line is held
   * - ``layout_changes_empty``
     - The layout changes only at the first word of a line, with no line held
   * - ``no_slot_overrun``
     - A line starts only in a slot whose previous line has been released
   * - ``write_column_in_range``, ``request_in_range``
     - Slots below 80 and columns below the words of one part in the layout
   * - ``mark_eof_not_with_last``
     - ``mark_eof`` never in the clock of an accepted ``last``
   * - ``meta_recorded``
     - The meta of every held line is the one written with its ``last``, with
       ``eof`` set by ``mark_eof``
   * - ``ready_only_with_valid``
     - ``req_ready`` only with ``req_valid``
   * - ``access_held_line``
     - A granted access touches a slot whose line has started and is not
       released
   * - ``read_only_port``
     - No write on the raster, tile or matcher port
   * - ``one_access_per_bank``
     - At most one grant per bank per clock, the ingress write included
   * - ``granted_when_unopposed``
     - A raster request is granted unless the ingress writes its bank, and a
       shared request is granted when no other port and no ingress write
       asks for its bank
   * - ``response_after_latency``
     - ``rsp_valid`` exactly two clocks after every read grant and at no other
       time
   * - ``read_returns_last_write``
     - Read data equals the word last written at that slot and column
   * - ``refused_for_stream`` (cover)
     - A tile, matcher or filter request refused while the ingress or the
       raster port holds its bank
   * - ``shared_ports_collide`` (cover)
     - All three shared ports request one bank in the same clock
   * - ``ring_full`` (cover)
     - A word is offered while as many lines as the capacity are held
   * - ``layout_changed`` (cover)
     - The first word of a line changes the layout
