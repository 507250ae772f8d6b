Noise and scene statistics
==========================

The statistics unit (``tsh_stats``) is one registered stage on the job path
between the candidate matcher and the MC fetch, and it watches the jobs that
the MC fetch hands to the filter. At the stage it counts the low-confidence
blocks of each frame, declares scene cuts and turns the rest of a cut frame
into pass jobs. From the watched jobs, which carry the final modes and
records, it forms the confidence statistics and counts the flat, still blocks
into a temporal-difference histogram. When a frame ends, its histogram,
confidence statistics and PEAK_LATE count are published to the control
registers in one clock. The rules that software sees are those of
the section "Statistics and scene cuts" of the Topshell-TNR interface
specification. This document describes how the unit implements them.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``tsh_stats``
     - Frame settings by tag, confidence counts, results by tag, PEAK_LATE
       counts, the published registers and the queue reservation
   * - ``tsh_stats_stage``
     - Job stage, low-confidence counts, cut thresholds, cut declaration,
       restart request and pass conversion
   * - ``tsh_stats_divider``
     - Serial divider for the mean confidence
   * - ``tsh_stats_hist``
     - Watch of the final jobs, flatness test, increment queue, counter RAM
       and the register read port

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
   * - ``ctx``
     - ``tsh_ctx_if.unit``
     - Committed contexts (EN, restart, WIDTH, HEIGHT, CUT_FRAC by tag)
   * - ``jobs_in``
     - ``tsh_job_if.sink``
     - Jobs from the matcher
   * - ``jobs_out``
     - ``tsh_job_if.source``
     - Jobs to the MC fetch
   * - ``final_jobs``
     - ``tsh_job_if.monitor``
     - Jobs from the MC fetch to the filter, with their final modes
   * - ``lut``
     - ``tsh_lut_if.reader``
     - Noise LUT read by tag and index, sigma one clock later
   * - ``frame_has_peaks``, ``peaks_tag``
     - in
     - From the matcher, with the job on ``jobs_in``: that job or an earlier
       job of the frame with tag ``peaks_tag`` was given a window entry with
       a valid peak (see Job stage)
   * - ``peak_late``, ``peak_late_tag``
     - in
     - One-clock pulse for each window of frame ``peak_late_tag`` whose peaks
       were not ready
   * - ``scene_cut``
     - out
     - One-clock pulse when a cut is declared, for SCENE_CUTS and IRQ
       SCENE_CUT
   * - ``restart_next``, ``restart_tag``
     - out
     - Restart request for the frame with tag ``restart_tag`` (see Restart
       request)
   * - ``confidence_mean``, ``confidence_low``
     - out, 8 and 16 bits
     - CONFIDENCE of the last published frame
   * - ``peak_late_count``
     - out, 16 bits
     - PEAK_LATE of the last published frame
   * - ``hist_index``, ``hist_count``
     - in 8 bits, out 16 bits
     - HIST read port. ``hist_count`` in a clock is entry ``hist_index`` of
       the clock before.

Job stage
---------

Jobs pass through a ``tsh_skid``, so ``jobs_out`` is driven from registers
and ``jobs_in.ready`` depends only on registered state and on the live bits
of the contexts. At best one job passes per clock. A job is taken when
``jobs_in.valid`` and ``jobs_in.ready`` are both high, and everything below is
evaluated in that clock.

A job is counted when its frame is searched and its block row is complete.
The frame is searched when its context has EN set and restart clear and the
frame is not marked for restart by ``restart_next``. The row is complete when
``lines`` is 8. A counted job has low confidence when its record confidence
is below 128 or its record has ERROR set. The record's gain confidence,
which only the filter uses, plays no part here or in the confidence
statistics. The low count starts from zero with
the frame's first job. The stage also records, by tag, whether the frame is
searched, for the confidence statistics.

The cut threshold of a frame is *T* = (CUT_FRAC × *B*) >> 8, where *B* is
WIDTH/16 × HEIGHT/8 of the frame's context. A table holds *T* for each of the
four tags. One tag is refreshed every clock in two registered steps, *B* in
the first and *T* in the second. A context changes only when its tag becomes
live, so the stage holds its input in the clock in which a live bit rises and
in the four clocks after it, by which time every entry is current. The first
job of a frame comes much later in practice, and the hold costs nothing.

A cut is declared at a counted job when all of these hold:

* no cut has been declared in the frame;
* CUT_FRAC of the frame is not zero;
* ``frame_has_peaks`` is high and ``peaks_tag`` is the job's tag;
* the low count including this job is at least *T*.

The cut block is normally the block whose low confidence brings the count to
*T*. With a threshold of 0 it is the first counted block, and when the count
reached *T* before the frame had a peak it is the first counted block after
``frame_has_peaks`` rises. The matcher raises ``frame_has_peaks`` with the
frame's tag exactly from the job of the first block that it gave a window
entry with a valid peak, and keeps it high with every later job of the
frame. Earlier would move the cut ahead of the specification's block, and
later would move it behind. ``scene_cut`` is high in the clock after the cut job is taken. The cut
job itself leaves unchanged. Every later job of the frame, and every job of a
frame marked for restart, leaves as a pass job:

.. list-table::
   :header-rows: 1

   * - Field
     - Pass job
   * - ``seq``, ``lines``, ``last_row``, ``row_end``, ``frame_end``
     - Unchanged
   * - ``record.tag``, ``record.row``, ``record.col``
     - Unchanged
   * - ``mode``
     - ``MODE_PASS``
   * - Every other field of ``record``, ``reads``, ``mv_above``,
       ``above_usable``, ``left_usable``
     - Zero

``jobs_in.ready`` is also low while the histogram queue could fill (see
Histogram).

Restart request
---------------

A cut in frame *N* restarts frame *N* + 1 when it is searched, not when it is
committed. In the clock after the cut job is taken, ``restart_next`` is set
and ``restart_tag`` is loaded with the cut frame's tag plus one, which is the
tag of the next frame in input order. ``restart_next`` stays set until the
``frame_end`` job of the frame with that tag is taken by the stage, and it is
clear from the next clock on. A frame is marked for restart while
``restart_next`` is set and ``restart_tag`` equals its tag.

The matcher treats a frame as restarted when it is marked at the time its
gather stage passes the frame's first block. For a frame with EN set and no
restart at its commit that is after the reference of the frame before it is
written, so every job of the cut frame has passed the stage and the request
is set by then. The marked frame then reads no previous vector, asks for no
peak and does not rotate the cache. The tag
cannot belong to an older frame still in the block for the same reason. The
frame after a restarted frame then searches without peaks, as the section
"Candidates" of the candidate matcher document describes.

The stage turns every job of a marked frame into a pass job and records the
frame as not searched, so the frame is unchanged at the output and publishes
zero statistics even before the matcher reads the request. A frame marked
this way shows RESTARTED in STATUS only when its commit also restarted it.

The blocks of a marked frame reach the stage as PASS jobs with zero records,
so the conversion here changes them no further. It matters for the jobs of
a frame whose first block the matcher had taken before the mark was set,
which is possible only for a frame the matcher does not search anyway.

Confidence statistics
---------------------

The confidence statistics are taken from the jobs as the filter takes them
from the MC fetch, so every record is final. A job is counted when the stage
recorded its frame as searched and ``lines`` is 8. Its confidence is that of
its record, or 0 when the record has ERROR set. A block with a read error in
the search or in the MC fetch, and every block after a cut, whose record is
zero, therefore counts with confidence 0 and as low. The low count, the
block count and the sum start from zero with the frame's first job.

With the frame's ``frame_end`` job the counts are registered, and in the next
clock a frame with counted blocks starts the divider. The divider is a
restoring divider that forms one bit of floor(sum / blocks) per clock, eight
bits in eight clocks. Because no confidence exceeds 255, the quotient always
fits eight bits. The last bit is given combinationally with ``done``, so a new
division can start in the clock of the last step. A frame with counted blocks
has at least eight jobs, and each passes the watched interface in a clock of
its own, so its end never finds the divider busy. A frame without counted
blocks takes a mean of 0 without the divider. The frame's result is then
stored under its tag:

.. list-table::
   :header-rows: 1

   * - Result field
     - Value
   * - ready
     - Set when the mean is known, cleared when the frame is published
   * - publish
     - EN of the frame's context
   * - searched
     - The frame was searched
   * - mean
     - floor(sum / blocks), 0 for no counted block
   * - low
     - Low count, saturated at 65535

The cut count at the stage and the low count published can differ for a
frame with a read error in the MC fetch. That error is found after the job
has passed the stage, so the cut decision counts the block with its search
confidence.

PEAK_LATE
---------

Each ``peak_late`` pulse adds one to the count of its tag, which saturates at
2047 (a frame has at most 1,024 windows). The count is published, and cleared,
together with the frame of that tag, and a frame that was not searched
publishes 0. A pulse must come before the last job of its frame reaches the
filter.

Histogram
---------

In the clock in which the filter takes a job from the MC fetch, the unit
presents the job's tag and ``mean_luma`` >> 6 to the LUT and registers the
job with the difference ``zero_sad`` − ``sad`` as a 20-bit signed value. One
clock later, with the frame's sigma:

* the block is flat when ``activity`` ≤ 24 × sigma;
* the block is still when its mode is ``MODE_FILTER``, ``lines`` is 8,
  ``zero_sad_valid`` is set and ``zero_sad`` − ``sad`` ≤ 5 × sigma;
* its entry is 16 × (``mean_luma`` >> 8) + min(15, ``zero_sad`` >> 9).

Each flat and still job, and each ``frame_end`` job, enters a 16-entry queue
of hit flag, frame-end flag, tag and entry. A ``frame_end`` job that is also
flat and still makes one queue entry, and its count is made first.

The counts are held in one ``tsh_ram_1r1w`` of 512 words of 16 bits, which
maps to one ``fakeregfile_128x64`` with four words to a row. The top address
bit selects one of two banks. One bank is the published copy and the other
is the working copy of the frame being counted. A count is read in one clock
and written back incremented in the next, saturating at 65535. A read in the
clock of the previous write to the same entry is given the written value.

Each bank has 256 touched bits, set when an entry is written. An entry whose
touched bit is clear counts from zero and reads as zero, whatever the RAM
holds. When a bank becomes the working copy, its touched bits are cleared in
one clock, so starting a frame costs nothing.

Control moves ``hist_index`` only in the setup phase of a HIST read. The unit
holds the published value of the last entry it fetched and fetches the entry
at ``hist_index`` from the published bank whenever it does not hold it
already, which happens for a new index and once after each publication. The
fetch takes the RAM read port in that clock and a queued increment waits.
Every HIST read costs the increments at most one clock of the two that an
APB transfer lasts.

Every job between the stage input and the watched interface can still add one
entry to the queue. The stage therefore counts those jobs, and it holds new
jobs while that count, the queued entries and the registered watched job
together reach 16. The queue cannot overflow for any job rate or pattern of
register reads. In normal operation the jobs inside the MC fetch and the
queue stay well below that limit, and the stage is not held.

Publication
-----------

A frame is published when the head of the queue is its frame end, every
count of the frame has been written and its result is ready. In that clock,
for a frame with EN set, the bank that was counted becomes the published
copy, the other bank becomes the working copy with its touched bits cleared,
and ``confidence_mean``, ``confidence_low`` and ``peak_late_count`` are
loaded. A frame with EN clear changes nothing. A register read whose access
phase falls in the clock of publication returns the previous frame's values,
and a read in any later clock returns the new ones. A HIST read whose setup
phase falls in the clock of publication already fetches from the new bank.

Publication follows the frame's last job into the filter by a few clocks, or
by up to ten clocks when its mean is still being divided. This is before the
filter has finished that block. It changes nothing that software can see,
because FRAME_DONE comes after the frame has left the output.

Restarted frames count nothing and publish zero in every register. The jobs
of a partial block row are not counted. A frame that has no counted block
publishes a mean of 0.

Storage
-------

.. list-table::
   :header-rows: 1

   * - State
     - Bits
     - Reset
   * - Counter RAM, two banks of 256 × 16
     - 8,192 (one register-file macro)
     - no
   * - Touched bits
     - 512
     - yes
   * - Job stage, two jobs
     - 336
     - no
   * - Increment queue, 16 × 12
     - 192
     - no
   * - Thresholds, counts, results by tag, PEAK_LATE counts
     - about 420
     - yes

``make synth-unit-tsh_stats`` counts 1,733 flip-flops in the unit.

Checker
-------

``tsh_stats_chk`` is bound to ``tsh_stats`` and asserts the following.

* Jobs leave the stage in the order they enter it, none is lost or added, at
  most two are inside, and each leaves exactly as a reference model of the
  cut rule predicts, unchanged or as a pass job.
* ``scene_cut`` and ``restart_next`` with ``restart_tag`` follow the same
  model, with thresholds computed from the contexts.
* Every job after the cut job of a frame leaves as a pass job.
* The low count of the stage, and the low count, block count and sum of the
  confidence statistics, never decrease within a frame and are zero after
  its end.
* The divider is started only when it is idle or in its last step, with a
  sum below 256 times the block count, and returns floor(sum / blocks).
* Every count written is one more than the checker's copy of that entry,
  saturated, and the entries are written in the order in which flat, still
  blocks pass the watched interface, recomputed from the jobs and the sigma
  returned. A frame is published only after its last count is written.
* ``hist_count`` equals the checker's copy of the published histogram in
  every clock, the new copy from the clock after publication.
* The queue never overflows, and queued entries and jobs in flight never
  exceed its depth.
* The published values and the bank change only in the clock after a
  publication, and every publication swaps the banks.
