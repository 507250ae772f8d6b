Test mutants
============

The top-level tests are measured against deliberate faults. A mutant is a
one-line change to the RTL of a built unit. It is applied only to a copy of
the tree under ``build/mutants``, and the RTL itself is left unchanged. The
copy is built with the top-level testbench and run against the test list. The 30 mutants
are kept in ``dv/mutants/mutants.tsv`` with the file, the line, the old and new
text of the line, the test that kills the mutant (or ``survived``) and the
class of the line.

Drawing the lines
-----------------

Candidate lines are taken from every ``.sv`` file in ``rtl/ingress``,
``rtl/linebuf``, ``rtl/writer``, ``rtl/ctrl``, ``rtl/axi`` and ``rtl/common``.
Blank lines, comments, declarations, typedef bodies, module and instance
headers, port connections that only name a signal, bare ``begin`` and ``end``
lines and preprocessor lines are left out. The models in
``rtl/common/macros`` are left out as well, because they stand in for the
ASAP7 SRAM macros and are not part of the RTL. This leaves 1,452 lines.

``dv/mutants/draw_lines.sh`` prints the candidates in the order drawn by
``shuf``. The draw was made once, with seed 4127::

   dv/mutants/draw_lines.sh 4127

``shuf`` takes its random bytes from an AES-256-CTR stream keyed by the seed
(``openssl enc -aes-256-ctr -pass pass:4127 -nosalt </dev/zero``), so the same
seed and the same RTL give the same order.

The lines were then taken in drawn order and sorted by hand into two
classes until each class held 15, and a line whose class was already full
was not used. Control logic covers state machines, counters, pointers,
handshakes, arbitration and flags. Datapath covers pixel and sample values,
addresses, register contents, response codes and the storage behind them.
The 30 mutants come from the first 64 lines of the order. Three of those
lines carry no logic (two macro instance headers and the opening line of a
struct literal) and were passed over. A mutant that failed to build or ran
into the wall-clock limit would have been replaced by the next unused line of
its class. None had to be replaced.

One fault was written per line, from the line and the code around it, and
all 30 were written before any test ran. The faults are inverted conditions,
off-by-one values, wrong operands, dropped terms and stuck bits.

Running
-------

``dv/mutants/run_mutants.sh`` takes mutant ids from the table::

   dv/mutants/run_mutants.sh 5
   seq 1 30 | xargs -P 4 -n 1 dv/mutants/run_mutants.sh

For each id the script copies the tree, without ``build`` and ``.git``, to
``build/mutants/<id>``. It checks that the line still reads as the old text,
replaces it with the new text and keeps its indentation. It then runs the
test named in the table, followed by every other line of
``dv/tests/tests.list`` in list order, and stops at the first failure. The
default, min and max testbench builds are made only when a test needs them.
The script prints ``killed by`` with the test and its first failure,
``survived`` with the number of tests passed, or ``not run`` with the reason.

A test that fails on the unmutated tree cannot kill a mutant, so it is
skipped. To know which tests these are, the script builds and runs the
unmutated tree once in ``build/mutants/base`` and keeps the result until the
RTL or the testbench changes.

A mutant is killed when a test ends with its ``FAIL`` line. This covers a
mismatch against the model or the expected raster, a wrong memory image or
register, a failed assertion of a bound checker, the cycle watchdog and the
drain limit at the end of the test. A build error or a test that runs past
the wall-clock limit is not a kill.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``TSH_MUTANT_SOURCE``
     - the repository
     - Tree that is copied
   * - ``TSH_MUTANT_WORK``
     - ``build/mutants``
     - Folder of the copies and the unmutated run
   * - ``TSH_MUTANT_BUILD_JOBS``
     - 1
     - Build jobs of each testbench build
   * - ``TSH_MUTANT_TIMEOUT``
     - 600
     - Wall-clock limit of one test in seconds

The recorded run was made on the RTL and testbench of commit 97e80c5. It
ran four mutants at a time with one build job each, so no more than four
builds ran together. All 36 tests of the list passed on the unmutated tree,
so none was skipped.

Results
-------

.. list-table::
   :header-rows: 1

   * - Class
     - Mutants
     - Killed
     - Survived
   * - Control
     - 15
     - 12
     - 3
   * - Datapath
     - 15
     - 10
     - 5
   * - Total
     - 30
     - 22
     - 8

Every mutant built and no test reached the wall-clock limit. The first
failure of the 22 killed mutants is given below. Because the test named in
the table runs first, the table records which test got there first, not that
the other tests would have missed the fault.

.. list-table::
   :header-rows: 1

   * - First failure
     - Mutants
   * - Assertion of a bound checker
     - 12
   * - Memory image against the model
     - 4
   * - Register read against the model or the test
     - 3
   * - Cycle watchdog
     - 2
   * - Drain limit at the end of the test
     - 1

``first_frame_layout`` (default build, seed 1) killed 16 mutants,
``registers`` killed 3, ``en_clear`` killed 2 and ``reset_traffic`` killed 1.

Survivors
---------

Three of the survivors sit in the read half of the AXI arbiter. No read
client is instantiated at the top level yet, so every ``ar_valid`` is tied
low and no test can reach that code.

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - Id
     - Line
     - Reason
   * - 7
     - ``tsh_ram_sp.sv`` 88
     - Equivalent in simulation, because the inverted condition only tiles
       every single-port RAM from the macro models, which behave like the
       flop array at the wrapper ports, so it changes only what synthesis
       builds.
   * - 11
     - ``tsh_axi_rd_arb.sv`` 240
     - Equivalent, because the owner entry of the lowest free ID is now also
       written in clocks without a grant, but an entry is read only while its
       ID is busy and the grant that makes it busy still writes it, so only
       ``r_tag`` can differ and only while ``r_valid`` is low.
   * - 13
     - ``tsh_dec_writer.sv`` 210
     - Equivalent at the window interface, because the window fields now
       also load on responses that pop no event, but ``row_ready`` is high
       only in the clock after a popping response, so the fields seen with
       ``row_ready`` are unchanged.
   * - 18
     - ``tsh_axi_rd_arb.sv`` 201
     - Test weakness, because this branch is built only when the ID pool
       fills the 5-bit ID space (the max build), and without a read client no
       read response ever reaches it.
   * - 22
     - ``tsh_axi_wr_arb.sv`` 212
     - Test weakness, because ``write_error`` injects DECERR on the decimated
       luma in the same frames as SLVERR on the tiles and vectors, and the
       mutant turns DECERR into EXOKAY, which is still an error, so ERROR and
       ``irq`` are set as before while every SLVERR is lost.
   * - 26
     - ``tsh_axi_rd_arb.sv`` 64
     - Test weakness, because without a read client no read tag is ever
       routed, and the arbiter proof has no property on tags either.
   * - 28
     - ``tsh_ram_1r1w.sv`` 138
     - Equivalent, because the padding bits above the folded words are never
       read back, and the branch is built only with macros, which no
       top-level build uses.
   * - 30
     - ``tsh_ram_1r1w.sv`` 62
     - Equivalent in function, because dropping the charge per macro only
       changes which register-file shape a RAM is tiled from, every tiling
       behaves alike at the wrapper ports, and no top-level build uses
       macros.

Two survivors are caught outside the tests. ``make lint-default`` fails on
mutant 22 (bit 1 of ``m_axi_bresp`` unused) and on mutant 30
(``MACRO_COST_BITS`` unused), and it passes on the unmutated tree. ``make
test-ram`` passes with mutants 7 and 28 applied and fails to build with
mutant 30 for the same warning. Lint was run for the default build of every
survivor and for the r32 build of all but mutant 30, and ``make test-ram``
for mutants 7, 28 and 30.

The equivalence arguments above have not been proved with eqy or mcy, and
the arbiter proof was not run on the mutants. A plain equivalence check would
not close on mutants 11, 13 and 28, because each leaves state or a
don't-care output different, so a proof needs a miter that compares the
outputs only where their valid signal is high.
