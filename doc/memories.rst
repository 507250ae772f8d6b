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
   * - Previous vectors, MAX_LINE_WIDTH 1920
     - 30 x 136
     - 4,080
     - flip-flops
     - none
     - flip-flops
     - none
   * - Previous vectors, MAX_LINE_WIDTH 4096
     - 64 x 136
     - 8,704
     - 5 fakeram7_64x28
     - 8,960 (97%)
     - 6 fakeregfile_32x46
     - 8,832 (99%)
   * - Final records of the row above, MAX_LINE_WIDTH 640
     - 80 x 18
     - 1,440
     - flip-flops
     - none
     - flip-flops
     - none
   * - Final records of the row above, MAX_LINE_WIDTH 1920
     - 240 x 18
     - 4,320
     - 4 fakeram_64x20
     - 5,120 (84%)
     - 4 fakeregfile_32x46, folded by 2
     - 5,888 (73%)
   * - Final records of the row above, MAX_LINE_WIDTH 4096
     - 512 x 18
     - 9,216
     - 3 fakeram_512x8
     - 12,288 (75%)
     - 8 fakeregfile_32x46, folded by 2
     - 11,776 (78%)
   * - Histogram counts
     - 512 x 16
     - 8,192
     - 2 fakeram_512x8
     - 8,192 (100%)
     - 1 fakeregfile_128x64, folded by 4
     - 8,192 (100%)
   * - Prediction store
     - 36 x 408
     - 14,688
     - 2 fakeram7_64x256
     - 32,768 (45%)
     - 7 fakeregfile_64x64
     - 28,672 (51%)
   * - Prediction ring
     - 12 x 784
     - 9,408
     - 18 fakeram_32x46
     - 26,496 (36%)
     - 18 fakeregfile_32x46
     - 26,496 (36%)
   * - Filter luma store, columns 1 to 15
     - 27 x 180
     - 4,860
     - 4 fakeram_32x46
     - 5,888 (83%)
     - 4 fakeregfile_32x46
     - 5,888 (83%)
   * - Error row, MAX_LINE_WIDTH 640
     - 160 x 48
     - 7,680
     - 6 fakeram7_64x25
     - 9,600 (80%)
     - 3 fakeregfile_64x64
     - 12,288 (62%)
   * - Error row, MAX_LINE_WIDTH 1920
     - 480 x 48
     - 23,040
     - 6 fakeram_512x8
     - 24,576 (94%)
     - 4 fakeregfile_128x64
     - 32,768 (70%)
   * - Error row, MAX_LINE_WIDTH 4096
     - 1024 x 48
     - 49,152
     - 12 fakeram_512x8
     - 49,152 (100%)
     - 8 fakeregfile_128x64
     - 65,536 (75%)
   * - FFT transpose buffer
     - 1024 x 40
     - 40,960
     - 10 fakeram_512x8
     - 40,960 (100%)
     - 32 fakeregfile_32x46
     - 47,104 (87%)
   * - Correlation staging words
     - 128 x 256
     - 32,768
     - 2 fakeram7_64x256
     - 32,768 (100%)
     - 4 fakeregfile_128x64
     - 32,768 (100%)
   * - Peak table, MAX_LINE_WIDTH 640
     - 320 x 128
     - 40,960
     - 6 fakeram7_128x64
     - 49,152 (83%)
     - 10 fakeregfile_64x64
     - 40,960 (100%)
   * - Peak table, MAX_LINE_WIDTH 1920
     - 960 x 128
     - 122,880
     - 4 fakeram_256x128
     - 131,072 (94%)
     - 30 fakeregfile_64x64
     - 122,880 (100%)
   * - Peak table, MAX_LINE_WIDTH 4096
     - 2048 x 128
     - 262,144
     - 8 fakeram_256x128
     - 262,144 (100%)
     - 32 fakeregfile_128x64
     - 262,144 (100%)

Only the line-buffer slots and the cache luma banks are built on
``tsh_ram_sp``. Every other store is a ``tsh_ram_1r1w``, and its
``tsh_ram_sp`` column is given for comparison. Summed over the instances of
the default build (20 line-buffer slots, 16 luma and 8 chroma cache banks and
one of every other store), the table gives 1,835,008 instantiated bits, which is the whole budget.

Only the register files can be folded, because the single-port macros have
no write mask. The 40-word line-buffer slot is tiled from 14 narrow macros,
because every macro with a depth of 64 is either narrow or 256 bits wide. For
the same reason the 36-word prediction store fills only about half of its
macros. The prediction ring of the filter is written a whole 784-bit row per
clock, so its width sets the tiling, and its 12 rows fill about a third of
the 32-word macros.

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
array in the testbench. The line-buffer, decimation-accumulator, cache and
partial-row shapes of the table are run through both wrappers with random
traffic, as are a few odd shapes that exercise the tiling. The other shapes
of the table are not yet in the testbench, which still runs the earlier
shapes 1024 x 36, 1024 x 32, 256 x 48, 1920 x 10 and 4096 x 10 in their
place. One read in four of ``tsh_ram_1r1w`` addresses the word being written. The same
target runs ``tsh_fifo`` and ``tsh_skid`` against a queue model with the
checkers bound, with resets under traffic and streaming phases at full rate.

The ``tiling`` run of the same target builds both wrappers in every shape of
the Shapes table with ``TSH_USE_MACROS`` and sends no traffic. A census
module is bound into every macro model, and the run checks that the macros
below each wrapper are exactly those of its row, by kind and number, and
that a flip-flop store holds none. The target ends with a line that gives
the number of passed and failed checks.

The wrappers have not been simulated as a synthesized netlist, and the macro
timing has only been seen in synthesis of a small test design.
