AXI arbiter
===========

The arbiter ``tsh_axi_arb`` is the only unit at the AXI4 master port. It
contains a read half ``tsh_axi_rd_arb`` and a write half ``tsh_axi_wr_arb``,
which share no state. Both take their grant decision from one instance each
of ``tsh_axi_grant``, which applies the class priority. Every port of the
top's ``m_axi`` interface is a flat port of ``tsh_axi_arb`` with the same name
and width.

.. list-table::
   :header-rows: 1

   * - Client port
     - Interface
     - Class
   * - ``rd_cache``
     - ``tsh_axi_rd_if.arbiter``
     - pixel
   * - ``rd_vec``
     - ``tsh_axi_rd_if.arbiter``
     - pixel
   * - ``rd_spec``
     - ``tsh_axi_rd_if.arbiter``
     - other
   * - ``rd_dec``
     - ``tsh_axi_rd_if.arbiter``
     - other
   * - ``wr_tile``
     - ``tsh_axi_wr_if.arbiter``
     - pixel
   * - ``wr_vec``
     - ``tsh_axi_wr_if.arbiter``
     - pixel
   * - ``wr_dec``
     - ``tsh_axi_wr_if.arbiter``
     - other
   * - ``wr_spec``
     - ``tsh_axi_wr_if.arbiter``
     - other

Grant rule
----------

At most one client of a half is granted in a clock, and the grant is its
``ar_ready`` or ``aw_ready`` in that clock. A class may be granted only while
its enable is high. The pixel class wins over the other class, except when a
counter of pixel grants made while an other-class request was pending has
reached ``ARB_WAIT_LIMIT`` (4). The other class then wins, and the counter
returns to zero. When both clients of a class request, the one not granted
last in that class is taken. A waiting other-class request is therefore
granted after at most four pixel grants, and a waiting client is passed over
at most once by its class peer.

Read half
---------

A read takes the lowest free ID of a pool of ``MAX_OUTSTANDING_READS`` at its
grant. The pool is a bitmap, and the lowest free ID comes from a balanced
tree of ceil(log2(``MAX_OUTSTANDING_READS``)) two-input levels, so the path
from the bitmap to the grant stays short at 32 IDs. The grant sets the busy
bit and records the client and ``ar_tag`` under the ID, then the request
enters a two-entry register slice (``tsh_skid``) that drives ``m_axi_ar*``.

The read enables are:

* pixel class, when a slice entry is free, an ID is free and the pixel class
  holds fewer than ``MAX_OUTSTANDING_READS`` − 2 IDs.
* other class, when a slice entry is free and an ID is free.

``m_axi_rready`` is tied high. Every R beat is registered once and then
routed by its ID. ``r_valid`` is raised only for the recorded client of a busy
ID, with the recorded tag on ``r_tag``, and ``r_data``, ``r_resp`` and ``r_last``
are broadcast to all four clients. The last beat of a burst clears the busy
bit, and the pixel count falls if the ID belonged to the pixel class. A beat
for an ID that is not busy, or outside the pool, is dropped.

The arbiter passes ``ar_len`` through unchanged and keeps no per-burst beat
count, so it accepts reads of any length that AXI4 allows. The lengths that
reach it are those of the interface specification under Memory traffic, up to
24 beats for a reference read. Beats of different IDs may interleave on any
beat, and each beat is routed on its own ID.

Write half
----------

The write half passes one burst at a time. A grant sends the address through
a two-entry slice to ``m_axi_aw*`` and makes the client the owner of the data
channel. Only the owner sees ``w_ready``, and its beats go through a second
two-entry slice to ``m_axi_w*``. The next burst may be granted in the clock in
which the owner's last beat enters the slice, so data beats of consecutive
bursts leave back to back. The data channel does not wait for the address to
be accepted at the port, because AXI4 forbids that dependency.

Both classes are enabled when a slice entry is free for the address, the
order queue is not full, and the data channel is idle or takes its last beat
in that clock.

All writes use ID 0, so the responses return in burst order. The client
index of every granted burst is pushed into an order queue (``tsh_fifo``) at
the grant. ``m_axi_bready`` is tied high, each B response is registered once,
and it is routed to the client at the head of the queue, which is popped.
``m_axi_bid`` is not used, and a response with the queue empty is dropped.
The queue holds 32 bursts between grant and response, and a full queue holds
off the next grant.

The size, burst, lock, cache, protection and QoS fields are constants (size
5, INCR, and zero).

Timing
------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
   * - Grant to ``m_axi_arvalid`` or ``m_axi_awvalid``
     - 1
   * - ``w_valid`` and ``w_ready`` to ``m_axi_wvalid``
     - 1
   * - ``m_axi_rvalid`` to the client's ``r_valid``
     - 1
   * - ``m_axi_bvalid`` to the client's ``b_valid``
     - 1
   * - Last beat routed to the ID being granted again
     - 1

Each half sustains one grant per clock and one data beat per clock. Every
output at the memory port comes from a register, and the ready inputs from
the port reach no client in the same clock. Synthesized alone with 32 IDs
and timed at the slow corner before placement, the arbiter has a worst
register-to-register path of 0.59 ns and a cell area of 1,265 µm².

Checker
-------

``tsh_axi_arb_chk`` is bound to ``tsh_axi_arb``. It keeps its own record of
the grants, the IDs on the port and the bursts in flight, and it asserts the
following.

* At most one read and one write client is granted in a clock, and the read
  slice never holds more than two granted reads.
* A read on the port carries the address and length of the oldest granted
  read, its ID is inside the pool and not outstanding, and every ID on the
  port is busy in the pool.
* Every R beat for an outstanding ID reaches the client that was granted it
  and no other, with its tag and ``r_last``, one clock later. No client sees
  a beat otherwise.
* The busy count changes by the grants minus the last beats of the previous
  clock, so every last beat frees exactly one ID.
* The pixel-class count of the pool equals the checker's own count of
  cache and vector reads granted and not yet ended by their last beat, and it
  is at most ``MAX_OUTSTANDING_READS`` − 2.
* A waiting other-class request is passed over at most ``ARB_WAIT_LIMIT``
  times, and a waiting client at most once by its class peer, for reads and
  writes.
* The data channel serves one client at a time, which is the client of the
  oldest burst granted and not yet finished. Its ``w_last`` falls on the beat
  its length gives, and no burst is granted before the previous burst's data
  was taken.
* On the port, W beats follow granted bursts with ``wlast`` on the length of
  their address, and AW addresses and lengths leave in grant order.
* Every B response reaches the client of the oldest burst without a
  response and no other, and no client sees a response otherwise.
* ``rready`` and ``bready`` are high.

Formal proof
------------

The read half is also proved with SymbiYosys (``dv/formal``). The wrapper ``tsh_axi_arb_formal`` drives the four read
clients and the read channels from free inputs and idles the write half.
Clients hold a request until it is taken, and the memory returns beats only
for IDs on the port. Every property is a one-expression immediate assertion.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``id_in_pool``, ``id_free_at_issue``
     - An ID on the port is in the pool and not outstanding
   * - ``pool_matches_reads``, ``chosen_free``, ``release_allocated``
     - The busy bitmap equals the IDs granted and not yet released, a grant
       takes a free ID and a last beat frees a held one
   * - ``beat_to_issuer``, ``beat_tag_of_issuer``, ``one_client_per_beat``,
       ``no_beat_without_read``, ``beat_to_held_id``
     - Each beat reaches the one client that was granted its ID, with the
       tag of that request, and no client sees a beat without an
       outstanding read
   * - ``pixel_count_agrees``, ``pixel_within_limit``
     - The pixel class holds at most ``MAX_OUTSTANDING_READS`` − 2 IDs
   * - ``other_within_wait``
     - An other-class request waits at most four pixel grants

Lemmas in the wrapper tie its records to the address slice, the ID pool and
the registered beat, which makes the properties inductive. With
``MAX_OUTSTANDING_READS`` = 8 the ``prove`` task (engine ``smtbmc yices``)
passes by k-induction at depth 4, an unbounded proof, in under ten seconds.
The ``cover`` task reaches a full pool, a full pixel class and a fourth pixel
grant past a waiting other-class request within 16 steps. The same proof
passes at 24 IDs in about six minutes, which is too slow for every landing,
and at 32 IDs its induction step did not finish within 25 minutes.
Four one-line faults put into a copy of the read half (pixel limit one too
high, an ID freed on every beat, a beat routed to the wrong client, the pool
never full) each failed a property in a bounded run within nine steps. The
checker carries the same properties as concurrent assertions for the
simulations. SymbiYosys is run from ``dv/formal``, because the file paths in
the script are relative to it.
