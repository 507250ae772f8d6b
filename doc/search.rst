SAD search engine
=================

The SAD search engine (``tsh_search``) evaluates the candidates and
refinement steps of one 16 x 8 block at a time for the candidate matcher
and returns the block's final vector. It holds two blocks in slots, reads
the reference through the luma read port of the cache and interleaves the
evaluations of its two blocks, so that the port stays busy while one block
waits for the result of its last evaluation. The arithmetic and the order
of evaluations follow the interface specification, section "Motion
estimation and filtering" (subsections Prediction and Search). The engine
is written in three files:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tsh_search_pkg``
     - Search phases, evaluation tag, step offsets and the range check
   * - ``tsh_search``
     - Slots, read issue, evaluation queue, decisions and results
   * - ``tsh_search_sad``
     - Bilinear prediction, absolute differences, adder tree, penalty and
       the sum of the two halves of an evaluation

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
   * - ``search``
     - ``tsh_search_if.engine``
     - Blocks from the matcher and their results, in request order
   * - ``read``
     - ``tsh_cache_read_if.client``
     - 20 x 5 luma reads of the reference

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SLOTS``
     - 2
     - Blocks searched at the same time
   * - ``QUEUE_DEPTH``
     - 8
     - Evaluations whose reads are issued and not yet answered

Slots
-----

A slot holds a block's request (sequence number, origin, LAMBDA, predictor,
current luma and candidate list), its search state and its result. Slots
are allocated and released in ring order. ``search.req_ready`` is high while
the slot at the allocation pointer is free, and ``search.rsp_valid`` is high
while the slot at the release pointer has finished. Results therefore leave
in request order, and a younger block that finishes first waits in its slot
until the older one has been taken.

A block passes through four search phases. Each phase has a list of up to
eight vectors and a mask of the entries still to be evaluated.

.. list-table::
   :header-rows: 1

   * - Phase
     - List
     - Entries evaluated
   * - Candidates
     - ``req_candidates``
     - Those marked in ``req_keep``
   * - Integer
     - *c* + (−2, 0), *c* + (2, 0), *c* + (0, −2), *c* + (0, 2), with *c*
       the best vector after the candidates
     - Those inside the vector range
   * - Horizontal
     - The best vector so far moved by −1 or +1 in *x*
     - The one entry, when inside the range
   * - Vertical
     - The best vector so far moved by −1 or +1 in *y*
     - The one entry, when inside the range

A phase ends in the clock in which its mask is empty and the result of its
last evaluation is compared. The decision stage then writes the list and
mask of the next phase from the updated best vector.

Each result is compared with the slot's best cost, and the best vector,
cost and SAD are replaced only by a strictly lower cost. Because results
return in issue order, the comparisons follow list order. The request must
keep at least one candidate. Kept candidates are never equal, but they can
lie near each other, so an integer or half step from *c* can land on
another candidate. That evaluation repeats an earlier cost and leaves the
best vector where it is. The best cost starts at 2\ :sup:`20` − 1, which no
evaluation reaches (a cost is at most 524,160 + 255 x 510).

ZERO_SAD carries a valid bit (``rsp_zero_valid``), which is cleared when the
block is accepted. A result of the candidate phase at the zero vector stores
its SAD and sets the bit, whichever list entry it came from, and the result
reports the best SAD with the bit set when the final vector is zero. ZERO_SAD
is therefore known exactly when the zero vector is a candidate or the final
vector. It is not known when only an integer or half step evaluated the zero
vector and moved on.

Half steps
----------

The direction of a half step depends on the cost *K* at *c*, the costs of
the two integer steps on its axis and the integer step at which the best
vector lies, called its place. When the candidate phase ends, the slot
stores *K*, sets all four step costs to 2\ :sup:`20` − 1 and sets the place
to *c*. Each integer result stores its cost, and a result that becomes the
best vector sets the place to its step. A skipped step is never read and
keeps the cost 2\ :sup:`20` − 1. The horizontal phase leaves the place
alone.

With *M* and *P* the costs at the negative and positive steps of the axis
(*L* and *R*, or *U* and *D*), the two conditions *K* − *P* < *M* − *K* and
*K* − *M* < *P* − *K* in the Search rules of the interface specification
are both *M* + *P* > 2\ *K*, and the engine tests that sum. The direction
is taken from this table.

.. list-table::
   :header-rows: 1

   * - Place
     - Direction
   * - Positive step of the axis
     - −1 when *M* + *P* > 2\ *K*, otherwise +1
   * - Negative step of the axis
     - +1 when *M* + *P* > 2\ *K*, otherwise −1
   * - *c* or a step of the other axis
     - −1 when *M* < *P*, otherwise +1

The horizontal step takes the place left by the integer phase. The vertical
step takes the same place, which is the vertical position against *c* of
the best vector after the horizontal step, since a horizontal half step
keeps *y*. A best vector at *c* + (1, 2) therefore counts as lying at
*c* + (0, 2).

Each slot keeps two flags per axis, *M* + *P* > 2\ *K* and *M* < *P*. One
adder and two comparators on the result bus form them for every integer
result, from its cost and the stored cost of the other step of its axis,
and the flags of that axis are written together with the cost. The other
cost is still 2\ :sup:`20` − 1 while its step is skipped or not yet
answered, so the later result of the pair leaves the final flags. The flags
must be written in the clock of the result, because a skipped horizontal
half step ends its phase in the next clock and the vertical decision then
already needs them.

The slot also keeps the SAD at *c*, the lowest cost of its integer results
with the SAD of the first step that reached it, the SAD of the best vector
when the integer phase ends, and a flag that a half step has replaced the
best vector. The lowest cost starts at 2\ :sup:`20` − 1 with the step costs
and is replaced only by a strictly lower integer result, beside the
best-cost compare. The result carries the SAD at the reference vector as
``rsp_reference``: the SAD at the end of the integer phase when the flag is
set, and otherwise the SAD at *c* when *K* is above the lowest step cost
and the SAD of that step when it is not. One compare and two multiplexers
behind the multiplexer of the released slot choose it. The matcher takes it for the confidence of a block with a half-pel
vector (interface specification, section Confidence and block mode).

When a phase ends, the next half step is formed twice: from the kept best
vector with the direction of its place, and from the vector of the result
under comparison with the direction of that result's own step. The cost
compare only selects between the two.

Read issue
----------

In every clock the issue logic takes the oldest slot with a pending entry,
and within it the lowest pending entry. It computes the region origin
(*X0* + (*vx* >> 1), *Y0* + (*vy* >> 1)) and loads it with the block's
sequence number into the port register. The second read of the evaluation
follows as soon as the first is accepted, five rows lower. No read of
another evaluation is placed between the two, so responses alternate
between first and second reads and a toggle tells them apart. The issue
logic waits while ``read.req_ready`` is low.

An evaluation enters the evaluation queue when it is loaded into the port
register. The entry holds its slot, vector, phase and list index, and it
leaves with the response to the second read. The datapath never stalls and
takes every response in the clock it arrives, so a response always finds
room. The queue holds ``QUEUE_DEPTH`` evaluations (16 reads) and stops the
issue logic when it is full. With a block of 14 evaluations, the port is
busy for 28 clocks per block when ``read.req_ready`` stays high.

Datapath
--------

Clock *r* is the clock of a response on ``read``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Clock
     - Work
   * - Prediction
     - *r*
     - Selects five source rows (rows 0 to 4 of the first read, or row 4 of
       the first read and rows 0 to 3 of the second), forms the 64
       bilinear predictions and registers them. The L1 distance to the
       predictor is formed beside it.
   * - Difference
     - *r* + 1
     - 64 differences against the current luma of the half, their
       magnitudes and adder levels 1 and 2, and LAMBDA x distance
   * - Tree
     - *r* + 2
     - Adder levels 3 to 5
   * - Accumulate
     - *r* + 3
     - Adder level 6. For the first read, the half's SAD and SAD plus
       penalty are held. For the second, the evaluation's SAD and cost are
       registered.
   * - Decision
     - *r* + 4
     - Cost compared with the slot's best, best, place and step costs
       updated, next phase written, half-step flags registered
   * - Issue
     - *r* + 5
     - Next read loaded into the port register

Both prediction cases use one form. The horizontal sum is *R*\ (*a*) +
*R*\ (*a* + *fx*), which equals (2 − *fx*) *R*\ (*a*) + *fx* *R*\ (*a* + 1),
and the prediction is (*h*\ (*b*) + *h*\ (*b* + *fy*) + 2) >> 2, which equals
(*h* + 1) >> 1 when *fy* is 0. A negative difference enters the tree as its
ones' complement. Its sign bit is added as the carry of one of the 63 tree
adders or of the accumulation, which removes the increment from each of the
64 magnitudes.

The deepest stages hold a 12-bit subtract followed by two adder levels, or
three adder levels of up to 17 bits. The accumulate stage holds two adder
levels of up to 20 bits. The decision stage holds a 20-bit compare followed
by an 8-bit integer step and its range check, while the half step behind
the compare is a single multiplexer. The half-step flags take a
multiplexer over the stored step costs, a 21-bit add and a 21-bit compare
into their registers. The 8 x 9 multiply for the penalty is
registered in the difference stage, and its product is first added in the
accumulate stage. The prediction stage takes ``read.rsp_data`` through a
multiplexer and two adder levels, so the cache must drive ``rsp_data`` from
flops.

The engine was synthesized alone with the project's flow and constraints,
which delay every input by 20% of the period, with ``SLOTS`` = 2. The
results at the slow corner are listed below. They are from before placement,
and the engine has not been placed or routed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
   * - Cells
     - 56,867, of which 5,720 are flops
   * - Cell area
     - 7,364 µm²
   * - Worst setup slack
     - 1.37 ns, from ``rsp_data`` into the prediction register
   * - Setup slack into the slot state
     - 1.85 ns, measured before the reference SAD was added
   * - Setup slack into the half-step flags
     - 2.20 ns, measured before the reference SAD was added

Interleaving and throughput
---------------------------

The four phases of a block form a chain. A phase can start only once the
last result of the previous phase has been compared, which is *H* + 6
clocks after the last read of that phase is accepted, where *H* is the
cache's latency from an accepted read to its response. A block of 14
evaluations that never waits for the port holds its slot for 50 + 4\ *H*
clocks from acceptance until its slot is free again. While one block waits,
the other uses the port, so two slots give one block per 25 + 2\ *H* clocks
plus the clocks in which the two blocks compete for the port, and never
less than 28.

The figures below were measured in a simulation of the engine alone, with
blocks of 14 evaluations,
a fixed hit latency, no backpressure and a matcher that always has the next
block ready.

.. list-table::
   :header-rows: 1

   * - Hit latency *H*
     - Clocks per block, ``SLOTS`` = 2
     - Clocks per block, ``SLOTS`` = 3
   * - 1
     - 33.0
     - 28.0
   * - 3
     - 34.0
     - 28.0
   * - 5
     - 36.0
     - 28.0
   * - 6
     - 38.5
     - 29.6
   * - 8
     - 42.5
     - 32.0

The budget of 39.5 clocks per block therefore holds with two slots while
*H* is at most 6. A third slot, which costs another block of current luma
(1,536 flops) and its search state, keeps the rate near the port limit for
longer hit latencies.

Special cases
-------------

* A skipped half step leaves its phase with an empty mask, and the phase
  ends in the next clock without an evaluation.
* The engine does not clamp the vectors it is given. Candidates and the
  predictor must already lie in the vector range, as the checker asserts.
* ``read.rsp_error`` of either read of an evaluation is ORed into the
  block's ``rsp_error``. The search goes on with the data returned.
* ``rsp_evaluations`` counts the evaluations issued for the block, at most 14.
* Reset clears the slots, both pointers, the port register, the response
  toggle and the datapath valids. Responses to reads issued before the reset
  would be taken as new ones, so the cache must be reset with the engine,
  which the shared ``rst_n`` does.

Checker
-------

``tsh_search_chk`` is bound to every ``tsh_search``. It keeps a record of
every block in flight by sequence number and a ring of the reads not yet
answered.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``request_held``, ``response_held``, ``read_held``
     - A request, result or read held off by its ready stays unchanged
   * - ``request_has_candidate``, ``request_in_range``
     - At least one candidate is kept, and every candidate and the
       predictor lie in the vector range
   * - ``response_zero_final``
     - A result at the zero vector has ZERO_SAD known and equal to its SAD
   * - ``request_seq_unused``, ``block_ring_room``
     - A block is not requested again while in flight, and fewer than 16
       blocks are in flight
   * - ``response_in_order``
     - Every result belongs to the oldest block in flight
   * - ``evaluations_bounded``
     - ``rsp_evaluations`` is between 1 and 14
   * - ``response_after_reads``
     - A block's result comes after all of its reads are answered, with
       exactly two reads per evaluation
   * - ``read_of_active_block``, ``read_budget``
     - Every read belongs to a block in flight, which reads at most 28 times
   * - ``read_in_range``, ``read_pair``
     - A first read lies within (±48, ±24) of the block origin, and the
       second lies five rows below the first
   * - ``read_response_expected``, ``read_ring_room``
     - No response without a read outstanding, and fewer than 64 reads
       outstanding

At the end of simulation the checker prints two ``measure search`` lines:
the number of blocks, the largest and mean number of clocks in which the
read port carried a request of one block, and the largest and mean number
of clocks from the acceptance of a request to the first clock of its result.
The figures cover the blocks since the last reset.
