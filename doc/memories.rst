Memories
========

Every array in the design sits behind one of two wrappers: ``tsh_ram_sp``
with one port, and ``tsh_ram_1r1w`` with one read port and one write port on
the same clock. Both are parameterized by ``DEPTH`` (words) and ``WIDTH``
(bits per word). In simulation each holds a behavioural array. In synthesis
an array of at most 4,096 bits stays a behavioural array and is built from
flip-flops, and a larger array is tiled from the ASAP7 fake SRAM macros. The
define ``TSH_USE_MACROS`` selects the macro tiling in simulation as well, with
the macro models in ``rtl/common/macros``.

Ports
-----

.. list-table:: ``tsh_ram_sp``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``en``
     - in
     - 1
     - Chip enable. Nothing happens in a clock without it.
   * - ``we``
     - in
     - 1
     - Write when ``en`` is asserted, read otherwise
   * - ``addr``
     - in
     - ceil(log2(``DEPTH``))
     - Word address, below ``DEPTH``
   * - ``wdata``
     - in
     - ``WIDTH``
     - Write data
   * - ``rdata``
     - out
     - ``WIDTH``
     - Read data, registered

.. list-table:: ``tsh_ram_1r1w``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock of both ports
   * - ``re``
     - in
     - 1
     - Read enable
   * - ``raddr``
     - in
     - ceil(log2(``DEPTH``))
     - Read address, below ``DEPTH``
   * - ``rdata``
     - out
     - ``WIDTH``
     - Read data, registered
   * - ``we``
     - in
     - 1
     - Write enable
   * - ``waddr``
     - in
     - ceil(log2(``DEPTH``))
     - Write address, below ``DEPTH``
   * - ``wdata``
     - in
     - ``WIDTH``
     - Write data

Behaviour
---------

A read returns its word on ``rdata`` one clock after the clock in which it
was requested, as the macros do. ``rdata`` then holds that word through
writes and idle clocks until the next read. Before the first read ``rdata``
is undefined, and so is every word that has not been written.

In ``tsh_ram_1r1w`` a read and a write in the same clock are independent.
When both address the same word, the read returns the word as it was before
the write. An address at or above ``DEPTH`` is not allowed on any port. The
wrappers have no reset, because they hold data only.

Macro tiling
------------

The wrappers choose a macro at elaboration from ``DEPTH`` and ``WIDTH``. For
every candidate macro they count the tiles needed and charge each tile its
capacity plus 512 bits, and the cheapest tiling wins. The extra charge gives a
near tie to the tiling with fewer macros. A tiling of more than 32 macros is
taken only when no candidate needs fewer.

``tsh_ram_sp`` chooses among the single-port macros ``fakeram7_*`` and
``fakeram_*``. Words are split across columns of macros, with the unused bits
of the last column written as zero. The upper address bits select a row of
macros, and only that row is enabled. The row of the last read is registered
to steer ``rdata``.

``tsh_ram_1r1w`` chooses among ``fakeregfile_128x64``, ``fakeregfile_64x64``
and ``fakeregfile_32x46``, which have a bit write mask. A narrow word is
folded, so that 2\ :sup:`n` words share one macro row and the low address bits
select the lane. The write replicates the word into every lane and masks all
but the addressed one.

The macro abstracts do not define the read port during a write. The models,
and so the wrappers, assume that a single-port macro holds ``rd_out`` on a
write and while ``ce_in`` is low, and that a register file returns the old
word when one address is read and written in the same clock. The platform's
own Verilog views do not follow these rules and are not used.

Shapes
------

The table lists the shapes of the default and ranged builds, each with the
tiling that both wrappers choose. Instantiated bits are the macro capacity,
which is what the SRAM budget counts. Arrays of at most 4,096 bits are
flip-flops and are not counted as SRAM.

.. list-table::
   :header-rows: 1

   * - Store
     - Shape
     - Bits used
     - ``tsh_ram_sp``
     - Bits instantiated
     - ``tsh_ram_1r1w``
     - Bits instantiated
   * - Line buffer slot, MAX_LINE_WIDTH 1920
     - 120 x 384
     - 46,080
     - 6 fakeram7_128x64
     - 49,152 (94%)
     - 6 fakeregfile_128x64
     - 49,152 (94%)
   * - Line buffer slot, MAX_LINE_WIDTH 640
     - 40 x 384
     - 15,360
     - 14 fakeram7_64x28
     - 25,088 (61%)
     - 6 fakeregfile_64x64
     - 24,576 (62%)
   * - Line buffer slot, MAX_LINE_WIDTH 2560
     - 160 x 384
     - 61,440
     - 3 fakeram_256x128
     - 98,304 (62%)
     - 18 fakeregfile_64x64
     - 73,728 (83%)
   * - Line buffer slot, MAX_LINE_WIDTH 4096
     - 256 x 384
     - 98,304
     - 3 fakeram_256x128
     - 98,304 (100%)
     - 12 fakeregfile_128x64
     - 98,304 (100%)
   * - Decimation accumulator, MAX_LINE_WIDTH 1920
     - 120 x 64
     - 7,680
     - 1 fakeram7_128x64
     - 8,192 (94%)
     - 1 fakeregfile_128x64
     - 8,192 (94%)
   * - Decimation accumulator, MAX_LINE_WIDTH 640
     - 40 x 64
     - 2,560
     - flip-flops
     - none
     - flip-flops
     - none
   * - Decimation accumulator, MAX_LINE_WIDTH 4096
     - 256 x 64
     - 16,384
     - 1 fakeram_256x64
     - 16,384 (100%)
     - 2 fakeregfile_128x64
     - 16,384 (100%)
   * - Decimated luma sample queue
     - 128 x 256
     - 32,768
     - 2 fakeram7_64x256
     - 32,768 (100%)
     - 4 fakeregfile_128x64
     - 32,768 (100%)
   * - Cache luma bank, CACHE_KB 16
     - 32 x 192
     - 6,144
     - 5 fakeram_32x46
     - 7,360 (83%)
     - 5 fakeregfile_32x46
     - 7,360 (83%)
   * - Cache luma bank, CACHE_KB 64
     - 128 x 192
     - 24,576
     - 3 fakeram7_128x64
     - 24,576 (100%)
     - 3 fakeregfile_128x64
     - 24,576 (100%)
   * - Cache luma bank, CACHE_KB 128
     - 256 x 192
     - 49,152
     - 3 fakeram_256x64
     - 49,152 (100%)
     - 6 fakeregfile_128x64
     - 49,152 (100%)
   * - Cache chroma bank, CACHE_KB 16
     - 16 x 192
     - 3,072
     - flip-flops
     - none
     - flip-flops
     - none
   * - Cache chroma bank, CACHE_KB 64
     - 64 x 192
     - 12,288
     - 7 fakeram7_64x28
     - 12,544 (98%)
     - 3 fakeregfile_64x64
     - 12,288 (100%)
   * - Cache chroma bank, CACHE_KB 128
     - 128 x 192
     - 24,576
     - 3 fakeram7_128x64
     - 24,576 (100%)
     - 3 fakeregfile_128x64
     - 24,576 (100%)
   * - Cache partial rows, MAX_OUTSTANDING_READS 8
     - 8 x 256
     - 2,048
     - flip-flops
     - none
     - flip-flops
     - none
   * - Cache partial rows, MAX_OUTSTANDING_READS 24
     - 24 x 256
     - 6,144
     - 6 fakeram_32x46
     - 8,832 (70%)
     - 6 fakeregfile_32x46
     - 8,832 (70%)
   * - Cache partial rows, MAX_OUTSTANDING_READS 32
     - 32 x 256
     - 8,192
     - 6 fakeram_32x46
     - 8,832 (93%)
     - 6 fakeregfile_32x46
     - 8,832 (93%)
   * - FFT transpose buffer
     - 1024 x 36
     - 36,864
     - 10 fakeram_512x8
     - 40,960 (90%)
     - 32 fakeregfile_32x46
     - 47,104 (78%)
   * - Previous-spectrum staging
     - 1024 x 32
     - 32,768
     - 4 fakeram7_256x32
     - 32,768 (100%)
     - 4 fakeregfile_128x64, folded by 2
     - 32,768 (100%)
   * - Peak table
     - 256 x 48
     - 12,288
     - 8 fakeram7_64x25
     - 12,800 (96%)
     - 2 fakeregfile_128x64
     - 16,384 (75%)
   * - Error row, MAX_LINE_WIDTH 1920
     - 1920 x 10
     - 19,200
     - 8 fakeram_512x8
     - 32,768 (59%)
     - 15 fakeregfile_32x46, folded by 4
     - 22,080 (87%)
   * - Error row, MAX_LINE_WIDTH 4096
     - 4096 x 10
     - 40,960
     - 16 fakeram_512x8
     - 65,536 (62%)
     - 32 fakeregfile_32x46, folded by 4
     - 47,104 (87%)

No single-port macro fits a narrow, deep array well, because the single-port
macros have no write mask and cannot be folded. The error row therefore costs
far less in ``tsh_ram_1r1w``. The 40-word line-buffer slot is tiled from 14
narrow macros, because every macro with a depth of 64 is either narrow or
256 bits wide.

Flip-flop queues
----------------

``tsh_fifo`` is a first-word fall-through queue in flip-flops of any
``DEPTH`` from 2. ``pop_data`` shows the oldest entry while ``empty`` is low.
``push`` must not be asserted while ``full`` is high, and ``pop`` must not be
asserted while ``empty`` is high. ``count`` holds the number of entries. The
flags and ``count`` are registered, and a push and a pop in the same clock
leave ``count`` unchanged.

``tsh_skid`` is a two-entry valid/ready register slice. It passes one word
per clock while ``out_ready`` is high, and ``in_ready`` comes straight from a
register, so no combinational path crosses it. A word is taken in a clock in
which ``in_valid`` and ``in_ready`` are both asserted, and it leaves in a clock
in which ``out_valid`` and ``out_ready`` are both asserted. A source must hold
``in_valid`` and ``in_data`` until the word is taken, and the slice holds
``out_valid`` and ``out_data`` in the same way.

Both reset synchronously with ``rst_n`` to empty. The checkers
``tsh_fifo_chk`` and ``tsh_skid_chk`` carry these rules as concurrent
assertions and are bound to every instance. Each also keeps a reference
queue of the words taken and asserts that the head equals its oldest word,
so a word that is lost, repeated or reordered fails at once.

Verification
------------

The ``test-ram`` make target runs the wrapper testbench twice, once on the
behavioural arrays and once with ``TSH_USE_MACROS``, against a model of the
array in the testbench. Every shape in the table is run through both wrappers
with random traffic, as are a few odd shapes that exercise the tiling. One
read in four of ``tsh_ram_1r1w`` addresses the word being written. The same
target runs ``tsh_fifo`` and ``tsh_skid`` against a queue model with the
checkers bound, with resets under traffic and streaming phases at full rate.
The target ends with a line that gives the number of passed and failed
checks.

The wrappers have not been simulated as a synthesized netlist, and the macro
timing has only been seen in synthesis of a small test design.
