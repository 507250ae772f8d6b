Control
=======

The control unit ``tsh_ctrl`` holds the APB4 register file and the ring of
frame contexts. It is built from two modules. ``tsh_ctrl_regs`` contains the
APB slave, the shadow registers and the status registers, and
``tsh_ctrl_ctx`` contains the context ring, the rotation state and the noise
LUT banks. The types they share are in ``tsh_ctrl_pkg``, which must be
compiled after ``tsh_pkg`` and before both modules.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``psel`` to ``pslverr``
     - in, out
     - APB4 slave, flat from the top. ``pprot`` is not used.
   * - ``irq``
     - out
     - Interrupt, registered
   * - ``ctx``
     - ``tsh_ctx_if.ctrl``
     - Commit, context ring and retire
   * - ``lut_match``, ``lut_filter``
     - ``tsh_lut_if.ctrl``
     - Noise LUT read ports, by tag and index
   * - ``lut_stats_tag``, ``lut_stats_index``, ``lut_stats_sigma``
     - in, in, out
     - Noise LUT read port of the statistics unit. The inputs default to
       zero, so a top without that unit can leave the port open.
   * - ``events``
     - in
     - OR of the one-clock event pulses of every unit
   * - ``input_active``, ``output_active``
     - in
     - STATUS IN_FRAME and OUT_FRAME
   * - ``confidence_mean``, ``confidence_low``, ``peak_late_count``
     - in
     - CONFIDENCE and PEAK_LATE, held by the statistics unit
   * - ``hist_index``, ``hist_count``
     - out, in
     - HIST read port of the statistics unit. ``hist_count`` must hold entry
       ``hist_index`` of the clock before.

APB slave
---------

The word address (``paddr[11:2]``) and an aligned flag are registered in the
setup phase. Decoding, read data and ``pslverr`` in the access phase come from
these registers, so no path runs from ``paddr`` to ``prdata``. An address
with ``paddr[1:0]`` nonzero is outside the map and completes with
``pslverr``.

Read data is selected from the current register values in the access phase.
A register that changes at the end of that clock is therefore read with its
old value. A write takes effect at the end of the access phase.

A write to a read-write register replaces the strobed bytes of its read
value and leaves the other bytes as they were. FMT is limited after the
merge, so a write of one byte of WIDTH is rounded and clamped together with
the byte that was kept. A write of a HI base word forms the shadow pair even
with ``pstrb[0]`` low, and the pair then keeps its old high byte. In
ERROR and IRQ_STATUS a byte without its strobe clears nothing.

In the setup phase of a HIST read, ``hist_index`` is derived combinationally
from ``paddr``, and it holds that value until the next HIST read. The
statistics unit therefore fetches an entry from its RAM only when a new one
is asked for. ``hist_count`` must be valid in the access phase, one clock
later, and goes to ``prdata`` without a register.

Shadow registers
----------------

A write to CTRL RESTART sets a pending request, which reads back as bit 2
until a commit consumes it. Writing 0 does not cancel it. A request written
in the clock of a commit survives that commit and is consumed by the next
one.

Each of the six bases is held as a staged LO word (address bits 31 to 12)
and a shadow pair (bits 39 to 12). A LO write changes only the staged word.
A HI write loads the pair with the new high byte and the staged word. The
commit reads only the pairs.

Every shadow register is a flip-flop, reset to the value in the register
table. The NOISE_LUT shadow is 64 words of 12 bits.

Commit
------

``tsh_ctrl_ctx`` drives ``next`` and ``start_tag`` every clock. ``next`` is
computed from registered state and ``ctx.input_error`` only, so a write in
the clock of ``start`` changes nothing in that commit. In the clock of
``start`` the ring entry ``start_tag`` is loaded with ``next``, its live bit
is set, a noise LUT bank is loaded with the whole shadow LUT when the frame
reads the LUT (see Noise LUT banks), and ``start_tag`` advances. ``retire``
clears the live bit of ``retire_tag``. ``full`` is the live bit of
``start_tag``, which equals the AND of all live bits because frames retire
in order.

.. list-table::
   :header-rows: 1

   * - Field of ``next``
     - Source
   * - ``number``
     - FRAME_IN before the commit
   * - ``en``, ``bypass``, ``width``, ``height``, gains and fractions
     - Shadow registers
   * - ``restart``
     - OR of the conditions below
   * - ``tile_pitch_log2``
     - ceil(log2(WIDTH/16)), 3 for WIDTH 128 up to 8 for WIDTH 4096
   * - ``ref_wr_index``, ``ref_rd_index``
     - *R*, and (*R* + 2) mod 3
   * - ``ref_wr_base``
     - Shadow pair of REF_BASE\ *R*
   * - ``ref_rd_base``
     - ``ref_wr_base`` of the last frame committed with EN set
   * - ``dec_wr_base``, ``spec_wr_base``, ``vec_wr_base``
     - Shadow pair plus *P* times the slot size
   * - ``dec_rd_base``, ``spec_rd_base``, ``vec_rd_base``
     - The write address of the last frame committed with EN set

The restart flag is the OR of a first-frame flag set by reset, the pending
RESTART request, EN set with the previous commit's EN clear, WIDTH or HEIGHT
different from the previous commit's, and ``ctx.input_error``. Every flag is
evaluated for frames with EN clear as well, and such a commit consumes the
pending requests. A scene cut is not part of the commit. The statistics unit
asks the matcher to restart the next frame when it is searched, and control
only counts the cut in SCENE_CUTS and IRQ SCENE_CUT.

A commit with EN set advances *R* (0, 1, 2, 0), inverts *P* and stores the
four write addresses of the frame as the read addresses of the next one. A
commit with EN clear leaves them unchanged. The slot offsets are single bits
above bit 12 (``0x200000``, ``0x400000`` and ``0x80000``), added to the
28-bit pair by one incrementer per store.

STATUS RESTARTED, EN_ACTIVE and BYPASS_ACTIVE are registered at each commit.
FRAMES is the count of live bits.

Noise LUT banks
---------------

Only a frame committed with EN set and not restarted reads the LUT, because
the matcher, the statistics unit and the filter use sigma only for searched
blocks. Such a frame takes one of two banks of 64 by 12 bits at its commit,
and the two banks are taken in turn. A four-bit map records the bank of each
tag. The banks are loaded at the commit and never reset, because a bank is
read only under the tag of a frame that loaded it.

Two banks are enough because of the line buffer. Suppose that frame *c*
takes the bank of frame *a*, so that a frame *b* between them took the other
bank, and that *a* still has a LUT read to make. The last block row of *a*
is then not yet filtered and is still in the line buffer, and no line of a
later frame has left, because the output is in frame order. Frame *c* − 1
comes after *a* and is complete when *c* commits, so all its lines are in
the line buffer beside at least one line of *a*, which leaves it at most 19
lines. The smallest frame format has 128 lines, so *c* − 1 is a short frame,
and a short frame restarts the frame after it. A restarted frame takes no
bank, which contradicts the choice of *c*. An elaboration check fails if
``LB_LINES`` ever exceeds the smallest frame height.

The three read ports are identical. ``sigma`` is registered and valid one
clock after ``tag`` and ``index`` are presented. The banks hold 1,536 bits
in place of the 3,072 of one bank per tag. With ``MAX_LINE_WIDTH`` = 1920,
Yosys (``synth -noabc``) counts 4,244 flip-flops in ``tsh_ctrl``, against
5,756 with one bank per tag.

Status and interrupt
--------------------

ERROR takes ``events`` bits 0 to 8 in register order. IRQ_STATUS sets
FRAME_DONE from ``events.frame_done``, INPUT_ERROR from any of ERROR bits 0 to
3, MEMORY_ERROR from any of bits 4 to 8 and SCENE_CUT from
``events.scene_cut``. Each bit becomes ``(old & ~clear) | set``, so a set in
the clock of a write-1-to-clear keeps the bit. ``irq`` is registered from the
next values of IRQ_STATUS and IRQ_ENABLE and equals the OR of the enabled
status bits in every clock. FRAME_IN counts commits, FRAME_OUT counts
``events.frame_done`` and SCENE_CUTS counts ``events.scene_cut``, all modulo
2^16.

Storage
-------

.. list-table::
   :header-rows: 1

   * - State
     - Bits
     - Reset
   * - Context ring, four ``frame_ctx_t``
     - 1,716
     - yes
   * - Noise LUT banks, two
     - 1,536
     - no
   * - Bank map by tag
     - 5
     - yes
   * - Noise LUT shadow
     - 768
     - yes
   * - Bases, staged and pairs
     - 288
     - yes
   * - Other registers, counters and rotation state
     - about 340
     - yes

The area and timing of the unit have not been measured again since the
banks were reduced. The last synthesis with one bank per tag, with
``MAX_LINE_WIDTH`` = 4096 and timed at the slow corner before placement,
gave a worst register-to-register path of 0.65 ns and a cell area of
4,869 µm².

Checker
-------

``tsh_ctrl_chk`` is bound to ``tsh_ctrl`` and asserts the following.

* ``pready`` is always high, ``pslverr`` is high in the access phases to
  unmapped or unaligned addresses and at no other time, and an errored read
  returns zero.
* An access phase follows a setup phase, and ID reads ``0x74530100``.
* No ``start`` arrives while ``full``, and ``full`` equals the AND of the live bits.
* After a commit the entry at its tag equals the ``next`` of that clock and
  is live. No entry changes and no live bit rises without a commit to it.
* ``start_tag`` advances by one at each commit only, and ``next.number``
  advances with it.
* ``retire`` names the oldest live entry, the live count follows commits and
  retires, and STATUS FRAMES equals it.
* A reference model of the restart rule (without scene cuts), the rotation
  index, the slot parity and the addresses of the last frame with EN set
  predicts ``next.restart``,
  ``ref_wr_index``, ``ref_rd_index`` and the six write and read addresses at
  every commit. EN, BYPASS and the format are those of the shadow copy.
* A commit consumes RESTART unless the same clock writes it again, and a
  RESTART write is never lost.
* ERROR and IRQ_STATUS follow ``(old & ~clear) | set`` from the events and
  the APB writes, with strobes.
* ``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE, and the control outputs
  are never unknown.
* ``hist_index`` is the HIST word of ``paddr`` in the setup phase of a HIST
  read and holds its value in every other clock.
* The checker keeps the shadow LUT of every frame that takes a bank. A read
  on any of the three ports under the tag of a live frame that is one of the
  two newest to take a bank returns that frame's entry, and those two frames
  hold different banks.
