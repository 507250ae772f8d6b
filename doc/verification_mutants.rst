Test mutants
============

The tests are measured against 38 deliberate faults. A mutant is a one-line
change to the RTL of one unit. It is applied only to a copy of the tree under
``build/mutants``, and the RTL itself is left unchanged. ``make mutants``
runs every mutant against the test named for it in ``dv/mutants/mutants.tsv``
and is part of ``make ci``. The table holds the unit, the class, the file and
line, the old and new text of the line, the test and the outcome of each
mutant. The mutants are deliberate test bugs and are never part of the
design.

Rows 1 to 30 come from a draw by unit shares. Rows 31 to 38 are the eight
survivors of an earlier table, which that draw replaced without killing or
proving them, and which have been put back with their original faults.

Drawing the lines
-----------------

Candidate lines are taken from every ``.sv`` file under ``rtl/``. The models
in ``rtl/common/macros`` are left out, because they stand in for the ASAP7
SRAM macros and are not part of the RTL, and so are the lint waivers. Blank
lines, comments, declarations, typedef bodies, module, instance and interface
instance headers, port connections that only name a signal, bare ``begin``
and ``end`` lines, preprocessor lines and messages are left out. Generate
conditions and loops (the lines that open a named ``g_`` block) are left out
as well, because they are fixed at elaboration and the switched copy of the
tree selects faults at run time. At the draw this left 5,917 lines.

The 30 mutants were shared among the units in proportion to their candidate
lines, by largest remainder.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Mutants
   * - Matcher and search (``rtl/matcher``)
     - 1,105
     - 6
   * - Reference tile cache
     - 922
     - 5
   * - Recursive filter
     - 677
     - 3
   * - Correlation and peak unit
     - 653
     - 3
   * - Writer
     - 476
     - 2
   * - FFT engine
     - 379
     - 2
   * - MC fetch
     - 375
     - 2
   * - Ingress
     - 329
     - 2
   * - Statistics
     - 287
     - 1
   * - Control
     - 286
     - 1
   * - AXI arbiter
     - 181
     - 1
   * - Common (RAM wrappers, FIFO, skid buffer)
     - 129
     - 1
   * - Line buffer
     - 107
     - 1
   * - Top
     - 11
     - 0

``dv/mutants/draw_lines.sh`` prints the candidates in the order drawn by
``shuf``. The draw by unit shares used seed 61219::

   dv/mutants/draw_lines.sh 61219

``shuf`` takes its random bytes from an AES-256-CTR stream keyed by the seed
(``openssl enc -aes-256-ctr -pass pass:61219 -nosalt </dev/zero``), so the
same seed and the same RTL give the same order. The RTL has changed since
the draw, so the script no longer gives that order. When a change moves a
mutated line, its row takes the new line number of the same text, and
``switch.py`` names the line where the old text now stands.

The lines were taken in drawn order and each was sorted by hand into one of
two classes. Control logic covers state machines, counters, pointers,
handshakes, arbitration and flags. Datapath covers pixel and sample values,
addresses, tags, register contents, response codes and the storage behind
them. A line was used when its unit still had a free place, the unit's
places of that class did not exceed half its share rounded up, and its class
held fewer than 15 mutants. The 30 mutants come from the first 97 lines of
the order. Five of those carry no logic that runs in the design and were
passed over: two lines of constant functions evaluated at elaboration
(``tsh_cache_pkg.sv`` 123, ``tsh_ram_sp.sv`` 70), the opening line of a
struct literal, the closing line of a condition and the sink of an unused
signal. The others passed over had a full unit or class.

One fault was written per line, from the line and the code around it, and
all 30 were written before any test ran. The faults are inverted conditions,
off-by-one values, wrong operands, dropped terms and stuck values.

History of the table
--------------------

The table has been drawn twice, and one row has been redrawn since.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Table
     - Seed
     - Content
   * - First table
     - 4127
     - 30 mutants from the ingress, line buffer, writer, control, AXI arbiter
       and common files (1,452 candidate lines), 15 of each class, from the
       first 64 lines of the order. Each was run against the top-level test
       list in order until a test failed. Eight survived every test: rows 7,
       11, 13, 18, 22, 26, 28 and 30 of that table.
   * - Draw by unit shares
     - 61219
     - Replaced all 30 rows with the draw above. The rows of the first table
       were dropped, among them its eight survivors, none of which had been
       killed or proved equivalent.
   * - Row 9
     - 61220
     - Redrawn because its old text is gone (see Redrawn lines)
   * - Rows 31 to 35
     - none
     - Rows 7, 13, 22, 28 and 30 of the first table, added back with their
       original faults. Every row of the draw by unit shares is kept.
   * - Rows 36 to 38
     - none
     - Rows 11, 18 and 26 of the first table, the read arbiter's ID pool and
       tag routing, added back in the same way.

No fault of the first table has been rewritten. Each returned row carries
the old and new text of the first table, and each line still does the job
it did there. Rows 33 and 38 stand at their old line numbers. The line of
row 32 reads as before and has moved down with the correlation hold-off
written above it. The lines of the other five read as before and have moved
up by one or two lines with edits to the comments above them. Every moved
row takes its new number.

.. list-table::
   :header-rows: 1
   :widths: 8 10 30 52

   * - Row
     - First table
     - Line
     - Fault
   * - 31
     - 7
     - ``tsh_ram_sp.sv`` 87
     - Inverted generate condition of the macro tiling, so that large
       single-port RAMs are flip-flop arrays and small ones are tiled
   * - 32
     - 13
     - ``tsh_dec_writer.sv`` 399
     - The window fields load on every write response instead of on every
       event that leaves the row-event queue
   * - 33
     - 22
     - ``tsh_axi_wr_arb.sv`` 212
     - Bit 1 of ``m_axi_bresp`` dropped, so SLVERR reaches the clients as
       OKAY and DECERR as EXOKAY
   * - 34
     - 28
     - ``tsh_ram_1r1w.sv`` 136
     - The padding bits above the folded words written as ones
   * - 35
     - 30
     - ``tsh_ram_1r1w.sv`` 60
     - The charge of 512 bits per macro dropped from the cost of a tiling
   * - 36
     - 11
     - ``tsh_axi_rd_arb.sv`` 239
     - The owner entry of the lowest free ID written in every clock, without
       ``take``
   * - 37
     - 18
     - ``tsh_axi_rd_arb.sv`` 200
     - ``beat_in_pool`` stuck low in the branch built when the pool fills
       the ID space
   * - 38
     - 26
     - ``tsh_axi_rd_arb.sv`` 64
     - The request tags of the vector and spectrum clients swapped

Redrawn lines
-------------

A row whose line is rewritten keeps its line when the same statement is
still there. Where only the spacing of the line changed, the old and new
text take the new spacing. Mutant 13 (``busy <= 1'b1`` in the lookup walk
of the cache) is such a row, because the stepped lookup keeps the
statement in a block of its own. On the stepped lookup the cache ``edges``
test no longer fails with it, and the table names the first cache test
that does, ``random`` with seed 1.

Where the old text is gone, the mutant is replaced by a line drawn once
from the unit's current candidates. The order is that of
``draw_lines.sh`` with a new seed on the current RTL, cut down to the
files of the unit. The lines are taken in that order and sorted into the
two classes as before, and the first line of the class of the mutant
being replaced is used. Lines that already carry a mutant and lines that
carry no logic that runs are passed over. The fault is written before any
test runs. The matcher order below was printed by::

   dv/mutants/draw_lines.sh 61220 | grep '^rtl/matcher/'

.. list-table::
   :header-rows: 1
   :widths: 8 10 10 22 50

   * - Mutant
     - Seed
     - Class
     - Candidates
     - Draw
   * - 9
     - 61220
     - Control
     - 1,110 lines of ``rtl/matcher``, out of 6,075
     - The replaced line set ``frame_searched`` in ``tsh_matcher_gather.sv``
       and now also reads the restart mark. The first matcher line in the
       order (``tsh_search_sad.sv`` 133, a vector magnitude) is datapath
       and was passed over. The second (``tsh_matcher_vec.sv`` 158 at that
       draw, the reset of the beat counter of a row's second burst) was
       taken.

Running
-------

``dv/mutants/run_mutants.sh`` copies the tree, without ``build`` and
``.git``, to ``build/mutants/tree``. ``dv/mutants/switch.py`` checks that
every line of the table still reads as its old text and writes the mutants
into the copy. Each mutated line keeps its old text and gains the new one
behind a select on ``tsh_mutant_pkg::active``, which the plusarg
``+MUTANT=<id>`` sets. Without the plusarg the copy behaves as the design. The
select is placed on the smallest operand that differs, or else on the whole
condition or right-hand side, so that the line with one mutant selected
computes exactly the new text. One build of each testbench then runs any
mutant.

A fault on a line that is fixed at elaboration cannot be selected at run
time. The rows listed in ``dv/mutants/elaborated.tsv`` (row 31, a generate
condition, and row 35, a constant function) are therefore written plainly
into a copy of the tree of their own under ``build/mutants/plain/<id>``,
which builds only the testbench of the row's test. The switched copy also
builds that testbench, without the fault, for the run without a mutant. The
RAM testbench is built with ``-Wall`` as in ``make test-ram``, but in a
plain copy its warnings are not fatal, because the fault of row 35 leaves
``MACRO_COST_BITS`` unused and lint would stop the build. Lint is not a
kill.

The script builds the testbenches that the named tests need side by side,
runs each named test once without a mutant, and then runs every mutant
against its test. The top-level testbench of a copy is compiled with
``OPT_FAST=-O1 OPT_SLOW=-O0`` instead of the ``-O2`` and ``-O1`` of
``make test``, because the named tests are short and the build of the top
takes most of the target's time. A test that fails without a mutant cannot kill one, so it
fails the run. A mutant is killed when its test fails. That covers a mismatch
against the model or the expected raster, a wrong memory image or register,
a failed assertion of a bound checker, the cycle watchdog, the drain limit
at the end of a test and a wrong macro count. A build error or a test that
runs past the wall-clock limit is not a kill and fails the run. The ids of
rows given as arguments run only those rows::

   dv/mutants/run_mutants.sh 31 35

.. list-table::
   :header-rows: 1

   * - Test column
     - Testbench
     - Passes when
   * - ``top <name> <build> <seed> [plusargs]``
     - Top-level testbench, one line of the top-level test list
     - The run exits with 0 and prints ``PASS <name>``
   * - ``cache <name> <build> <seed>``
     - Cache unit testbench
     - The run exits with 0 and prints ``PASS <name>``
   * - ``fft <name> <seed>``
     - FFT engine unit testbench
     - The run exits with 0 and prints ``PASS <name>``
   * - ``ram <run>``
     - A run of ``make test-ram`` (``array``, ``macros``, ``tiling`` or
       ``fifo``)
     - The run exits with 0, prints a ``PASS`` line and no ``FAIL`` line
   * - ``formal <sby file> <task>``
     - A SymbiYosys task of ``dv/formal``, run by
       ``dv/mutants/formal_mutant.sh`` on a copy of ``rtl/`` with the mutant
       written plainly, because a proof cannot read a plusarg
     - The task ends with PASS. A task that ends without PASS or FAIL is no
       result and fails the run

The ``tiling`` run builds both wrappers in every shape of the Memories
document (section Shapes) with ``TSH_USE_MACROS``. A census module is bound
into every macro model and records its instance path, and the run compares
the macros found below each wrapper, by kind and number, with the table.

A mutant that survives its test is accepted only with outcome ``proved`` or
``waived``. ``dv/mutants/prove_mutant.sh`` writes the mutant plainly into a
copy of its file and tries eqy on the module first. eqy matches the
registers of the two designs by name and proves every partition between
matched points unbounded with abc pdr. Its sat strategy was not used,
because it passed register faults that reach the outputs. A register that
differs only while nothing reads it would cut the proof at a false
difference, so ``dv/mutants/unmatched.tsv`` lists, per mutant, the state
kept out of the match. Leaving a net out of the match merges partitions and
never drops an output from the comparison. A module whose mutated line is
built only for some parameters is proved at the parameters given for its
row in ``dv/mutants/parameters.tsv``.

A fault in a reset value leaves one register different in every state
before its first load, so eqy cannot close. The script then builds a miter
of the two modules with Yosys, starts both copies from the state after
reset with every register that has no reset at zero in both, and proves
with abc pdr that no input sequence makes an output differ. The run fails if
neither proof closes. Both proofs were checked to fail on faults that the
tests kill or that reach the outputs (a stuck ``end_pending`` and an
inverted ``row_tag`` in the row scan under eqy, a wrong line length in the
framer under the miter).

Every result must match the outcome that the table gives for its row. A row
that the table lists as ``survived`` is a known issue of the Release
notes, in the same way as a known test failure, and it is run and counted. Any other
survivor, a listed survivor that is killed or proved, more than two waived
rows, more than two rows that are neither killed nor proved (waived and
survived rows together), a row that could not run and a proof that does not
close all fail the target. The last line gives the counts of the whole
table. With rows 3 and 34 waived and row 32 survived, three rows are
unresolved, so the target fails on the current table.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``TSH_MUTANT_WORK``
     - ``build/mutants``
     - Folder of the copies, the builds, the logs and the proofs
   * - ``TSH_MUTANT_JOBS``
     - the number of cores
     - Build jobs and parallel test runs
   * - ``TSH_MUTANT_TIMEOUT``
     - 1800
     - Wall-clock stop of one test in seconds, for a hung simulator. The
       testbench's cycle watchdog decides a test that runs too long
   * - ``TSH_PROOF_TIMEOUT``
     - 600
     - Wall-clock limit of each of the two proofs in seconds

Results
-------

To choose the tests of rows 1 to 30, each mutant was first run against the
unit's own testbench, or else against a list of up to 33 default-build
top-level tests in order, until one failed, and the first test that failed
was named in the table. A mutant that passed all of them is a survivor, and
a survivor that a later test kills names that test.

.. list-table::
   :header-rows: 1

   * - Class
     - Mutants
     - Killed
     - Proved
     - Waived
     - Survived
   * - Control
     - 18
     - 16
     - 1
     - 1
     - 0
   * - Datapath
     - 20
     - 17
     - 2
     - 1
     - 0
   * - Total
     - 38
     - 33
     - 3
     - 2
     - 0

These are the counts that ``make mutants`` printed for the whole table on
the current RTL with ``TSH_MUTANT_JOBS=2``, in 6 minutes on a machine shared
with other builds (a load average of about 6 on 8 cores). An earlier whole
run of rows 1 to 35 took 37 minutes under a heavier load. Every named test
passed without a mutant, the three proofs closed and every result matched
the table, at that run with mutant 32 listed as survived. Row 32 was then
run alone (``dv/mutants/run_mutants.sh 32``) against ``short_frames`` 16
with the window-event check of the ingress checker and is killed, both on
the RTL of that check and on the RTL after the later rewrites of the
hold-off counters, the block job type, the functions, the names and the
comments. The same builds with
``+MUTANT=32`` fail ``truncated_long`` 7 sooner, after 29.5 us of simulated
time against 51.6 us, and without it pass that test, so the table names
it. The other rows were not run again for it.

The named tests were checked for cheaper kills. On the switched copy of
the default build at ``-O1``, the shortest top-level tests were run in
order of their processor time on the shared machine: ``first_frame_layout``
1 (about 4 to 5 s), ``en_clear`` 1 (7 to 9 s), ``short_lines`` 5 and
``long_lines`` 6 (about 12 s) and ``short_frames`` 16 (about 37 s). Rows 7,
14, 19, 21, 24, 29 and 30 (named test ``short_lines`` 5) ran the first two,
row 17 (``long_lines`` 6) the first three, rows 5 and 15 the first three,
and rows 1, 10, 22 and 27 all five. None of them failed with any of those
mutants, so every row keeps its test. Rows 6, 8 and 26 already name
``first_frame_layout`` 1 or ``en_clear`` 1. The proved rows 2, 11 and 23,
row 32, the rows of the max build (9 and 37) and row 33, whose
fault only a write error response reaches, were not checked.

Four mutants of the draw by unit shares passed every test that existed when
they were drawn and are killed by checks written for them. Mutant 9 (the
reset of the beat counter of a second vector record burst) is reached only
where a row has more than 128 blocks, so no default-build test can reach it.
Of the max-build tests only ``first_frame_layout`` 23 and ``pan`` 40 have
lines that wide. The first sends one frame, which reads no records, and the
pan gives the blocks of a row the same vector. It is killed by
``wide_objects`` 302, whose moving rectangles give the right half of a
4096-pixel frame different vectors. Mutant 15 (the vertical range limit of
the peak fit) is killed by ``pan`` 64, a vertical pan beyond the range,
whose peaks the fit must drop. Mutant 5 (the noise LUT of context 0 for
the statistics) is killed by ``hist_lut`` 65, which commits a new NOISE_LUT
with every frame. Mutant 28 (the statistics queue hold without the jobs in
flight) is killed by the statistics unit's proof in
``dv/formal/tsh_stats.sby``. No top-level input brings that queue within
four entries of its limit, because its entries come only from filtered
blocks, which arrive at most about one in ten clocks, so only the unit
proof with free inputs reaches it.

Row 9 resets the beat counter of the second burst of a vector row to its
last value, so the first second burst after reset stores every record one
word too early. Only rows wider than 2,048 pixels have a second burst. Since
blocks at rest are decided from the previous records, the first frame that
reads them is the second searched frame, which takes them for the rest test
alone, and ``wide_objects`` 302 passed with the shifted records. The
vector reader's checker (``tsh_matcher_vec_chk``) keeps its own beat count
of each burst and asserts the word of every beat, and kills the row in
``wide_objects`` 302 at the first beat of that burst.

Of rows 31 to 35, four are killed. Row 32 loads the window fields of the
decimated-luma writer at every write response instead of at the pop of
each row event. A ``frame_end`` pops in a clock without a response, and it
then carries the fields of the last response, which for a frame without a
window row are those of an earlier event. The correlation unit then takes
the end under an older tag and skips one change of table bank, which no
test has shown at the ports. The ingress checker keeps its own order of the
window events, a window row when line 128\ *r* + 127 of a frame with EN set
is emitted up to the right edge of its last window and a frame end when such
a frame ends early, and checks the tag, row, columns and ``last_row`` of
every ``row_ready`` and the tag of every ``frame_end`` against it. In
``short_frames`` 16 a frame of one window row is followed by frames cut to
at most three lines, which write no burst, and the first of their ends
carries tag 0 where tag 1 is due. In ``truncated_long`` 7 the end of the
third frame, cut after 60 lines, carries tag 0 where tag 2 is due.

Rows 31 and 35 change only the macros a RAM is built from, and row 31
passes the ``macros`` run, which checks the data of 24 shapes. The
``tiling`` run of ``make test-ram`` kills both, because the Memories
document fixes the macros of every shape. With row 31 every single-port
shape above 4,096 bits is a flip-flop array (2048 x 128 has no
macro where the table gives 8 ``fakeram_256x128``). With row 35 the 36 x 408
prediction store of ``tsh_ram_1r1w`` takes 18 macros where the table gives 7
``fakeregfile_64x64``, and the other 59 shapes keep their tiling. Row 33 is
killed by ``write_error`` 25, which had not been run against it. There the
SLVERR on tile and vector writes reaches the writers as OKAY, and the write
arbiter's order checker (``b_to_issuer``) fails on the first refused burst,
because the response code routed to the client differs from the one on
``m_axi_bresp``.

Rows 36 to 38 are killed as well. Row 38 fails the base case of the read
arbiter's proof (``tsh_axi_arb.sby prove``) at step 2 on
``slice_out_held``, because a granted vector read is stored with the
spectrum client's tag. Row 36 passes that base case, which is 4 clocks
deep, and fails its induction step, which is no result. The ``bmc`` task of
the same harness checks every property of the proof from reset for 32
clocks with abc bmc3, and it kills the row at step 10 on ``issued_owned``
of ID 7. The fault needs a full pool. The tree then gives its highest leaf,
which at 8 and at 32 IDs is a busy ID, so in a clock without a grant the
owner entry of a read in flight is overwritten with the cache client and
its tag. At 24 IDs the highest leaf is 31, outside the pool, so no entry
is written and the default build cannot show the fault. The first table
argued that only ``r_tag`` could differ, and only while ``r_valid`` is
low, which misses the full pool. Row 37 is built only at 32 IDs, which the
proof at 8 IDs cannot reach. It is killed by ``wide_objects`` 302 of the
max build. Every read beat is then taken as outside the pool and dropped,
and the arbiter checker (``r_to_issuer``) fails on the first one, a beat of
the decimated-luma client.

Survivors
---------

.. list-table::
   :header-rows: 1
   :widths: 6 24 70

   * - Id
     - Line
     - Outcome and reason
   * - 2
     - ``tsh_row_scan.sv`` 170
     - Proved equivalent by eqy (abc pdr, with ``row_open``, ``end_pending``
       and ``frame_active`` unmatched). The fault leaves ``row_open`` set
       after a line with ``eof`` that is not the eighth of its row, but that
       take also sets ``end_pending``, the frame closes in the next step,
       and nothing reads ``row_open`` until the next frame's first line
       writes it.
   * - 3
     - ``tsh_cache.sv`` 136
     - Waived. The fault sets ``forced_valid`` at reset instead of clearing
       it, so a lookup of the block in ``forced_block`` would be skipped. The
       cache document leaves lookups and reads before the first rotation
       after reset undefined, and that rotation's invalidation clears
       ``forced_valid``, so no defined lookup sees the reset value. A test
       would have to use the cache outside its specification, and the cache
       is too large for the miter.
   * - 11
     - ``tsh_matcher_rows.sv`` 76
     - Proved equivalent. The line only sets the default of the row
       descriptor, and every field of the descriptor is assigned after it.
       eqy (abc pdr) has closed it before, but in the recorded run it ran
       past the 600 s limit on a loaded machine, and the miter from reset
       proved it.
   * - 23
     - ``tsh_ingress_framer.sv`` 271
     - Proved equivalent from reset by the miter (abc pdr). The fault changes
       the reset value of ``last_beat``, and a frame start loads it before
       it is read: ``at_last`` is used only in the LINE and PAD states,
       which only a start reaches, and ``word_last`` is masked in the clock
       of the start.
   * - 34
     - ``tsh_ram_1r1w.sv`` 136
     - Waived. The fault writes the padding bits above the folded words as
       ones instead of zeros. The register-file macros have a bit write
       mask, and the mask of every padding bit is tied low, so no macro
       stores them, and the read lanes never select them. The Memories
       document fixes the masking but not the value on masked bits, so no
       specified behaviour can see the fault. eqy cuts the wrapper at every
       matched net of the macro models, which at the 240 x 18 shape of the
       row-above records gave 1,464 partitions at about 7 s each, and did
       not finish within the 600 s limit. The miter of the script needs a
       reset, which the wrappers do not have.
