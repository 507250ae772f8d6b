Reference tile cache
====================

The reference tile cache (``tsh_cache``) holds the parts of the previous
filtered frame that the candidate matcher and the MC fetch read. It is filled
from the reference buffer in DDR through the AXI arbiter and is invalidated at
every buffer rotation. Luma and chroma live in two separate groups, each with
its own tags, data banks and read port. The luma port is shared by the matcher
and the MC fetch, and the chroma port serves the MC fetch alone.

Lines
-----

A line holds one half-tile of one plane, four rows of 16 samples or 768 bits,
which is exactly three AXI beats. A luma line holds Y, and a chroma line holds
Cb and Cr interleaved over the same 16 x 4 pixels. A line is addressed by its
half-tile row ``hr`` (pixel row / 4) and tile column ``tc`` (pixel column / 16).
The upper half of a tile (even ``hr``) is beats 0 to 2 of the tile slot and the
lower half (odd ``hr``) is beats 3 to 5, so a whole tile is one six-beat read.
The slot layout and sample packing are defined in the interface specification.

Each line has a tag entry.

============  ==========================================================
Field         Meaning
============  ==========================================================
state         invalid, pending (fill in flight) or valid
errored       a beat of the fill returned SLVERR or DECERR
row, column   ``hr`` and ``tc``, less the class bits implied by the set
pin           block number of the newest block that needs the line
pinned        the pin has not yet been seen to lapse
rank          victim rank, refreshed by the sweep (see Victim choice)
============  ==========================================================

Block numbers
-------------

Inside the cache, block numbers count from zero at every rotation. Because
every line is invalidated at rotation, no pin outlives its frame and the pin
never wraps, so it is 17 bits wide for the largest frame. The pin and read
interfaces carry 8-bit block numbers, which do wrap. The cache keeps an 18-bit
count of the oldest block in flight, set to zero at rotation and advanced every
clock by the 8-bit distance between the new and the previous value of
``oldest``. A block number on a port is taken as this count plus its 8-bit
distance ahead of the copy of ``oldest`` that is registered beside the count, which is unambiguous because fewer than 128
blocks are ever in flight and every block named on a port is still in flight. A
band line stays resident for a whole block row, up to 256 blocks, so an 8-bit
pin compared directly would alias and show a lapsed line as pinned. Blocks that
pass through without a lookup still advance ``oldest`` and are counted.

Groups and set mapping
----------------------

A line's class selects the data banks it occupies, so the class bits are part
of the set index. Luma has four classes (``hr`` mod 2, ``tc`` mod 2) and chroma
two (``tc`` mod 2). The rest of the index is skewed by row, so a band of lines
across the frame spreads evenly over the sets and the lines of one footprint
fall into few of them. With ``S`` sets in a group:

* luma: set = class x S/4 + ((tc / 2 + 4 x (hr / 2)) mod S/4), class = 2 x (hr mod 2) + (tc mod 2)
* chroma: set = class x S/2 + ((tc / 2 + 4 x hr) mod S/2), class = tc mod 2

Divisions are by powers of two. The tags of a group are held in one class bank
per class, each with the S/4 (luma) or S/2 (chroma) sets of its class. The
index within a bank depends only on ``tc`` / 2 and on ``hr`` / 2 (luma) or
``hr`` (chroma), so the four lines of a luma quad, two tile columns from an
even one by two half-tile rows from an even one, share one index in the four
luma class banks. CACHE_KB sets the group sizes as follows.

========  ===========  ==========  ============  ===========  ========================
CACHE_KB  Luma lines   Luma sets   Chroma lines  Chroma sets  Most lines of one
                       x ways                    x ways       footprint in a set
========  ===========  ==========  ============  ===========  ========================
16        128          8 x 16      32            2 x 16       16 luma, 15 chroma
32        256          16 x 16     64            4 x 16       8 luma, 10 chroma
64        512          32 x 16     128           16 x 8       4 luma, 5 chroma
128       1024         64 x 16     256           32 x 8       2 luma, 3 chroma
========  ===========  ==========  ============  ===========  ========================

The last column is the bound that deadlock freedom rests on (see Pins). For
luma it counts every line that any vector in range can reach from one block,
and for chroma the three chroma regions of a block placed anywhere in range.
At CACHE_KB 16 a chroma set holds every line of one column parity. The MC
region places at most 8 lines in it (2 columns by 4 half-tile rows), the seam
at most 4 and the zero-vector region, which is aligned to the block, at most 3,
so the bound is 15 and fits the 16 ways. The bound holds at every size, and
only a client region larger than the matcher sends can fall back as described
under Oversized footprints.

Footprints and lookups
----------------------

A block's footprint is every line its consumers will read.

=========  ===========  ================================================================
Group      Looked up    Regions
=========  ===========  ================================================================
luma       at prefetch  the MC region (20 x 10) at every candidate and every refinement
                        offset, the zero-vector region and the top seam (20 x 5) at the
                        vector of the block above
chroma     at decision  the top seam (20 x 5) at the vector of the block above, the MC
                        region (20 x 10) at the final vector, and for fallback blocks the
                        zero-vector region
=========  ===========  ================================================================

Each group receives its lookups in block order. The prefetch is in order by
construction. Decisions must reach the chroma group in block order, although
the matcher interleaves two blocks. A lookup raises the line's pin to the
requesting block's number and never lowers it, so a lookup that arrives out of
block order leaves the line pinned for the younger block. Deadlock freedom
still needs each group's lookups in block order (see Pins). Overlapping
regions of one block name the same line several times, and the repeats are
dropped (see Duplicate lines). The matcher and the MC fetch read a line only
after its lookup has completed, and every read must hit a valid line pinned
for its block.

A lookup region is clamped to the frame before lines are chosen, so it covers
the lines from (clamp(x) / 16, clamp(y) / 4) to (clamp(x + width - 1) / 16,
clamp(y + height - 1) / 4), each coordinate clamped to the frame. A region of
zero width or height completes without touching a line. ``ready`` is asserted
in the clock in which the last line of the region has been decided, and the tag
writes of that decision land at the end of the next clock, before any read that
follows the lookup reaches the tags.

Walk order
~~~~~~~~~~

A region is walked in steps, and every step reads a fixed number of sets from
each class bank of its group (see Groups and set mapping).

=======  ===========================  ==============================  ===============
Group    Step (tile columns x         Sets read per class bank        Lines per step
         half-tile rows)
=======  ===========================  ==============================  ===============
luma     4 x 2                        2                               8
chroma   2 x 2 (CACHE_KB 64 and 128)  2                               4
chroma   2 x 1 (CACHE_KB 16 and 32)   1                               2
=======  ===========================  ==============================  ===============

A step starts on an even tile column and, where it spans two half-tile rows,
on an even half-tile row, so both halves of a tile always share a step. The
luma step holds two quads, and the four lines of a quad share one set index
in the four luma class banks. The two quads fall on adjacent indices, which
differ at every size. A two-row chroma step holds lines whose indices differ
by 4, which differ only where a chroma class has 8 or more sets, so the
smaller chroma groups take one row per step.

Steps go from the region's first tile column to its last, then down by one row
of steps. Within a step the lines are decided in order of tile column, upper
half first, and a line that misses allocates together with the other half of
its tile when that also misses. Lines adjacent in one tile row, or whole tiles
in order of tile column, are therefore allocated in consecutive clocks unless
a step boundary, a hit or a grant to the other group comes between them.

Duplicate lines
~~~~~~~~~~~~~~~

Each group remembers the clamped boxes of the last regions of the block it is
looking up, eight for luma and two for chroma. A line inside a remembered box
was looked up by an earlier region of the same block, so it is dropped from its
step and neither pinned again nor allocated. Its pin already names the block,
and an earlier region completes before the next one is taken. A region that
lies inside one remembered box is walked as a single empty step. The boxes
are forgotten when a lookup of another block is taken and at rotation. A block
with more regions than remembered boxes looks some lines up twice, which only
repeats the pin update.

Lookup clocks per block
~~~~~~~~~~~~~~~~~~~~~~~

The first step of a region is read in the clock in which ``valid`` is taken,
the last step is decided one clock after it is read, and the matcher presents
the next region in the clock after ``ready``. A region of n steps therefore
occupies its pin interface for n + 1 clocks when no step allocates more than
one line or tile, and each further allocation in a step adds a clock.

A luma candidate region is the union of the MC regions within REFINE_REACH
(3 half-pels) of the candidate, 23 x 13 pixels. It touches at most 3 tile
columns and 4 half-tile rows, which is one step across and at most 3 steps
down. The seam region (20 x 5) touches at most 3 tile columns and 2 half-tile
rows, at most 2 steps. The prefetch sends 9 luma regions per block, one per
candidate slot (the zero vector is one of the candidates) and the seam. The
worst case is 8 x 3 + 2 = 26 steps and 26 + 9 = 35 clocks, against the 39.5
clocks that a block gets at the 1080p480 raster. Overlapping regions reach it
too, because duplicate lines are dropped but an empty step still takes its
clock. Eight candidates 3 half-pels apart that start on an odd half-tile row
take 3 steps each. Only a region inside one remembered box collapses to a
single step. Measured in lines, the regions of a block reach at most
8 x 12 + 6 = 102 lines and lie in a box of 8 tile columns by 15 half-tile rows
(120 lines).

A chroma MC or zero-vector region (20 x 10 from an even column) touches at
most 3 tile columns and 4 half-tile rows, and the chroma seam at most 3 tile
columns and 2 half-tile rows. At CACHE_KB 64 and 128 that is at most
2 x 3 + 2 x 3 + 2 x 2 = 16 steps and 19 clocks per block, and at 16 and 32
2 x 4 + 2 x 4 + 2 x 2 = 20 steps and 23 clocks.

Allocations are limited to one line or one tile per group per clock, and
only one group allocates in a clock. A block whose footprint
misses entirely, such as every block of the first block row after a rotation,
needs at least one clock per missing tile. The luma footprint of such a block
can miss up to 102 lines, 51 clocks or more, and a candidate region that
misses entirely adds up to 6 clocks to its 3 steps. The matcher absorbs these
blocks in its PREFETCH_BLOCKS queue. In the steady state of a pan a block
allocates the few tiles that enter its band. The lookup clocks per block
measured by the cache unit testbench are given under Verification status.

Pins
----

A line is pinned while its pin is not older than the oldest block in flight.
Retiring a block therefore costs nothing, because the oldest number moves on
and the pins behind it lapse. A pending line is never a victim, whatever its pin.

The tag entry keeps a pinned bit beside the pin. A lookup sets it, and a sweep
that visits one set per clock clears it once the pin is older than the oldest
block. A lapsed pin can therefore hold its line for as many clocks as the group
has sets, which only delays an eviction. When a lookup stalls on a full set,
the sweep visits that set every clock from the next clock on, so the stalled
lookup sees pins lapse within three clocks of the blocks retiring.

If no way of the set can be evicted, the lookup stalls until older blocks
retire. A block waits only on older blocks, because its lookups in each group
follow those of older blocks and its reads need only its own lines. The oldest
block in flight can therefore always finish, and once every block older than a
stalled lookup has retired, only the stalled block's own lines are pinned. That
block can always allocate when its footprint places no more lines in a set than
the set has ways, which is the bound in the table under Groups and set mapping.

Victim choice
-------------

A victim is chosen from the unpinned, non-pending ways of the set in this
order:

#. An invalid way.
#. A line that neither the rest of the current block row nor the next block
   row can reach.
#. A line below the reach of the next block row.
#. A line only the next block row needs.
#. A line the rest of the current block row needs.

Within each of the last three classes a line in the right half of the frame
goes first, and for the current row a line in the right half of what is left of
it. This approximates the largest column first. Between equal ranks the lowest
way is taken.

The cache learns the reach from the lookups themselves. Each group follows the
position of the newest block it has looked up, stepping a block column and
block row counter by the distance between block numbers, and it records the
topmost and bottommost half-tile row of every lookup relative to the block row.
The reach of the current block row spans the union of these extents over the
current and the previous block row, and the next block row's reach is the same
span two half-tile rows lower. The rest of the current row can reach only
columns from the leftmost tile column that the newest block has looked up. The
sweep writes each line's rank from its row and column and these bounds. A line
is allocated with the most protected rank until the sweep reaches it.

This differs from the trace model, which knows every footprint of the frame in
advance, orders dead lines by age and orders live ones by exact column. The
traffic figures under Replacement trace were measured on the model's rule and
not on the RTL.

Misses, MSHRs and fills
-----------------------

A miss allocates the victim (state pending, pin set to the requester) and a
fill line, the record that follows one line through its fill. A lookup that
finds its line pending only updates the pin. Nothing is attached to the fill
line, and the reader waits for the line to become valid. Only missed lines are
allocated, so no line outside a footprint is fetched.

Lines that are contiguous in DDR are fetched as one read. In the reference
tile layout of the interface specification, the 16 lines of one plane in one
tile row and one 4 KiB page lie back to back, in the order upper half, lower
half, next tile column. Line (``hr``, ``tc``) has the position
k = 2 x (``tc`` mod 8) + (``hr`` mod 2) within its page, at byte 96k of the
plane's run. The read issue stage keeps one open read for each group. An
allocation joins the open read of its group when all of the following hold:

* it is in the same tile row (``hr`` / 2) and page (``tc`` / 8),
* its first line has the position one above the open read's last line,
* the read then holds no more than 8 lines (24 beats).

A whole tile (both halves allocated in one clock) joins as two lines. An
allocation that does not join closes the open read and opens a new one. An
open read also closes when it holds 8 lines or its last line has position 15,
and when it has waited its group's limit:

=======  ================================================
Group    Closed after
=======  ================================================
luma     8 clocks without a join, or 32 clocks open
chroma   4 clocks without a join, or 8 clocks open
=======  ================================================

The luma limits let a run grow over the windows of a lookup and over the
lookups of one block, which come a few clocks apart, while the first line
still lands before its block is searched (PREFETCH_BLOCKS blocks of 39.5
clocks leave about 40 clocks beside the 128-clock latency and a 24-beat
transfer). Chroma is looked up at the decision and read soon after, so its
reads close as soon as one lookup stops extending them. The limits do not
depend on the request queue, so a read never waits behind reads that closed
after it.
Only one read enters the queue in a clock. A read closed by an allocation
goes first, otherwise luma before chroma, and a read that is not taken stays
open for the next clock.

The longest read is therefore 24 beats (four whole tiles), never crosses a 4
KiB boundary, and carries only allocated lines. The cache keeps no more than
MAX_OUTSTANDING_READS - 2 of its own reads in flight, the share that the
arbiter gives the pixel class.

The cache has MAX_OUTSTANDING_READS MSHRs, one per read, and
3 x MAX_OUTSTANDING_READS fill lines, at most 64, shared by both groups. An
MSHR is taken when a read opens and freed at its last beat (RLAST). The MSHR
holds the read's current fill line and its beat phase (0 to 2), and its index
is the read's ``ar_tag``. The line count is kept with the open read and then
travels in ``ar_len``, and the MSHR needs no first fill line because the
current one starts there. A fill line holds the line's group, set,
way and address, its error bit, its written row pairs and a link to the next
fill line of its read. Beat phase 0 of a line follows phase 2 of the line
before, and the current fill line then moves along the link. A fill line is
freed in the clock after its last row is written to the banks, and it can be
allocated again at once, because its link is read at its last beat, before
its rows reach the banks.

The tags see one or two free entries (``mshr_one``, ``mshr_two``) when that
many fill lines are free and an MSHR is free beyond the one that the
allocation in the read issue stage may take. The MSHRs then cover the
MAX_OUTSTANDING_READS - 2 reads in flight and the two open reads.

Two limits bound the fill rate. A line holds its fill line for about 140
clocks at 128 clocks of latency, plus up to 32 clocks in an open luma read,
so 64 fill lines allow 0.37 lines a clock. A read holds its ID from AR to
RLAST, about 128 + 3L + 3 clocks for a run of L lines, and the cache keeps
at most MAX_OUTSTANDING_READS - 2 reads in flight. That is the tighter
limit. At the 1.4 to 1.5 lines a read of the measured pans, 22 reads allow
about 0.23 lines a clock, 2.2 frame sizes of 1920 x 1080 (64,800 lines) at
39.5 clocks per block, and the 8-read build about 0.062 lines a clock, 0.6
frame sizes. A 1080p480 pan reads 1.19 to 1.33 frame sizes, so the 8-read
build holds the input off on it.

Beats of different IDs can interleave and return in any order. Within one
read they come in address order. Each fill line assembles its own rows from
its beats. Completed rows go through the fill buffer into the banks that the
current read leaves idle. R is never held off, so a read is held off for one
clock whenever the fill buffer is full. A line becomes valid, and its fill
line is freed, in the clock after its last row is written to the banks, not
at RLAST.

A beat with SLVERR or DECERR marks only the line that the beat belongs to. The
other lines of the read complete clean if their own beats are OKAY, and each
errored line enters the error table on its own completion (see Errors).

Errors
------

A fill with SLVERR or DECERR on any beat completes with the line marked
errored, and its address enters the per-frame table of errored lines (16
entries) in the same clock. Every lookup checks the table first, so an address
that failed once in a frame is reported as errored for the rest of that frame
even after the line is evicted and a clean refetch would succeed. A listed line
is neither pinned nor fetched. A block reading an errored line, or an address in
the table, receives the error mark for that read. A block that read the line
before the failing fill completed keeps its clean data, which happens only when
an address that once filled cleanly fails on a later refetch in the same frame.
When the table is full, a further error sets pass-through and every later
lookup of the frame returns the error mark without a fill.
``error_table_full`` is high from that clock to the next rotation.

``ref_read_error`` pulses once for every line whose fill completes with an
error. Two lines can complete in one clock, so pulses queue and are separated
by at least one clock.

A read returns the error mark, without waiting for pending lines, when any line
it touches is in the table, when the frame is in pass-through, when its block
fell back (see Oversized footprints), or when a line it touches is not
resident. The last case is a protocol error of the client, which the bound
checker reports.

Rotation
--------

Rotation waits until every block of the old frame has retired, every MSHR is
free and every read ID has returned, then invalidates every line, clears the
error table and pass-through, and restarts the block numbers. The wait is
needed because a block can retire without reading every line it looked up (a
refinement offset that the search never evaluates), so a fill can still be
outstanding after the last retirement and would otherwise land in the new
frame.

While ``request`` is high, no new lookup is accepted. The cache waits until
``oldest`` equals ``first_seq`` and both lookup pipelines, both read ports and
the fill path are idle. In that clock it invalidates, takes WIDTH, HEIGHT,
``tile_pitch_log2`` and ``ref_rd_base`` from ``ctx.ctx[tag]``, sets the oldest
count to zero and raises ``done`` for the next clock. ``request`` is ignored in
the clock of ``done``. Lookups and reads before the first rotation after reset
are not defined.

Oversized footprints
--------------------

A lookup that finds no evictable way in a set, while its block is the oldest in
flight and every way of that set is pinned, can only be waiting on its own
block. After the lookup has stalled there for three clocks with its block the
oldest, so that the sweep has refreshed the set's pins, the lookup completes without placing its
remaining lines and the block is marked as fallen back. Every later lookup of
that block completes at once, and every read of the block returns the error
mark, so the block passes through unfiltered like a block with a read error.
The mark is cleared at rotation. Only the oldest block can fall back, so one
mark is enough. The associativity bound makes this path unreachable for the
regions the matcher sends at every size, and it remains as a guard against
larger client regions.

Lookup pipeline
---------------

===========  =====  ==============================================================
Stage        Clock  Action
===========  =====  ==============================================================
tag read     t      read the sets of the step, compare the tags, check the error
                    table and the remembered boxes
decide       t + 1  hit, merge or miss per line, victim choice, MSHR allocation
tag write    t + 2  write the entry (allocation) or the pin fields (hit or merge)
===========  =====  ==============================================================

The pipeline follows these rules. How the RTL keeps them is described under
Lookup steps.

* The tag write of a clock is forwarded, by line address, to the decide stage
  and into the snapshot taken by the tag read stage in the same clock. A way
  that is being allocated is no longer a hit for the line it held. Without
  this, two lookups to one set in consecutive clocks choose the same way.
* A hit or merge writes only the pin fields. A fill that completes on the same
  entry in the same clock keeps its state.
* Fill completions are not forwarded to the lookup. The decide stage can then
  only see a line as still pending, which is safe.
* A step that stalls in the decide stage reads the states, pins and ranks of
  its sets again every clock, or it would wait on pins and pending states that
  have since cleared. Its hits change only through the group's own
  allocations, which are forwarded into them every clock.
* Duplicate lines are dropped only against regions that have completed.
* A lookup write to an entry wins over the sweep. The sweep clears the pinned
  bit of a lapsed pin only where no tag write lands on the entry in the same
  clock, or it would unpin a line that a lookup has just pinned or allocated.
* The read port probes the sets of its lines again in every clock in which the
  read waits in the tag stage, so the result it hands to the bank stage is
  that of the clock in which it moves on. A completion of that clock counts as
  done. Without this, a read held behind another read keeps a line pending
  whose completion has already passed, and waits for ever.
* In the bank stage a line's wait is cleared by the completion of its set and
  way, and the errored bit of that completion joins the read's error mark. The
  errored bit of a completion in the probe clock joins it too, because the
  table entry of that completion is not yet visible to the table check.
* The read port is held off while the fill buffer is full.

Microarchitecture
-----------------

==========================  =====================================================
Module                      Contents
==========================  =====================================================
``tsh_cache``               rotation, block count, fallback mark, error pulses
``tsh_cache_walk``          region clamp, steps and remembered boxes (per group)
``tsh_cache_tags``          tag entries, lookup pipeline, victims, sweep
``tsh_cache_probe``         tag read and compare of one set for a read port
``tsh_cache_wait``          completion compares, wait and error marks of a read
``tsh_cache_reach``         block position and reach bounds for the ranks
``tsh_cache_error_table``   table of errored lines and pass-through
``tsh_cache_mshr``          MSHRs, read issue, beat assembly, completions
``tsh_cache_fill_buffer``   row pairs waiting for idle banks (per group)
``tsh_cache_banks``         data banks through the RAM wrappers (per group)
``tsh_cache_luma_port``     luma read port for the search engine and the MC fetch
``tsh_cache_chroma_port``   chroma read port for the MC fetch
``tsh_cache_assemble``      20 x 5 region from the bank rows, with edge clamping
``tsh_cache_pkg``           line, step and set mapping, clamp and priority encoders
==========================  =====================================================

Lookup steps
~~~~~~~~~~~~

Tags are held in flip-flops in one class bank per class. A step has one slot
per line position, eight for luma and four or two for chroma, and each slot
reads the tag entries of one set from its class bank through a multiplexer.
A stalled step also reads the states, pins and ranks of the same sets again
in the decide stage. Only these sets, the set of the sweep and the sets probed
by the read ports are read in a clock, instead of every set of the group.

The walker presents the first step of a region straight from the clamped pin
inputs in the clock in which ``valid`` is taken and holds later steps in a
register. A step waits in the tag read stage while the decide stage stalls and
is compared again every clock. In the decide stage every slot classifies its
line as dropped (outside the region or inside a remembered box), listed (in
the error table, or the frame in pass-through, or the block fallen back), hit,
merge or miss, and every slot computes the victim of its set from the live tag
state with the tag write of the clock applied. The lowest slot with a miss
allocates, together with its tile partner in the same step when that also
misses with a victim and a second MSHR is free. Slots are ordered by tile
column and then by half-tile row, which gives the walk order above. Only one
group allocates in a clock. When both ask, the grant alternates. A step stays
in the decide stage while misses remain. The tag write stage writes the pin of
every hit and merge and the entries of the allocated lines.

A stalled lookup on a full set names that set to the sweep, which visits it
every clock from the next clock on. The fallback of Oversized footprints counts
its three clocks on the same set and only in clocks in which the stalled block
is already the oldest, so the sweep has cleared the pins of the blocks that
retired before the count can end.

A table of the ways decided for each block was considered for the read ports.
It needs an entry for every line position of the footprint box of each block in
flight (120 lines of 4 bits per luma block), and it would bound both the number
of blocks in flight and the shape of a block's footprint, which the pin
interface does not bound. The read ports therefore read the sets of their own
lines, as described under Read ports.

Data banks
~~~~~~~~~~

A bank word holds two rows of eight samples, the even row in the low half. Bank
(p, c) of luma holds row pair p = (row / 2) mod 4 and column group
c = (column / 8) mod 4, so its class is fixed and the word of a line is
(set mod 2^q) x ways + way. Chroma banks are indexed by the row pair within the
line and the column group in the same way. A 20 x 5 luma read touches at most
three row pairs and four column groups and is read in one clock. A 20 x 5
chroma read is read as one access per half-tile row it touches, because two
row pairs of one bank belong to different lines. At CACHE_KB 16 a chroma set
holds every line of its column parity, so an access is split again into two
column ranges.

Luma banks are built on ``tsh_ram_sp`` and chroma banks on ``tsh_ram_1r1w``.
The table gives the shapes and the macros that the wrappers choose.

========  ===============  ==============================  ===============  ===============================
CACHE_KB  Luma bank        Luma macros (16 banks)          Chroma bank      Chroma macros (8 banks)
========  ===============  ==============================  ===============  ===============================
16        32 x 192         5 ``fakeram_32x46`` each        16 x 192         flip-flops
32        64 x 192         7 ``fakeram7_64x28`` each       32 x 192         5 ``fakeregfile_32x46`` each
64        128 x 192        3 ``fakeram7_128x64`` each      64 x 192         3 ``fakeregfile_64x64`` each
128       256 x 192        3 ``fakeram_256x64`` each       128 x 192        3 ``fakeregfile_128x64`` each
========  ===============  ==============================  ===============  ===============================

The partial rows of the MSHRs (256 bits each) are a ``tsh_ram_1r1w`` of
MAX_OUTSTANDING_READS words, which is 6 ``fakeregfile_32x46`` at 24 and 32
reads and flip-flops at 8. The default build holds 500,352 bits of macros for
the cache data and partial rows. The tags (40 bits per luma line and 41 per
chroma line, 25,728 bits in the default build) are flip-flops.

Fills
~~~~~

The arbiter's R beats enter a two-clock assembly path. In the clock of the beat
the MSHR named by the tag gives the current fill line and the beat phase, and
the read's partial row is read. In the next clock phase 0 of a line is stored
as the partial row, phase 1 completes row pair 0 and leaves half a beat, and
phase 2 completes row pair 1. The partial row belongs to the MSHR, because the
lines of a read take their beats one after the other. A partial row written
in one clock is forwarded to a beat of the same read in the next. Completed
row pairs (384 bits) enter the fill buffer of their group, four entries for
luma and two for chroma.

A luma row pair is written to its two column banks in a clock in which the read
port does not use them. The lowest such entry drains, one per clock. A push may
take the entry that drains in the same clock, and the read port is held off in
any clock that starts with the buffer full, so the buffer never overflows.
Chroma banks have their own write port, and the chroma buffer drains every
clock. A drained row is reported back to its fill line a clock later, and the
line completes when both row pairs are back. Rows of one read may drain out of
order, so the lines of one read may complete in any order.

Allocations reach the read issue stage one clock after the lookup's decision.
In that clock an allocation is compared with the open read of its group and
either joins it (the previous last fill line is linked to the new one) or
takes a free MSHR and opens a new read. The address of a read is formed when
it opens, as ``ref_rd_base`` plus the line offset of the interface
specification, and kept with the open read. A closed read enters a queue of
MAX_OUTSTANDING_READS entries with ``ar_len`` set to three times its line
count less one. ``ar_valid`` is raised only while fewer than
MAX_OUTSTANDING_READS - 2 reads are in flight and is held until ``ar_ready``.
The cache is idle for rotation only when no read is open.

Read ports
~~~~~~~~~~

===========  =====  ===============================================================
Stage        Clock  Action
===========  =====  ===============================================================
request      c      taken on ``req_valid`` and ``req_ready``, MC fetch first
tag          c + 1  clamp, probe the sets of the lines, check the error table
bank         c + 2  wait while a line is pending or the fill buffer is full, read
data         c + 3  select rows and columns with edge clamping
response     c + 4  ``rsp_valid`` for one clock
===========  =====  ===============================================================

The tag stage clamps the region as a lookup does, and the read touches only
the lines between its clamped corners. At the last tile column or half-tile
row of the largest frame, the lines beyond the region must not wrap to column
or row 0, so the port forms them one bit wider than a line address.

The tag stage reads, for every line of the read, the tag entries of the line's
set and compares them with the line (``tsh_cache_probe``). A luma read touches
at most 3 tile columns by 2 half-tile rows, so at most two of its lines share
a class bank (the first and third column), and the port has two probes per
class bank, eight in all. A chroma access touches one half-tile row of at most
3 tile columns and has two probes per class bank, four in all. The probe
returns the way, whether the line is resident, pending or errored, with a
completion of the same clock counted as done and its errored bit added. A read
held in the tag stage is probed again every clock. The bank stage keeps the
set and way of every line, clears a line's wait when a completion names them
and adds that completion's errored bit to the read's error mark, so it needs
no tag state while it waits. A waited line is pinned and pending, so its way
cannot be allocated to another line while the read waits.

The luma port takes one read per clock. ``read_mc`` wins when both clients
request, and ``read_match.req_ready`` is low in that clock. A read that waits in
the bank stage holds the stages behind it and deasserts ``req_ready``. The
chroma port passes each access through the same stages, so a chroma read
normally responds five clocks after it is taken and takes a new request every
second clock. Both ports respond in request order.

Checker
~~~~~~~

``tsh_cache_chk`` is bound to every ``tsh_cache`` by ``tsh_cache_binds``. It
checks that no line or pin survives rotation, that rotation waits for fills,
that every clean read touches only valid lines pinned for a block still in
flight, that a read finds every line of its region resident unless the line
is listed, the frame is in pass-through or the block fell back, that the sweep
releases every lapsed pin of the set it visits, that an
address has at most one line, that pending lines and busy fill lines match,
that a read request is a run of lines of at most 24 beats within one page,
that every R beat belongs to an outstanding read and RLAST comes exactly on
its last beat, that no tag is reused while outstanding, that reads in flight stay within
MAX_OUTSTANDING_READS - 2, that the fill buffers never overflow, that no
single-port bank is read and written in one clock, that only the oldest block
falls back, that the clients hold their requests stable until they are taken,
and that outputs are known. It
covers a full set of pinned ways in either group, all fill lines busy, a
six-beat read, a 24-beat read, a merge into a pending line, the error table overflowing, a rotation
requested with fills in flight, a fallback and a full luma fill buffer.

``tsh_cache_mshr_chk`` is bound to every ``tsh_cache_mshr`` by
``tsh_cache_binds`` as well. It keeps a reference of the allocations
(``tsh_cache_mshr_ghost``) that records, for every fill line, the line it was
allocated for and, until its last beat, the MSHR and place in the read that
own it. Against it the checker states the MSHR properties in the structure
above, where one MSHR serves a read of up to 8 lines and each line has a fill
line of its own. Until its last beat every busy fill line is on the chain of
exactly one busy MSHR, every read request covers exactly the lines of its
MSHR, and no cache line is held by two busy fill lines. Every R beat is
steered to the current fill line of the MSHR named by its tag, and every row
pair pushed to a fill buffer and every completion carries the group, set, way
and address of the line that its fill line was allocated for. The rules that
the tags, the arbiter and the fill buffers keep towards the MSHRs are checked
there as well. The same properties are proved to a bound of 8 clocks by the
SymbiYosys harness ``tsh_cache_mshr`` (see the verification document, section
Formal proofs).

Protocol models
---------------

The protocol is model-checked in Murphi with rumur before the RTL is written.
``make model`` generates each verifier, compiles it with ``cc -O2 -mcx16``,
runs it with a five-minute time-out and fails on any error trace, time-out or
missing tool. Both models run at the smallest sizes at which requests collide.
On the shared build machine the message model took 216 seconds. The
pipeline model took 264 seconds with the machine loaded far beyond its cores,
which is close to the time-out.

================================  ====================================================  ==========
Model                             Size                                                  States
================================  ====================================================  ==========
message (``tsh_cache_msg.m``)     2 sets x 2 ways, 4 line addresses (3 in one           5,519,352
                                  set, 3 contiguous in one tile row, 2 of them
                                  forming a tile), 3 fill lines, 2 MSHRs, 2 IDs,
                                  2 blocks per frame both in flight, 2 lines per
                                  footprint, 3-beat lines, reads of up to 3 lines
                                  (9 beats), 1 error-table entry and 2 addresses
                                  that may return SLVERR
pipeline (``tsh_cache_pipe.m``)   the same sets and addresses, one slot per set in      730,522
                                  a lookup step, regions of one or more steps,
                                  2 MSHRs, 1 ID, 2 blocks, lines of 2 rows
                                  delivered one row per beat, 2 banks, a 2-row
                                  fill buffer, a read port with a tag stage and a
                                  bank stage
================================  ====================================================  ==========

The message model is asynchronous. Every lookup, read close, read issue,
beat, line read, retirement and rotation is a separate step, and a message
that a state does not expect is an error. A block may also retire without
reading a line it looked up. An allocation joins the open read when it
continues the run, and the open read may close at any step, which covers
every wait rule of the read issue stage. The pipeline model is one rule per clock whose inputs
(a lookup step that may end its region, a beat, a read leaving any bank idle)
are chosen freely, with only the stalls and forwarding listed under Lookup
pipeline. A step places at most one line in each set, decides every hit at
once and allocates one line a clock, and a line that an earlier region of the
block has decided is dropped from it. A new region is taken only once the
last step of the one before has been decided, and a block is read only once
its lookups are complete. Both models check:

* Ownership. No line is evicted or refilled while pinned or pending, every
  looked-up line stays resident until it is read, an address has at most one
  line, and a pending line always has its MSHR.
* Data. A read returns the fill of its own address in the current frame (row by
  row in the pipeline model), and an address that returned an error in this
  frame is never read as clean.
* Responses and order. No beat arrives without an outstanding read or after
  RLAST, every beat reaches the MSHR of its own line, RLAST comes exactly on the
  last beat of the tag's line, no ID is reused while outstanding,
  the ID pool matches the reads outstanding, and no fill row is left over at
  rotation.
* Deadlock. A state with no enabled step other than idling is an error. Every
  step other than rotation advances a bounded count within the frame, so a model
  free of deadlock always reaches the next rotation.

The following were decided to write the models. Victim choice in the message
model is free among the evictable ways, which covers any policy. The pipeline
model takes the lowest evictable way. SLVERR is offered on the first beat of
each line only, because the cache ORs the responses of a line's beats. Lapsed
pins are cleared at retirement, which keeps the state space small. The
pipeline model compares tags in the tag read stage and reads pins and states
live in the decide stage, as the RTL does.

The models leave out the following.

* The message model had to be cut to 2 blocks per frame and 2 lines per
  footprint, because with 3 and 3 it ran past five minutes. A new block starting while
  an older one retires, with a third still in flight, is not covered. Its reads
  hold at most 3 lines of one run, so the 8-line limit, the page end and the
  two groups' open reads are not covered, and a run of two whole tiles is not
  possible at this size.
* The pipeline model had to be cut to 2-row lines, one read ID and no SLVERR.
  With two IDs, or with SLVERR on one address, it ran past five minutes. It has
  no six-beat reads and no error table, so errored fills, the table and
  pass-through are covered by the message model and the cache unit tests
  only.
* The pipeline model clears lapsed pins at retirement instead of running the
  sweep. With the sweep as a rule it ran past five minutes, so the rule that
  a lookup write wins over the sweep is checked by neither model.
* Neither model uses scalarsets or a liveness property. Symmetry reduction gave
  more states than it saved here, and the liveness pass alone ran past five
  minutes. Progress is checked as freedom from deadlock, as described above.
* The luma and chroma groups are modelled as one group with in-order lookups.
  The two groups share no state other than the ID pool.
* Banks are modelled per row only, without column groups, and a beat carries
  exactly one row, so the partial-row assembly inside an MSHR is not checked.
* The arbiter is reduced to the ID pool, without its priorities and its other
  readers.

Counterexamples and directed tests
----------------------------------

Each counterexample was found on an earlier version of a model, or by reverting
a rule in the current one, and led to a rule above. Each becomes a directed
test of the cache unit testbench.

====  ========  ======================================  ====================================  ===========================================
Case  Model     Failing case                            Rule                                  Directed test
====  ========  ======================================  ====================================  ===========================================
M1    message   Block 1 misses line 2, then block 0     A lookup never lowers a pin, and      Block n + 1 pins a chroma line, block n's
                (deciding later) hits line 2 and        each group sees lookups in block      decision then names it. The line must stay
                lowers its pin to 0, so block 1's read  order.                                pinned until block n + 1 retires and its
                finds the line not pinned for its                                             read hits.
                block.
M2    message   Block 0 pins lines 0 and 3, block 1     Chroma lookups are issued at          The matcher finishes block n + 1 before
                pins line 2 in set 0, then block 0's    decision in block order.              block n, and n + 1's chroma lines fill every
                decided line 1 finds both ways of set                                         way of the set of n's decided line. Block
                0 pinned. Neither block can retire, a                                         n's lookups must go first and both blocks
                deadlock.                                                                     complete without a hang.
M3    message   A read of lines 1 and 2 frees line 1's  A line's link to the next line is     A run of lines whose first line completes
                fill line at its third beat and then    taken at its last beat, before its    while the rest is still arriving, and a
                looks up the link, so the fourth beat   fill line can free.                   new miss takes the freed fill line at
                goes to a free fill line.                                                     once. Every beat must land in its own
                                                                                              line.
M4    message   Lines 1 and 3 are joined while line 2   A line joins only at the position     A lookup misses positions k and k + 2 of a
                is valid, so beats 4 to 6 carry line    one above the open read's last line.  page with k + 1 valid. Two reads must be
                2 and are written into line 3.                                                issued and both lines filled correctly.
M5    message   The MSHR is freed with the read's       The MSHR frees at RLAST.              Runs of lines with every fill line in
                first line, after three beats, and the                                        use, so freed entries are taken again
                beats of the second line find no read.                                        while their reads are in flight.
M6    message   Rotation does not wait for a fill of a  Rotation waits for every MSHR, fill   Blocks retire without reading their lines
                line that a block left unread, and the  line and ID.                          while the fills are out at 100 to 300
                fill lands in the next frame.                                                 clocks of latency, then rotation. No line
                                                                                              survives and no fill lands after it.
P1    pipeline  Two misses to one set in consecutive    Forward the tag write to the decide   Back-to-back misses to one set with two
                clocks. The second decides from a       stage and into the tag-read           free ways. The misses must take different
                stale snapshot and takes the way the    snapshot.                             ways, and neither line is allocated twice.
                first has just allocated.
P2    pipeline  A merge on a pending line writes back   A hit or merge writes only the pin.   A lookup hits a pending line in the clock
                its whole snapshot entry (pending) in                                         its last fill row is written. The line must
                the clock the fill completes, so the                                          end valid and the block's read completes.
                line stays pending without an MSHR.
P3    pipeline  The line turns valid at its last beat   A line turns valid when its last      A read presented the clock after RLAST
                while a row still waits for a busy      row is in the banks.                  while one fill row waits for a busy bank.
                bank, and a read returns the old row.                                         The read must wait and return the new rows.
P4    pipeline  Reads keep the banks of buffered rows   Hold off the read in any clock that   Reads on every clock over the banks of a
                busy while beats keep arriving, so the  starts with the fill buffer full.     fill arriving beat after beat. No beat is
                fill buffer overflows (R is never held                                        lost and the read stalls while the buffer
                off).                                                                         is full.
P5    pipeline  A stalled lookup keeps a snapshot of    A stalled lookup reads its set again  A lookup stalls with every way pinned by
                pending, pinned ways after the fills    every clock.                          the oldest block. It must allocate once
                land and the pins lapse, a deadlock.                                          that block retires, with no hang.
P6    pipeline  A read waiting in the tag stage behind  Probe a held read again every clock,  held_probe: a second read, or the second
                another read keeps the probe it took    and hand over the probe of the clock  access of a chroma read, whose line lands
                on entry. Its line completes before it  in which it moves on.                 while it is held. The read must respond
                moves on, and it then waits in the                                            once the first read's lines land.
                bank stage for a completion that has
                passed, a deadlock.
P7    pipeline  A read is probed in the clock its line  Count a completion of the probe       p3 and held_probe, which present reads
                completes. The probe sees the line      clock as done.                        while fills land. No test places the probe
                pending, the bank stage then waits for                                        exactly in the completion clock.
                a completion that has passed, a
                deadlock.
P8    pipeline  The bank stage keeps a waited line      Clear a line's wait on the            p3, held_probe and wait_error. A read that
                pending after its fill completes, a     completion of its set and way, and    waited on an errored fill must return the
                deadlock.                               add its errored bit to the read's     error mark.
                                                        error mark.
====  ========  ======================================  ====================================  ===========================================

Rules P1 to P5 were found on an earlier pipeline model, before the lookup was
walked in steps, and each was checked by reverting it in that model, where it
failed again within 4 to 11 clocks. Rules P6 to P8 were checked by reverting
them in the current pipeline model, and P1 (forwarding into the tag read
stage) was reverted there again. P1 fails within 5 clocks (an address in two
ways), and P6, P7 and P8 each deadlock within 7 clocks. The current model
found no fault of the stepped lookup itself. In the final message model,
allowing a pinned victim, skipping the error table, freeing the ID before
RLAST, taking a line's link after its fill line is freed, joining a line that
does not continue the run, freeing the MSHR with the read's first line and
rotating without the wait for fills each fail, within 9 to 16 steps.

Replacement trace
-----------------

A trace model of the replacement rules (``tsh_cache_trace.c``) runs one
1920 x 1080 frame block by block. Because the cache is invalidated at every
rotation, one frame is the steady state. Candidates per block are its window's
peaks (motions covering at least a quarter of the area of the window's largest
motion, taken from the previous frame pair), the best peak of the horizontally
and the vertically nearest window, the previous frame's co-located vector and
the zero vector. All are clamped to +/-48 x +/-24 pixels, and candidates within
one pixel of a better one in both directions are merged. The final vector is
the refined candidate nearest to the true motion. Blocks that straddle two
motions, or whose final vector is more than two half-pels (summed over both
axes) from the truth, are fallback blocks when their final vector is not zero.
Footprints are as described under Footprints and lookups, with PREFETCH_BLOCKS
blocks between prefetch and decision and two more until the MC fetch retires
the block. Traffic is reference read bytes divided by the frame size
(6,220,800 bytes), so 1.0 means every line is read exactly once.

The multi-object sequence is a (+4, +2) pixel pan with six rectangles moving at
(-16, +6), (+24, -10), (-40, 0), (+12, +20), (0, -20) and (-8, -12) pixels per
frame. Vertical pan components 4 to 7 place a (+8, +4) pan at the four vertical
phases mod 4.

The results below were measured by ``make model`` on the default build
(CACHE_KB 64, PREFETCH_BLOCKS 5). Reads in flight is the number of reads
outstanding on average at 128 clocks of read latency and 39.5 clocks per block.

=========================  =====  =====  ======  ===========  ===============  ======
Sequence                   Total  Luma   Chroma  Whole-tile   Reads in flight  Target
                                                 share
=========================  =====  =====  ======  ===========  ===============  ======
pan (0, 0)                 1.019  0.500  0.519   0.04         12.9             met
pan (+8, +4)               1.017  0.500  0.517   0.98         6.7              met
pan (+8, +5)               1.017  0.500  0.517   0.98         6.7              met
pan (+8, +6)               1.017  0.500  0.517   0.50         9.9              met
pan (+8, +7)               1.280  0.500  0.780   0.23         14.7             met
pan (-8, -4)               1.019  0.500  0.519   0.49         9.9              met
pan (+16, 0)               1.012  0.500  0.512   0.04         12.9             met
pan (0, +12)               1.297  0.784  0.513   0.77         10.4             met
pan (-24, +10)             1.263  0.754  0.508   0.42         12.9             met
pan (+40, -20)             1.748  1.249  0.498   0.78         13.8             missed
multi-object               1.268  0.682  0.586   0.61         11.4             met
=========================  =====  =====  ======  ===========  ===============  ======

The targets are at most 1.35 on global pans and at most 2.5 on a multi-object
sequence. The (+40, -20) pan misses its target. A block needs both the
zero-vector band and the pan band, which lie 20 rows apart, and the half-tile
rows that following block rows share span both bands, more than the 512-line
luma group holds. Every other measured pan, with vertical components up to 12
pixels, meets its target.

Two simpler rules were measured on the same build. One orders victims by age
after the two dead-line classes, the other reads a whole tile whenever the
other half lies in the band the next block row needs.

=========================  ==================  ===================  =============  ==============
Sequence                   Position, tile in   Position, tile for   Age, tile in   Age, tile for
                           footprint (chosen)  next row             footprint      next row
=========================  ==================  ===================  =============  ==============
pan (0, 0)                 1.019               1.283                1.131          1.495
pan (+8, +4)               1.017               1.017                1.130          1.130
pan (+8, +6)               1.017               1.298                1.130          1.868
pan (+8, +7)               1.280               1.828                1.491          2.476
multi-object               1.268               1.512                1.750          2.267
=========================  ==================  ===================  =============  ==============

A tile fetched early for the next row occupies capacity for a whole block row,
and age order evicts the lines the current row needs soonest. Both effects
appear as soon as the band does not fit.

The next table gives the total traffic of other sizes, splits, associativities
and prefetch depths.

==================================  ===========  ============  ============  ============  ============
Build                               pan (0, 0)   pan (+8, +4)  pan (+8, +6)  pan (+8, +7)  multi-object
==================================  ===========  ============  ============  ============  ============
CACHE_KB 16                         1.517        1.782         2.046         2.301         1.987
CACHE_KB 32                         1.175        1.440         1.705         1.959         1.700
CACHE_KB 64 (default)               1.019        1.017         1.017         1.280         1.268
CACHE_KB 128                        1.000        0.998         0.998         1.031         1.065
448 luma, 224 chroma lines          1.000        1.060         1.121         1.204         1.287
512 luma, 160 chroma lines          1.000        0.998         0.998         1.209         1.245
576 luma, 96 chroma lines           1.074        1.073         1.073         1.338         1.309
luma 4 ways                         1.019        1.116         1.214         1.477         1.317
luma 8 ways                         1.019        1.050         1.083         1.345         1.264
chroma 4 ways                       1.074        1.072         1.072         1.294         1.322
chroma 16 ways                      1.018        1.016         1.016         1.280         1.271
PREFETCH_BLOCKS 3                   1.019        1.017         1.017         1.280         1.288
PREFETCH_BLOCKS 8                   1.019        1.017         1.017         1.280         1.292
==================================  ===========  ============  ============  ============  ============

Rows other than the CACHE_KB rows change one parameter of the default build,
and the 160-line chroma group has 10 ways. The default build keeps 512 luma lines at 16 ways and 128 chroma lines at 8
ways. The 160-line chroma group lowers the (+8, +7) pan by 0.07 but needs
80-word banks, which would waste 37% of 128-word macros. PREFETCH_BLOCKS
changes little between 3 and 8. It stays at 5, which covers a fill's
128-clock latency. No configuration stalled on a full set in any sequence.

The trace model does not model time beyond block order. Lookups of one block
are instantaneous and fills land at once. The other half of a tile read for
the next row is protected as pending for four blocks. It covers the
1920 x 1080 frame only.

Verification status
-------------------

The RTL is lint clean under ``make lint-default``, ``lint-c16``, ``lint-c128``,
``lint-r8`` and ``lint-r32`` (Verilator ``-Wall`` and slang on the whole
design), and ``make elab-default``, ``elab-c16`` and ``elab-c128`` find no
latch, loop, undriven or multiply driven net.

``make test-cache`` runs the cache unit testbench with the checker bound on
three builds: default (CACHE_KB 64, 24 reads), small (16, 8) and large (128,
32). Every test of the list passes on every build except ``full_load``,
which misses its target of 41 clocks per block on the default build (52.5)
and the large build (50.4) and is a listed known failure there, 62 of 64
runs passing. The small build, which has no target, takes 176.7 clocks per
block, of which 52.9 wait for an MSHR, 47.8 for the other group's
allocation and 54.1 for fills behind the read limit of 6 reads.
The tests ``held_probe`` and ``wait_error`` cover rules P6 to P8 and the
findings of the design review on the read port.
With ``tsh_cache_mshr_chk`` bound, ``make test-cache`` passed all 64 runs of
its list, and the top-level tests ``pan`` (seed 30), ``read_error``,
``reg_midframe``, ``scene_cut`` and ``fast_pan`` passed on the default build.
The rest of the top-level list was not run with it.

``make formal`` proves that no line survives rotation, by k-induction at
``CACHE_KB`` 16. On ``tsh_cache_tags`` alone, at the chroma group (2 sets x
16 ways) and the luma group (8 sets x 16 ways), no line is valid, pending or
pinned from the clock after ``invalidate`` until a step is presented or a
fill completes, and in every state each valid, pending or pinned line has
been allocated since the last invalidation. That proof assumes aligned steps
and completions only of lines with a fill in flight, and
``tsh_cache_tags_chk``, bound to both groups, checks both rules and the
proved properties in every test. On the whole cache with 8 reads, the proof
shows that no line of either group is valid, pending or pinned when ``done``
is raised and that invalidation waits for the MSHRs and the old frame's
blocks. The
completion rule itself, other sizes and the tag bits are not proved. The
harnesses, their rules and the faults they were run against are given in the
Verification plan, section Formal proofs.

The top-level list (``make test-top``) was run on its three builds with this
cache. Every test passes except the five entries of the known-failures list,
which fail as before (the half-pel ``filter_pan`` and the four 24-line pans
of ``traffic``).

The test ``full_load`` offers reads on every clock of both luma ports with a
fill latency of 128 clocks, on 480 blocks of a pan with four moving objects.
Its client pipeline follows the matcher. The search of a block starts once
the luma lookups of the PREFETCH_BLOCKS blocks after it are done, its chroma
lookups follow its search, its MC reads start once the chroma lookups of the
three blocks after it are done, and at most 16 blocks are in flight. The test
fails above 41 clocks per block on the builds of 24 reads or more, because
the 1080p480 block rate is required there, and it is a known failure of the
cache unit tests (``dv/unit/cache/known_failures.list``) until it meets that.

Clocks by cause
~~~~~~~~~~~~~~~

The cache unit testbench and the top-level performance monitor charge every
clock to one cause, so the causes of a run add up to its clocks per block.

The unit testbench follows the oldest block in flight. A clock is charged to
the step that this block waits for. When its search or its MC reads wait for
the lookups of a later block, the clock is charged to that block instead. A
wait of a read in the bank stage of a port on a pending line is a fill wait,
counted apart when reads are held in the request queue by the read limit in
the same clock.

The top-level monitor (``+PERF``, ``tsh_perf_mon``) follows the search engine.
While the engine has no free slot, a clock is charged to a luma fill wait
when the luma port waits on a pending line, to the decision when a result is
not taken, and otherwise to the search itself. While a slot is free, the
clock is charged to what the issue stage waits for: the line buffer reads of
the current block (block lines), the prefetch queue (the luma lookup and its
stalls, rotation or the input), or the decision and the jobs behind it
(chroma lookups, chroma fills, the MC fetch and the filter).

=================================  ===========================================================
Cause                              Clocks in which
=================================  ===========================================================
luma or chroma lookup              a lookup of the group is presented and not stalled on a
                                   resource, including the clocks of one allocation each
luma or chroma full set            the lookup stalls with no unpinned, non-pending way
other group allocating             the lookup waits while the other group takes the allocation
no fill line, no MSHR              the lookup waits for a free fill line or MSHR
luma or chroma fill                a read waits in the bank stage on a pending line
fill behind the read limit         the same, while a request waits for a read ID
search reads, MC reads             reads of the port are issued or answered
block window, input                no block is admitted, or the matcher waits for the input
=================================  ===========================================================

The figures below were measured on the default build, ``full_load`` by
``make test-cache`` and the 256-line range-limit objects by the line of
``make test`` with ``+PERF``, run on its own.

============================================  ================  =======================
Cause                                         ``full_load``     ``traffic`` 59, frame 3
                                              (clocks/block)    of 256 lines (clocks/block)
============================================  ================  =======================
luma lookup                                   0.1               0.1
chroma lookup                                 3.1               0.0
luma or chroma full set                       0                 0
other group allocating                        0.0               0.1
no fill line or MSHR                          0.0               0.3
luma fill                                     17.5              8.6
luma fill behind the read limit               2.7               9.4
chroma fill                                   15.4              0
chroma fill behind the read limit             5.1               0
search reads (unit), search (top)             5.4               29.4
MC reads (unit), MC fetch (top)               2.4               0
block lines                                                     1.5
block window (unit), input (top)              0.7               0.1
total                                         52.5              49.6
============================================  ================  =======================

The full-size run of the range-limit objects (the line of ``make test-long``
with ``+PERF``) gives nearly the same frame 3: 29.3 search, 8.7 luma fill,
9.8 luma fill behind the read limit, 1.4 block lines, 0.2 no MSHR and 0.2
others, 49.8 clocks per block against the 39.5 of a block at the raster's line rate.

``full_load`` moves 0.465 fill beats a clock at 2.03 frame sizes, with 1.55
lines a read and 13.64 reads in flight on average, and a line holds its fill
line 146.8 clocks.

The waits of ``full_load`` are not set by the latency that its lookups can
cover. Its luma lookups run 11.9 blocks (about 600 clocks) ahead of the
search, yet every read that waits on a luma line waits for a fill allocated
130 clocks before on average. At 32 clocks of latency (``+LATENCY=32``, run by
hand) the stream takes 44.5 clocks per block and still waits 21.4 clocks per
block on luma fills, for lines allocated 38 clocks before. The lines that a
read waits for were therefore allocated again after the lookup of the
reading block, which may also account for part of the 2.03 frame sizes of
traffic. Where they were evicted has not been found, and no checker reports
it, because the refetched line is pinned for a later block in flight. The chroma fill waits follow from the MC reads starting
about three blocks (157 clocks) after the chroma lookup, which is close to
the 147 clocks that a line holds its fill line.

In the loaded frames of the range-limit objects 21.1 reads are in flight at
the memory port on average, of the 24 IDs of which the cache may hold 22, at
4.00 beats a cache read. The read IDs therefore limit the fill rate, and half
of the luma fill waits come with requests held by the read limit. A column of lines entering a block is read as a half tile, a
whole tile and a half tile, because the halves above and below the band are
not contiguous in DDR with those of the next column. Deeper prefetch does not
raise that rate. Longer reads, such as whole tiles of one tile row joined
across the consecutive blocks of a row in reads that stay open for a block
time, would need more open reads than the MSHRs beside the 22 reads in
flight allow, and a change of the read rules.

``make synth-cache`` synthesizes the default build alone into the generic
gates of Yosys, with the macros as black boxes, and lists the cells of every
module instance. The count is not mapped to ASAP7 cells.

============================================  =========================  =======
Instance                                      Module                     Cells
============================================  =========================  =======
``u_luma_tags``                               ``tsh_cache_tags``         145,495
``u_luma_tags.g_probe[0..7].u_probe`` (8)     ``tsh_cache_probe``        24,224
``u_chroma_tags``                             ``tsh_cache_tags``         35,015
``u_chroma_tags.g_probe[0..3].u_probe`` (4)   ``tsh_cache_probe``        6,416
``u_chroma_port.u_assemble``                  ``tsh_cache_assemble``     27,008
``u_luma_port.u_assemble``                    ``tsh_cache_assemble``     26,936
``u_mshr``                                    ``tsh_cache_mshr``         8,681
``u_luma_port``                               ``tsh_cache_luma_port``    5,720
``u_chroma_port``                             ``tsh_cache_chroma_port``  4,839
``u_luma_fill``                               ``tsh_cache_fill_buffer``  4,100
``u_mshr.u_requests``                         ``tsh_fifo``               4,096
every other instance                                                     9,777
total                                                                    302,307
============================================  =========================  =======

The tags are most of the logic. A lookup reads 8 luma and 4 chroma sets a
clock, and a read port 8 luma or 4 chroma sets, but with the tags in
flip-flops every set read is a multiplexer over the sets of a class bank. The
storage with its write enables, the sweep's read of any set and the pin raise
of every written set take much of the rest.

``make synth-unit-tsh_cache`` maps the default build to ASAP7 with the ABC area
script and times it at the slow corner before placement.

==========================  ==========  =========  ===========  ===================
Instance                    Area (um2)  Cells      Flip-flops   Worst slack (ps)
==========================  ==========  =========  ===========  ===================
``u_luma_tags``             24,976.9    199,557    20,683
``u_chroma_tags``           6,838.4     55,517     5,381
``u_luma_port``             6,033.7     57,621     1,478
``u_chroma_port``           6,097.4     57,257     1,389
``u_mshr``                  2,535.4     18,425     2,922
every other instance        3,884.9     30,940     3,959
``tsh_cache``               50,366.7    419,317    35,812       +993.7 (38 levels)
==========================  ==========  =========  ===========  ===================

The worst path runs from ``pin_luma.x`` through the clamp and the first lookup
step to the hit and way registers of the luma decide stage. With the ABC speed
script (``SYNTH_AREA_UNITS=``) the cache maps to 50,516.9 um2 and 432,591 cells
with +912.0 ps over 33 levels on the same path. The cache has not been placed.
