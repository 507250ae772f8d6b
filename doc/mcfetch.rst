MC fetch
========

The MC fetch (``tsh_mcfetch``) turns each block's final vector into the
motion-compensated prediction that the filter blends with the current
pixels. For every FILTER or FALLBACK block it reads the reference regions
from the tile cache, interpolates the prediction *P*\ :sub:`v`, blends the
top and left seams into *M*, and for a FALLBACK block also forms the
zero-vector prediction *Z*. The arithmetic is the one of the interface
specification, sections "Reference samples", "Prediction" and "Seams and the
motion-compensated prediction". Every job passes through in order. A job
whose reads returned an error leaves as a PASS job with a zero record.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tsh_mcfetch``
     - Job ring, read issue on both cache ports, response queues,
       retirement (``oldest``) and the job output
   * - ``tsh_mcfetch_interp``
     - Interpolation of the luma and chroma responses row by row, seams,
       and the writes into the prediction store
   * - ``tsh_mcfetch_emit``
     - Prediction store and the ``pred`` output

The job type, the read order and the store geometry are in
``tsh_mcfetch_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Interface
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``ctx``
     - ``tsh_ctx_if.unit``
     - Not read, because the cache clamps every region to the frame
   * - ``jobs_in``
     - ``tsh_job_if.sink``
     - One job per block from the matcher, in block order
   * - ``jobs_out``
     - ``tsh_job_if.source``
     - The same jobs to the filter, with the final mode and record
   * - ``pred``
     - ``tsh_pred_if.source``
     - Rows 0 to 8 of *M*, then rows 0 to 8 of *Z* for FALLBACK
   * - ``read_luma``
     - ``tsh_cache_read_if.client``
     - Luma reads, shared in the cache with the search engine
   * - ``read_chroma``
     - ``tsh_cache_read_if.client``
     - Chroma reads
   * - ``retire``
     - ``tsh_rotate_if.retire``
     - ``oldest``, the oldest block whose reads are not complete

Reads
-----

A job with ``reads`` set makes the same sequence of reads on both ports, one
20 × 5 region each. (*X0*, *Y0*) = (16 · col, 8 · row) is the block origin,
*v* the record's vector and *a* = ``mv_above``.

.. list-table::
   :header-rows: 1

   * - Read
     - When
     - Luma region origin
     - Chroma region origin
   * - Seam
     - ``above_usable``
     - (*X0* + (*ax* >> 1), *Y0* + (*ay* >> 1))
     - (*X0* + 2 (*ax* >> 2), *Y0* + (*ay* >> 1))
   * - Own 0
     - always
     - (*X0* + (*vx* >> 1), *Y0* + (*vy* >> 1))
     - (*X0* + 2 (*vx* >> 2), *Y0* + (*vy* >> 1))
   * - Own 1
     - always
     - (*X0* + (*vx* >> 1), *Y0* + (*vy* >> 1) + 5)
     - (*X0* + 2 (*vx* >> 2), *Y0* + (*vy* >> 1) + 5)
   * - Zero 0
     - FALLBACK
     - (*X0*, *Y0*)
     - (*X0*, *Y0*)
   * - Zero 1
     - FALLBACK
     - (*X0*, *Y0* + 5)
     - (*X0*, *Y0* + 5)

The seam read comes first, so the above prediction is ready when the first
rows of the block's own prediction are formed. A port issues its next read
while it holds fewer than three reads that have been requested and not yet
taken from its response queue, counting the read taken in the same clock.
The cache answers every read at least one clock later and cannot be held
off, so each port has a three-entry response queue that always has room.
Reads of the next block are issued while the responses of the previous one
are still outstanding.

``oldest`` starts at 0 after reset. When every response of block *n* has
arrived on both ports, or when a block without reads reaches the head of the
retirement order, ``oldest`` becomes *n* + 1. It moves by at most one block
per clock.

Interpolation
-------------

The interpolator takes the luma and chroma response of one read together and
walks its rows, one region row of each plane per clock, through four
stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Select the region row from the response queues
   * - 2
     - Horizontal taps *h*\ (*y*) for columns 0 to 17, luma with
       *fx* = *vx* & 1 over samples one apart, chroma with *g* = *vx* & 3
       over samples two apart, and the previous row's taps kept
   * - 3
     - Vertical taps and rounding, *P* of one row from *h*\ (*b*) and
       *h*\ (*b* + 1)
   * - 4
     - Seam blend and store write

A seam read walks region rows 0 to 2 and gives *P*\ :sub:`a` rows 0 and 1. The
own reads walk rows 0 to 9 and give *P*\ :sub:`v` rows 0 to 8, the taps of
row 4 carrying over from own 0 to own 1. The zero reads walk rows 0 to 8,
which are *Z* itself, because *P*\ :sub:`0` is the reference sample. A
FALLBACK block with a seam therefore takes 22 clocks of interpolation, a
FILTER block without one 10.

In stage 4 columns 0 to 15 of rows 0 to 7 are blended as
(*w* · *P*\ :sub:`v` + *P*\ :sub:`a` + *P*\ :sub:`l` + 2) >> 2 with weight
*w* = 4 less one for each neighbour that applies. Column 16 and row 8 stay
*P*\ :sub:`v`. The left prediction *P*\ :sub:`l` is column 16 and 17 of the
previous block's *P*\ :sub:`v`, which stage 4 keeps for rows 0 to 7 as it
writes them. It is used when the job has ``left_usable`` set, the previous
job is the block with the sequence number one lower, and that block made its
reads without an error. The error state of the previous block is final by
then, because the interpolator finishes one block's reads before it starts
the next.

Prediction store and output
---------------------------

The store holds two blocks of 18 rows of 17 pixels, rows 0 to 8 of *M*
followed by rows 0 to 8 of *Z*, in one ``tsh_ram_1r1w`` of 36 × 408 bits. A
block is given a store slot when the interpolator takes it. Its rows go out
only after its last response, because a read error anywhere in the block
makes it PASS. When the last row has been written without an error, the
slot enters the output queue. The emitter reads one row per clock into a
three-entry queue that drives ``pred``, and frees the slot with the read of
its last row. Its occupancy is counted from registers, which is why the
queue has a third entry: with two the emitter would read only every other
clock. A block with an error frees its slot at once and sends no
rows.

Jobs leave through a register slice in the order they arrived, a job with
reads once the interpolator has finished it. A job that had an error leaves
with mode PASS, ``reads`` clear and a record that keeps only ``tag``, ``row``
and ``col`` and has ``error`` set. Jobs without reads leave as soon as every
older job has left. A job leaves independently of its prediction rows, which
may follow it.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Kind
   * - Job ring
     - 8 jobs of 168 bits, with five pointers: accept, issue, retire,
       interpolate and output
     - flip-flops
   * - Response queues
     - 3 entries of 1,141 bits (luma) and 3 of 1,201 bits (chroma)
     - flip-flops (``tsh_fifo``)
   * - Seam and left predictions
     - 2 rows × 16 and 8 rows × 2 samples of each plane
     - flip-flops
   * - Prediction store
     - 36 × 408 bits
     - ``tsh_ram_1r1w``
   * - Output queue
     - 3 rows of 422 bits
     - flip-flops (``tsh_fifo``)

The luma queue leaves out column 19 of every region row, which no luma tap
reads.

Throughput
----------

The interpolator needs 22 clocks for a FALLBACK block with a seam and 10 for
a FILTER block without one, plus one clock to take the next job. The emitter
sends 18 or 9 rows at one per clock, and the two store slots let it overlap
the interpolation of the next block. Each response takes the interpolator
three to five clocks, so three reads in flight per port keep it busy while
the cache answers within about six clocks of a request. In a unit
simulation with a cache model answering in four clocks, FALLBACK blocks with
seams took 23 clocks each, which leaves a wide margin to the 39.5 clocks of
a block at the 1080p480 raster. A cache miss
stalls the port until the line arrives. Jobs queue in front of the MC fetch
meanwhile and are worked off faster than the raster once the lines are in,
which is how the MC fetch settles at a lag behind the matcher that covers
the chroma fills of its decisions.

Checker
-------

``tsh_mcfetch_chk`` is bound to every ``tsh_mcfetch``.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - Reset
     - ``jobs_out.valid``, ``pred.valid`` and both ``req_valid`` low and
       ``oldest`` zero after reset
   * - Handshakes
     - ``jobs_out``, ``pred`` and both read requests hold their data while
       refused
   * - ``jobs_in_order``, ``jobs_out_order``
     - Sequence numbers step by one, and jobs leave in the order they came
   * - ``jobs_in_consistent``
     - ``reads`` is set exactly for FILTER and FALLBACK jobs
   * - ``jobs_out_kept``
     - A job leaves unchanged, or as PASS with a zero record and ERROR set
       when it had reads
   * - ``read_only_for_its_block``
     - Every read is the next one due in the table above, with its
       coordinates and block number
   * - ``read_not_retired``, ``no_response_without_read``
     - No read for a retired block, no response without a read
   * - ``oldest_monotonic``, ``oldest_behind_jobs``
     - ``oldest`` never goes back and never passes the last job taken
   * - ``oldest_after_responses``
     - ``oldest`` passes a block only after every response of its reads on
       both ports
   * - ``pred_rows_in_order``, ``pred_last_row``
     - Rows of a block in order, *Z* after *M* only for FALLBACK, ``last``
       on the final row, blocks in sequence order
   * - ``pred_for_predicted_blocks``, ``failed_without_pred``
     - Rows only for FILTER and FALLBACK blocks, and none for a block that
       leaves with an error

The response queues and the output queue carry the ``tsh_fifo`` checker,
whose overflow assertion would flag a response that found no room.
