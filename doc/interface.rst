Topshell-TNR interface specification
====================================

Topshell-TNR is a recursive temporal noise reducer for 12-bit 4:2:2 YCbCr
video at four pixels per clock. Video enters on an AXI4-Stream slave and
leaves on an AXI4-Stream master. The block keeps its reference frame, a
decimated copy of the luma, the window spectra and the vector field in DDR,
which it reaches through one AXI4 master. Firmware programs it through an
APB4 slave and is told of events by one interrupt line. Everything runs on
one clock, so there is no clock-domain crossing.

This document specifies what is seen at the ports and in memory, fully
enough to build a reference model from. The arithmetic of each processing
stage is given in the section of that stage.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``MAX_LINE_WIDTH``
     - 640 to 4096, a multiple of 64
     - 1920
     - Widest line the block accepts, in pixels. It sizes the line buffer
       and the decimation and error rows.
   * - ``CACHE_KB``
     - 16 to 128, a power of two
     - 64
     - Nominal capacity of the reference tile cache in KiB. Its lines hold
       960 x ``CACHE_KB`` bytes (see Reference tile cache, Groups and set
       mapping).
   * - ``MAX_OUTSTANDING_READS``
     - 8 to 32
     - 24
     - Number of AXI read IDs, and so of reads in flight.

Ports
-----

The top module is ``tsh_top``. Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - Video input handshake
   * - ``s_axis_tdata``
     - in
     - 96
     - Four pixels
   * - ``s_axis_tuser``
     - in
     - 1
     - Start of frame, on the first beat of line 0
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a line
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Video output handshake
   * - ``m_axis_tdata``
     - out
     - 96
     - Four pixels
   * - ``m_axis_tuser``
     - out
     - 1
     - Start of frame, on the first beat of line 0
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a line
   * - ``m_axi_aw*``
     - out, ``awready`` in
     - ``awid`` 5, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst``
       2, ``awlock`` 1, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4
     - AXI4 write address channel
   * - ``m_axi_w*``
     - out, ``wready`` in
     - ``wdata`` 256, ``wstrb`` 32, ``wlast`` 1
     - AXI4 write data channel
   * - ``m_axi_b*``
     - in, ``bready`` out
     - ``bid`` 5, ``bresp`` 2
     - AXI4 write response channel
   * - ``m_axi_ar*``
     - out, ``arready`` in
     - as the write address channel
     - AXI4 read address channel
   * - ``m_axi_r*``
     - in, ``rready`` out
     - ``rid`` 5, ``rdata`` 256, ``rresp`` 2, ``rlast`` 1
     - AXI4 read data channel
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 request
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Interrupt, high while any enabled bit of IRQ_STATUS is set

Every port other than ``clk`` is timed against the rising edge of ``clk``
at the port with the budget below. The block must meet its side of the
budget at the slow and fast corners, and the logic around it the other side.

.. list-table::
   :header-rows: 1

   * - Delay
     - Maximum
     - Minimum
     - Meaning
   * - Input
     - 625 ps
     - 0 ps
     - An input is stable at most 625 ps after the edge (20% of the
       period) and may change right after the edge.
   * - Output
     - 625 ps
     - -50 ps
     - An output must be stable 625 ps before the next edge and must not
       change until 50 ps after the edge, the hold time of the receiver.

Video streams
-------------

A beat carries four horizontally adjacent pixels. Pixel *i* of a beat
(*i* = 0 is the leftmost) occupies ``tdata[24i+23:24i]``. A pixel holds its
luma sample Y in bits 11 to 0 and its chroma sample C in bits 23 to 12. C is
Cb at even pixel columns and Cr at odd ones, so every beat holds two Cb and
two Cr samples. Samples are unsigned 12-bit codes.

``tlast`` is asserted on the last beat of every line and ``tuser`` on the
first beat of line 0 of every frame. The output stream has the same format.
A frame of width *W* and height *H* is *H* lines of *W*/4 beats.

The input may pause between any two beats. The output never inserts a beat
that the input did not cause, and it leaves every pixel of a frame exactly
once, in raster order. The output may be held off by ``m_axis_tready`` for any
time. Once the line buffer is full, the hold-off reaches the input as
``s_axis_tready`` low, and no pixel is lost.

The line buffer holds 20 lines of a frame wider than ``MAX_LINE_WIDTH``/2, 40
lines of a frame up to ``MAX_LINE_WIDTH``/2 wide and 80 lines of a frame up to
``MAX_LINE_WIDTH``/4 wide. When a frame's width lies in another of these three
ranges than the width of the frame before it, the frame's first line waits
with ``s_axis_tready`` low until every line of the earlier frames has left
``m_axis`` and, for a frame with EN set, has been read for its reference
tiles. The first beats of that line, up to one line buffer word of 16 pixels,
can be accepted before the wait.

Frame format and length checks
------------------------------

The frame size is taken from FMT as committed at the frame's start (see
`Shadow registers and commit`_). The width is a multiple of 16 from 128 to
``MAX_LINE_WIDTH`` and the height a multiple of 8 from 128 to 4096. The block
makes every received frame into a frame of that format, or into a shorter
frame when the input ends it early:

.. list-table::
   :header-rows: 1

   * - Input
     - Result
     - ERROR bit
   * - Beats before the first start of frame after reset, or after a long
       frame's last line
     - Accepted and dropped
     - none
   * - A line whose ``tlast`` comes before beat *W*/4 (short line)
     - The line is completed by repeating its last received beat until it
       has *W*/4 beats. ``s_axis_tready`` is low while the padding beats
       are made.
     - SHORT_LINE
   * - A line without ``tlast`` on beat *W*/4 (long line)
     - Beat *W*/4 ends the line. Later beats up to and including the next
       beat with ``tlast`` are accepted and dropped.
     - LONG_LINE
   * - ``tuser`` on a beat while a line is incomplete
     - The incomplete line is padded as a short line, the frame ends, and
       the beat with ``tuser`` starts the next frame
     - SHORT_LINE, and SHORT_FRAME if fewer than *H* lines were received, a
       padded line counting as received
   * - ``tuser`` before line *H* − 1 is complete (short frame)
     - The frame ends after its last received line, which is its last
       line at the output. The new frame is accepted at once.
     - SHORT_FRAME
   * - More than *H* lines before the next ``tuser`` (long frame)
     - Lines after line *H* − 1 are accepted and dropped up to the next
       beat with ``tuser``
     - LONG_FRAME

A short frame is never padded to full height, because the output runs no
faster than the input and padding would hold off most of the next frame.
Note that the ``tuser`` flag of a beat is examined before the beat is
accepted, so a beat with ``tuser`` that arrives while padding is in progress
waits with ``s_axis_tready`` low and then starts the next frame. The commit
of the new frame happens in the clock in which that beat is accepted.

A frame that set any of the four input ERROR bits is an errored frame, and
the frame after it is restarted. A frame ends either with line *H* − 1 or,
for a short frame, with the last line received before the next ``tuser``.

At most four frames can be inside the block at once. A fifth start of frame
waits with ``s_axis_tready`` low until the oldest frame has left the output.
This can only happen with very short frames. ``s_axis_tready`` depends on
``s_axis_tuser`` in the same clock for this reason, and never on
``s_axis_tvalid``.

Frame processing
----------------

Each frame is processed in one of three ways, decided at its commit:

.. list-table::
   :header-rows: 1

   * - Committed state
     - Output
     - Memory traffic
   * - EN clear
     - The input frame, unchanged
     - None
   * - EN set and the frame restarted
     - The input frame, unchanged
     - Reference tiles, decimated luma, spectra and a zero vector field are
       written
   * - EN set, not restarted, BYPASS set
     - The input frame, unchanged
     - As for a filtered frame
   * - EN set, not restarted, BYPASS clear
     - The filtered frame
     - Reference tiles, decimated luma, spectra and vector field are
       written, and the previous reference is read

A frame is restarted when any of these holds at its commit:

* it is the first frame after reset;
* RESTART was written since the previous commit;
* EN is set and the previous committed frame had EN clear;
* the committed WIDTH or HEIGHT differs from the previous committed frame's;
* the previous frame was an errored frame.

A frame that follows a scene cut is also restarted, but when it is searched
rather than at its commit (see Statistics and scene cuts).

A frame is searched when it has EN set and is restarted neither at its commit
nor by a scene cut. A restarted frame of either kind reads no reference, no
previous vector field and no peaks, so no REF_READ or vector-field AUX_READ
error can arise in it. It still reads its own decimated luma to form its
spectra. The correlation of a frame restarted by a scene cut runs as for a
searched frame, because it starts before the cut is known, so its decimated
luma and spectrum reads and their AUX_READ errors are those of a searched
frame.

Sustained rate
~~~~~~~~~~~~~~

With no output backpressure and 128 clocks of read latency, the input is
never held off for frames from 640 to 1920 pixels wide in the default build
(``MAX_LINE_WIDTH`` 1920, ``CACHE_KB`` 64 and 24 outstanding reads),
provided that a line of *W* pixels takes at least 592.6 × *W* / 1920 clocks
on average and that a frame of *H* lines is followed by at least
*H* × 45 / 1080 lines of blanking. The rate has been measured at 640 and
1920 pixels. These are the line period and the vertical blanking of the
1080p480 raster (2200 × 1125 samples) scaled to the frame, and they give
every block 39.5 clocks whatever the width. The narrowest frame is set by
the matcher, whose first block of a row waits for the final record of the
second block of the row above, so a row of fewer blocks hides less of the
search latency.

The first block row of a frame is the slowest, because the cache starts
it empty after the rotation and its first block waits for the previous
vectors. In the default build a 640-pixel frame has the 40-line layout of
the line buffer, which absorbs this. In a build with ``MAX_LINE_WIDTH``
below 1280 the same frame has the 20-line layout, and its first block row
can hold the input off for a few hundred clocks.

A narrower frame, shorter blanking, a smaller cache or fewer outstanding
reads can also hold the input off with ``s_axis_tready`` low. No pixel is
lost, the hold-off sets no ERROR bit, and the output is the same as at any
other rate. Frames wider than 1920 pixels have the same budget per block but
their rate has not been measured.

The correlation sets a rate of its own. The FFT engine takes 4,387 to 4,472
clocks a window (``make test``, test ``fft_busy``), and at the line period
and blanking above a window row brings 5,057 clocks of input for each of its
windows, whatever the width. An input faster than the engine, such as 1920 ×
1080 frames at one beat a clock without blanking (518,400 clocks a frame
against 526,440 to 536,640 clocks of windows) or back-to-back frames of 256
lines (122,880 clocks against 131,610 to 134,160), is held off with
``s_axis_tready`` low once three window events are waiting for the
correlation, in mid-frame if need be, until the DEC reads of the oldest
window row have ended. An event is a window row whose decimated luma has been
written, or the end of a short frame with EN set. A start of frame is also
held while the DEC slot that it will write still holds a window row that the
correlation has not read. From then on the input runs at the rate of the
engine, and frames of one window somewhat below it. Frames of 1920 × 256
back to back take about 132,300 clocks each once the hold-off has set in
(``make test``, test ``back_to_back`` seed 401). Every window of every
frame is correlated against its own decimated luma, the hold-off sets no
ERROR bit, and this holds for every ``MAX_LINE_WIDTH`` from 640 to 4096. At
the 1080p480 raster, and at 640 pixels with the blanking above, no more than
one event waits, so the input is never held off by the correlation.

The rule above does not cover the peaks. The last window row of a frame is
correlated after the frame ends, and it is asked for again only by the
blocks of that window row in the next frame. In a frame of one window row
(HEIGHT below 256) these are the first blocks, so the peaks are in time only
when the blanking and the next frame's first seven lines last longer than
the correlation of the row, about 4,400 clocks per window (see Memory
traffic). A frame that follows sooner finds its windows late and sets
PEAK_LATE, as the rules of Correlation peaks give. The same holds for an
input held off by the correlation. The correlation then runs up to four
window rows behind the input, so a frame of few window rows (about five or
fewer, HEIGHT below 768) can find windows of the frame before late.

Pass-through arithmetic
~~~~~~~~~~~~~~~~~~~~~~~

An unchanged frame leaves the block bit-exact as the block made it from the
input by the length checks above. The reference tiles of a frame hold
exactly the pixels that leave on ``m_axis`` for it.

Motion estimation and filtering
-------------------------------

A frame that is filtered (EN set, not restarted, BYPASS clear) is processed
in blocks of 16 × 8 pixels against the reference, which is the previous frame
with EN set as it was written to its reference buffer. Block (*bx*, *by*)
has its top-left pixel at (*X0*, *Y0*) = (16\ *bx*, 8\ *by*). Blocks are
processed in raster order within the frame. Every rule below is exact, and
the reference model follows it bit for bit. Divisions written as ``/`` with
a power of two and ``>>`` are floors of signed values (arithmetic shifts).

A frame with BYPASS set is searched in the same way and its vector field is
written, but every pixel leaves unchanged (*k* = 1 below). A restarted frame
is neither searched nor filtered and writes a zero vector field. The lines of
a block row that a short frame leaves incomplete leave unchanged.

Vectors
~~~~~~~

A vector (*vx*, *vy*) is in half pixels, with −96 ≤ *vx* ≤ 96 and
−48 ≤ *vy* ≤ 48. Every vector that a block is given, searched or written is
clamped to that range first. Clamping takes each component to the nearest
limit.

Reference samples
~~~~~~~~~~~~~~~~~

*W* and *H* are the frame's WIDTH and HEIGHT. The reference luma sample at
pixel (*x*, *y*) is *R*\ (*x*, *y*) = Y of the reference at
(clamp(*x*, 0, *W* − 1), clamp(*y*, 0, *H* − 1)), so coordinates outside the
frame take the nearest edge sample. The reference chroma sample is
*Q*\ (*x*, *y*) = C of the reference at (*x'*, clamp(*y*, 0, *H* − 1)), where
*x'* keeps the parity of *x*: *x'* = *x* for 0 ≤ *x* < *W*, *x'* = *x* mod 2
for *x* < 0, and *x'* = *W* − 2 + (*x* mod 2) for *x* ≥ *W*. Chroma therefore
never mixes Cb with Cr.

Prediction
~~~~~~~~~~

The luma prediction of block pixel (*i*, *j*) at vector *v*, for any
integer *i* and *j*, is built from *a* = *X0* + *i* + (*vx* >> 1),
*b* = *Y0* + *j* + (*vy* >> 1), *fx* = *vx* & 1 and *fy* = *vy* & 1:

* *h*\ (*y*) = (2 − *fx*) · *R*\ (*a*, *y*) + *fx* · *R*\ (*a* + 1, *y*)
* *P*\ :sub:`v`\ (*i*, *j*) = (*h*\ (*b*) + *h*\ (*b* + 1) + 2) >> 2 when
  *fy* = 1, and (*h*\ (*b*) + 1) >> 1 when *fy* = 0.

Chroma is sampled every second pixel in each of Cb and Cr, so a half-pixel
vector is a quarter of a chroma sample. The chroma prediction uses
*a* = *X0* + *i* + 2 · (*vx* >> 2), *g* = *vx* & 3 and the same *b* and
*fy*:

* *h*\ (*y*) = (4 − *g*) · *Q*\ (*a*, *y*) + *g* · *Q*\ (*a* + 2, *y*)
* *P*\ :sub:`v`\ (*i*, *j*) = (*h*\ (*b*) + *h*\ (*b* + 1) + 4) >> 3 when
  *fy* = 1, and (*h*\ (*b*) + 2) >> 2 when *fy* = 0.

Search
~~~~~~

The current luma of the block is *C*\ (*i*, *j*) for *i* from 0 to 15 and *j*
from 0 to 7. The SAD at a vector is the sum over the block of
\|\ *C*\ (*i*, *j*) − *P*\ :sub:`v`\ (*i*, *j*)\|. The cost is
SAD + LAMBDA × (\|\ *vx* − *px*\| + \|\ *vy* − *py*\|), where (*px*, *py*) is
the block's predictor.

The predictor is the component-wise median of the final vectors of the
blocks above-left, above and above-right, taken from the current frame. A
block that does not exist, or whose vector is not valid (VALID clear in its
record), is replaced by the block above when that one exists and is valid,
and otherwise by the zero vector. Blocks of block row 0 use the zero vector.

The candidate list holds up to eight vectors in this order:

#. the zero vector, when the block's window admits the zero-vector fallback
   (see Confidence and block mode) or the block is at rest (see below);
#. the temporal candidate, which is the previous frame's vector record of the
   same block when the frame has temporal candidates (see below), the
   32-byte beat that holds the record was read without error and its VALID
   bit is set;
#. the window's peaks (see Correlation peaks) in the table's order;
#. the first entry of the horizontally nearest window;
#. the first entry of the vertically nearest window.

A searched frame *N* has temporal candidates when frames *N* − 1 and
*N* − 2 in input order were both searched (see Frame processing). The
vectors of a restarted frame are zero, and a frame whose predecessor was
restarted searches without peaks and finds vectors near zero, so neither
gives a useful candidate, and its zero band would be read again through
them. A searched frame whose predecessor was searched reads the previous
vector field, for its temporal candidates and for the rest test below. It
reads the records of block rows 0 and 1 at the first block of its block row
0, and those of row *r* + 1 at the first block of every later block row
*r*, up to row HEIGHT/8 − 1, each only when the row holding that first block
is complete. A row is read as the beats that hold its records (see Vector
field), and every beat read with a response other than OKAY sets
ERROR.AUX_READ, whether or not the blocks of that row are searched. Any
other frame reads no vector record and sets no AUX_READ through the vector
field. A record is usable when its beat was read without error and its VALID
bit is set.

A block of a searched frame whose predecessor was searched is at rest
when its record in the previous vector field is not usable, or when the
record is usable, its vector lies within 2 of the zero vector in both
components (\|\ *vx*\| ≤ 2 and \|\ *vy*\| ≤ 2) and, in a frame without
temporal candidates, its CONFIDENCE is at least 128. A block at rest has
the zero vector as a candidate whatever its window admits. Rest does not
make the window admit the fallback, so the FALLBACK mode and its reads at
the zero vector depend on the window alone (see Confidence and block mode).
In a frame without temporal candidates the previous frame searched without
peaks, so every one of its vectors lies near zero and only a confident one
shows a block at rest. A record that is not usable puts its block at rest,
so that a read error does not keep a static block off the zero vector in
the frames that follow.

A block belongs to window (*wx*, *wy*) = (min(*X0* / 128, *NX* − 1),
min(*Y0* / 128, *NY* − 1)) of the frame's *NX* × *NY* windows. The
horizontally nearest window is *wx* − 1 when *X0* + 8 < 128\ *wx* + 64 and
*wx* + 1 otherwise, or the other side where that window does not exist, and
the vertically nearest likewise with *Y0* + 4 and 128\ *wy* + 64. Each
candidate is clamped, and a candidate is dropped when it equals an earlier
kept candidate. A candidate near an earlier one is kept, because the
refinement reaches different vectors from each. From the zero vector no
final vector has both components at 2 or more, while from a peak at (2, 1)
the refinement reaches (3, 3).

The search then evaluates, in this order, where an evaluation computes the
cost at a vector and the best vector changes only to one of strictly lower
cost:

#. every kept candidate, giving the best vector *c*;
#. the four integer steps *c* + (−2, 0), *c* + (2, 0), *c* + (0, −2) and
   *c* + (0, 2), each skipped when it leaves the vector range;
#. one horizontal half step from the best vector so far, *b*, skipped when
   it leaves the range. With *K* the cost at *c*, and *L* and *R* the costs
   at *c* + (−2, 0) and *c* + (2, 0), where a skipped step counts as the cost
   2^20 − 1, which no evaluation reaches, the step goes

   * when *b* lies at *c* + (2, 0), towards −1 if *K* − *R* < *L* − *K*, and
     towards +1 otherwise;
   * when *b* lies at *c* + (−2, 0), towards +1 if *K* − *L* < *R* − *K*,
     and towards −1 otherwise;
   * otherwise towards −1 if *L* < *R*, and towards +1 otherwise;

#. one vertical half step from the best vector after the horizontal step,
   chosen in the same way from *K*, the costs *U* and *D* at *c* + (0, −2)
   and *c* + (0, 2), and the vertical position of that vector against *c*.

The first two cases place the half step on the side of the cost minimum
that the three costs of a V-shaped cost curve point to.

A vector already evaluated for the block may be evaluated again, which
changes nothing. The block's final vector is the best vector after the
vertical step, and its SAD and cost are those at that vector. ZERO_SAD is
known only when a kept candidate or the final vector is the zero vector, and
it is then the SAD at the zero vector, whatever its value.

Confidence and block mode
~~~~~~~~~~~~~~~~~~~~~~~~~

The block's mean luma is *m* = (sum of *C*) >> 7, and σ is NOISE_LUT[*m* >> 6]
of the frame's commit, in sixteenths of a code. The expected SAD of a good
match under noise alone is *E* = 9σ, and the excess of the block is
*x* = max(0, SAD − *E*), with SAD at the final vector.

A final vector with an odd *vx* or an odd *vy* is a half-pel vector. Its
bilinear prediction of textured content differs from the current block by
an interpolation error that grows with the detail of the texture, so a
right half-pel match can have a large *x*. The search has measured that
detail in two places, with *b*, *c*, *K*, *L*, *R*, *U* and *D* as in
Search and *b* taken as the best vector after the four integer steps.

The first is the reference vector. It is *b* when a half step has moved the
best vector, so that the final vector differs from *b*. Otherwise it is *c*
when *K* > min(*L*, *R*, *U*, *D*), and the first of the four integer steps,
in the order *c* + (−2, 0), *c* + (2, 0), *c* + (0, −2) and *c* + (0, 2),
whose cost is min(*L*, *R*, *U*, *D*) when *K* is not above it. At least one
step of each axis lies in the vector range, so the reference vector has
always been evaluated, and it lies at least half a pixel from the final
vector in one axis. *F* is the SAD at the reference vector. The second is
*G*, the largest SAD of those of the four integer steps that lie in the
vector range. Neither includes the LAMBDA term of its cost. The block
itself gives a third measure, its detail
*d* = max(0, *A* − 16σ), where *A* is the sum of
\|\ *C*\ (*i* + 1, *j*) − *C*\ (*i*, *j*)\| over *i* from 0 to 14 and of
\|\ *C*\ (*i*, *j* + 1) − *C*\ (*i*, *j*)\| over *j* from 0 to 6, at full
precision (at most 950,040), and 16σ is about what noise adds to it.

With *y* = max(0, *F* − *E*), *g* = max(0, *G* − *E*) and the limit
*t*\ (*u*, *k*) = min(*x*, 4 × max(0, *x* − ((*k* × *u*) >> 5))), the
excess of a block with a half-pel final vector is:

* *t*\ (*y*, 18) when the block has not been given a window entry with a
  valid peak (see Correlation peaks);
* min(*t*\ (*y*, 18), *t*\ (*g*, 12), *t*\ (*d*, 13)) when it has been
  given one and *x* ≤ (29 × *g*) >> 5;
* min(*t*\ (*y*, 18), *t*\ (*g*, 12)) when it has been given one and
  *x* > (29 × *g*) >> 5.

The excess of any other block is *x*. The confidence is

   255 − min(255, (excess × CONF_GAIN) >> 10)

and the block has low confidence when it is below 128.

A right half-pel match removes most of the misregistration that *F*
contains, and where the search ends next to the motion its excess falls to
zero when *x* is at most 18/32 of *y*. Where the best candidate lay a pixel
or more off the motion in both axes, the refinement ends half a pixel from
it and *F* lies only half a pixel further away, so *x* stays close to *y*.
One of the four steps then lies well over a pixel from the motion, and *G*
carries that misregistration, so the excess falls to zero when *x* is at
most 12/32 of *g*.

On textures with detail at the pixel scale or of high contrast, the
misregistration of half a pixel is nearly as large as the difference from
an unrelated picture, so both ratios of a right match are set by the
texture and not by the match. What remains above the noise at a right
half-pel vector is then the interpolation error of the block's own texture,
which typically lies between 0.15 and 0.35 of its detail, while an
unrelated prediction of smooth or contrasty content differs from the block
by more than 13/32 of its detail. A right match lies in a minimum of the SAD
surface, so the detail counts only for a block whose *x* is at most 29/32
of *g*. A block that matches nowhere, as at a scene cut, has about the same
SAD at every vector and improves on every measure by little more than the
smoothing of the bilinear prediction, so it keeps its excess.

The detail term cannot tell every match from a mismatch on a texture whose
detail lies at the half-pixel scale. There an unrelated block and a block
a pixel or more off the motion reach the same ratio of *x* to *d* as a
right one, and such a block is rated confident when its SAD surface shows a
minimum. A scene cut between two such textures of low contrast can then
stay below the CUT_FRAC count.

A block given no valid peak searches from the zero vector and its temporal
candidate only. On a pan beyond its reach the search runs down the cost
slope to the edge of the refinement, where *G* lies uphill and a wrong
vector would look like a right half-pel match, so such a block is judged by
*F* alone. *F* lies next to the final vector rather than at *c* for the
same reason. Both leave out the LAMBDA term so that a large LAMBDA cannot
raise the confidence of a block.

The gain confidence *q* = 255 − min(255, (*x* × CONF_GAIN) >> 10) is the
confidence without the half-pel excess. It equals the confidence of a block
whose final vector is not half-pel, and only the filter gain uses it (see
Filter). The filter gain must follow the error of the prediction, which
at a half-pel vector includes the interpolation error. A gain taken from
the confidence would filter that error into the output, and on detailed
textures the output would then be noisier than the input. The block mode,
the vector record, the statistics and the scene cut take the confidence.

The zero gain confidence *q*\ :sub:`0` = 255 − min(255,
(*x*\ :sub:`0` × CONF_GAIN) >> 10), with *x*\ :sub:`0` = max(0, ZERO_SAD − *E*)
and the block's *E*, is the gain confidence of the zero vector. ZERO_SAD is a
SAD without the LAMBDA term (see Search), and *x*\ :sub:`0` has no half-pel
term. A block whose ZERO_SAD is not known has *q*\ :sub:`0` = 0. Only a
FALLBACK block uses *q*\ :sub:`0` (see Filter). Its window admits the
fallback, so the zero vector is its first candidate, which is always kept,
and its ZERO_SAD is always known.

The window admits the zero-vector fallback when any of these holds for the
frame:

* it has no valid peak;
* its phase plane passes the zero test (see Correlation peaks);
* the height of its first entry is below 8,192, a quarter of a perfect
  match.

The last case covers flat content and pure noise. The windowed phase plane
of two frames of independent noise has its highest peak at a random
position, and its height lies between about 3,300 and 5,900 at any noise
level, while a real displacement of textured content at sigma 32 typically
reaches 14,000 or more. Each block gets a mode:

.. list-table::
   :header-rows: 1

   * - Condition, first that applies
     - Mode
   * - A luma or chroma reference read for the block returned an error
     - PASS, and its record is zero with ERROR set
   * - Low confidence, a final vector that is not zero and a window that
       admits the fallback
     - FALLBACK
   * - Low confidence
     - PASS
   * - Otherwise
     - FILTER

A PASS block leaves unchanged. The reads for a block are the two SAD reads
at every evaluated vector and, when the search leaves it in FILTER or
FALLBACK mode, the two luma and two chroma MC reads at its final vector, the
luma and chroma seam reads at the vector of the block above when that seam
is blended, and for a FALLBACK block the two luma and two chroma reads at
the zero vector. A read is errored when any byte of the
half-tile planes it touches lies in a read range that returns SLVERR
or DECERR. A half-tile plane is rows 0 to 3 or rows 4 to 7 of a tile plane,
96 bytes. Each read covers 20 × 5 samples of one plane: for luma the
columns (*X0* + (*vx* >> 1)) to (*X0* + (*vx* >> 1) + 19), for chroma
(*X0* + 2 · (*vx* >> 2)) to (*X0* + 2 · (*vx* >> 2) + 19), and rows
(*Y0* + (*vy* >> 1) + 5\ *r*) to (*Y0* + (*vy* >> 1) + 5\ *r* + 4) for the
read *r* (0 or 1), each coordinate clamped as for a sample. The seam read is
read 0 only. A half-tile plane is touched when it holds a sample of the
read.

Seams and the motion-compensated prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A neighbour's seam is blended when the neighbour exists and its mode is
FILTER or FALLBACK. The prediction *M* of the block, in luma and in chroma,
is *P*\ :sub:`v` at its final vector *v*, except in the first two rows and
columns:

* rows 0 and 1 with the block above blended: *M* = (3\ *P*\ :sub:`v` +
  *P*\ :sub:`a` + 2) >> 2, where *a* is the vector of the block above;
* columns 0 and 1 with the block on the left blended: *M* = (3\ *P*\ :sub:`v` +
  *P*\ :sub:`l` + 2) >> 2, where *l* is the vector of the block on the left;
* the four pixels where both apply: *M* = (2\ *P*\ :sub:`v` + *P*\ :sub:`a` +
  *P*\ :sub:`l` + 2) >> 2.

Each *P* is taken at the pixel's own position (*i*, *j*) of this block. *M*
is also defined at column 16 and at row 8, just outside the block, where it
is *P*\ :sub:`v` without blending. For a FALLBACK block the zero-vector
prediction *Z* is *P*\ :sub:`0` everywhere, without blending.

Filter
~~~~~~

For every luma position the error is *e* = \|\ *cur* − *M*\|, where *cur* is
the current frame's luma. Inside the block (columns 0 to 15, rows 0 to 7)
and at column 16 and row 8 it is computed with this block's *M*. Column −1
takes the errors of column 15 of the block on the left, row −1 those of row 7
of the block row above (columns −1 to 16), and the corner at column −1,
row 8 the error of column 15, row 8 of the block on the left. Where a
neighbour's value is needed:

* beyond an edge of the frame, the nearest position inside the frame in
  this block is used instead, and each coordinate beyond an edge is replaced
  on its own (column 0 for column −1, row 0 for row −1,
  column 15 for column 16 when the block is the last in its row, and row 7
  for row 8 in the frame's last block row or when the frame ends after the
  block row);
* a neighbouring block whose mode is PASS contributes 4095.

The smoothed error is *s* = (Σ *w* · *e* + 8) >> 4 with the weights
[1 2 1; 2 4 2; 1 2 1] around the pixel. The noise scale at the pixel is
ρ = min(65535, floor(2^20 / max(1, σ))), with σ = NOISE_LUT[*cur* >> 6], and
the normalized error is *t* = min(4095, (*s* × ρ) >> 8), which is 256 for an
error of one σ. With *k*\ :sub:`lo` = min(128, K_MIN) and
*k*\ :sub:`hi` = max(*k*\ :sub:`lo`, min(128, K_MAX)):

   *k*\ (*t*) = *k*\ :sub:`lo` + (((*k*\ :sub:`hi` − *k*\ :sub:`lo`) ×
   clamp(*t* − 256, 0, 512)) >> 9)

A confidence γ of the block raises a gain κ to

   *G*\ (κ, γ) = κ + (((128 − κ) × (255 − γ)) >> 8)

For a FILTER block the luma gain is *k* = *G*\ (*k*\ (*t*), *q*), with *q* the
block's gain confidence (see Confidence and block mode), and the prediction
is *M*. For a FALLBACK block the zero-vector error
*e*\ :sub:`0` = \|\ *cur* − *Z*\| is smoothed in the same way into
*s*\ :sub:`0` and *t*\ :sub:`0`, except that every position outside the
block's columns 0 to 16 and rows 0 to 8 takes the nearest one inside, and
column 16 or row 8 outside the frame takes column 15 or row 7. Each pixel
takes the prediction *Z* where *s*\ :sub:`0` < *s* and *M* elsewhere. The
choice follows the two errors alone and never the gains, so a pixel can take
the side with the higher gain.

A FALLBACK block is gated unless the answer of its own window, the same
answer that decided its admission, has a valid peak and passes the zero
test. The zero test is the entry's own result, taken with the PEAK_FRAC of
the frame before the searched one (see Zero test), not with that of the
searched frame. The luma gain of a pixel is

* 128 where *t* ≥ 768 and *t*\ :sub:`0` ≥ 768, whichever prediction it takes;
* otherwise, in a gated block, *G*\ (*k*\ (*t*\ :sub:`0`), *q*\ :sub:`0`)
  where it takes *Z* and *G*\ (*k*\ (*t*), *q*) where it takes *M*, with *q*
  and *q*\ :sub:`0` the block's gain confidence and zero gain confidence;
* otherwise *k*\ (*t*\ :sub:`0`) where it takes *Z* and *k*\ (*t*) where it
  takes *M*.

A gated block has no zero test that confirms the zero vector and at most a
weak peak, as in the first frame after a restart, which has no valid peak.
There a smoothed error below one σ does not show that a prediction
is registered, because a misregistered prediction of a texture can match the
current frame closely in places, so each side is gated by the block's SAD at
its own vector. The blocks of a window that passes the zero test keep the
plain gains, because a still background beside a moving object passes it,
and a gate there would take the occlusion fallback away where *Z* is
registered. Note that the test also passes where the first entry lies at or
next to the zero vector, as on pans below about 2 pixels a frame, and at
PEAK_FRAC 0 in every window with a valid peak.

A FALLBACK block has low confidence, so *q* is below 128. Its final cost is
at most the cost at the zero vector, so ZERO_SAD ≥ SAD − LAMBDA ×
(\|\ *vx*\| + \|\ *vy*\|) and *q*\ :sub:`0` is low as well. At the reset
values of K_MIN, LAMBDA and CONF_GAIN, *q*\ :sub:`0` ≤ 145, and every pixel of
a gated block that does not have both *t* and *t*\ :sub:`0` at 768 or above
has *k* ≥ 64. A PASS block, and every block of
a frame with BYPASS set, has *k* = 128 and *k*\ :sub:`c` = 128.

A FILTER block whose final vector has an odd *vx* or an odd *vy* is a
half-pel block, and its luma prediction is corrected. The bilinear
half-pixel prediction attenuates the texture, and without the correction
the attenuated output would become the next reference. The signed error
*d* = *cur* − *M* is taken at the positions of *e*\ :sub:`0`, with this
block's *M* in place of *Z*, and smoothed with the same weights into
*ŝ* = (Σ *w* · *d* + 8) >> 4. With *τ* = σ >> 5, half the pixel's σ in
codes, *ŝ* is cored to *ŝ*\ :sub:`c` = *ŝ* − *τ* where *ŝ* > *τ*,
*ŝ* + *τ* where *ŝ* < −*τ*, and 0 elsewhere. The correction
*c* = clamp(*ŝ*\ :sub:`c`, min(0, *d*), max(0, *d*)), with *d* of the pixel
itself, lies between 0 and *cur* − *M*, and the luma prediction of the pixel
is *p* = *M* + *c*. The coring keeps the smoothed noise of *cur* out of the
prediction in flat areas. The gain *k* is that of any FILTER block, from *s*
and the block's gain confidence. Chroma keeps *M* as its prediction. FALLBACK and
PASS blocks are never corrected. ρ and *τ* are taken at the level of *cur*,
and every use of the prediction other than the luma blend, such as the
errors kept for the neighbours, takes *M*.
Note that the correction moves the luma towards *cur* by up to \|\ *d*\| −
*τ* whatever STRENGTH holds, so at K_MAX = 0 a half-pel block still follows
a change of more than *τ* in a smooth area.

The output of a sample with prediction *p* is

   *out* = *p* + ((*k* × (*cur* − *p*) + 64) >> 7)

in luma with the luma *k*, and in chroma with
*k*\ :sub:`c` = min(128, (*k* × CHROMA_GAIN) >> 6) of the same pixel and the
chroma prediction of the same kind. Since 0 ≤ *k* ≤ 128, every output lies
between *cur* and *p*. The corrected *p* of a half-pel block lies between
*M* and *cur*, so its outputs lie between *cur* and *M* as well.

The errors kept for the neighbours are those of the block's own *M*, also
for a FALLBACK block and a half-pel block.

Correlation peaks
~~~~~~~~~~~~~~~~~

Each window of the frame pair (*N* − 1, *N*) gives up to four peaks, each a
vector with a height, in descending order of height, and a zero test. Frame
*N* + 1 uses them. A peak is a candidate when it is valid and its height is
at least (PEAK_FRAC × *h*\ :sub:`1`) >> 8, with the PEAK_FRAC of the
searched frame, where *h*\ :sub:`1` is the height of the window's first
entry. A window has no valid peak for frame *N* + 1 when frame *N* was
restarted, when a DEC or SPEC read of the window returned an error in frame
*N*, when a DEC read or a SPEC write of the window returned an error in frame
*N* − 1 (see Restarts, errors and readiness), or when the window is late.

Each block asks for the entries of its own window and of its two nearest
windows, and every answer is taken from the entry as it stands. Every block
of a complete block row of a searched frame asks, also after a scene cut and
once the error table is full. A window is
late for a frame when its entry is not complete at the request of the
window's first block in block order. A late window gives no candidate to any
block of the frame from then on, admits the zero-vector fallback for its own
blocks, and is counted once in PEAK_LATE. A block that asks for the entry of
a neighbouring window before that window's first block has asked, and finds
it not complete, gets no candidate from that window, and the window does not
become late by it. A frame whose predecessor was restarted has no late
window, and every answer gives it an entry without a valid peak.

A block is given a window entry with a valid peak when its own window, or
one of its nearest windows that exists, answers with a valid peak and is not
late. This decides whether a scene cut can be declared (see Statistics and
scene cuts).

The peaks come from phase correlation of the decimated luma (see Decimated
luma), one window of 32 × 32 samples at a time. Every frame with EN set
transforms each of its windows and stores the normalized spectrum in its
SPEC slot. A frame that is not restarted also multiplies each spectrum by
the conjugate of the spectrum that the previous frame stored for the same
window, transforms the product back and searches the result, the phase
plane, for peaks. A frame that is not restarted always follows a complete
frame with EN set and the same format, so every window it reads was
written. The rules below are exact and the reference model follows them bit
for bit. All values are integers, products are exact, ``>>`` is an
arithmetic shift (a floor of signed values), and round() rounds to the
nearest integer and is used only to build the constant tables. A complex
value is written (*re*, *im*).

Window input
^^^^^^^^^^^^

With *s*\ (*x*, *y*) the decimated samples of the window as read from DEC,
for *x* and *y* from 0 to 31, the mean is removed, the raised-cosine window
is applied and the result is scaled to the full input range::

   m      = (sum of s(x, y) over the window) >> 10
   d      = s(x, y) - m
   P(x,y) = W(x) * W(y)
   a0     = (d * P(x, y) * 2^L0 + 2^31) >> 32

P keeps all 32 bits and is not rounded before it multiplies *d*. The scale
L\ :sub:`0` comes from a bound on \|\ *d* · P\|. Every point falls into one
of 16 bands by *j* = max(0, floor(log2 P) − 16). For example, P(0, 0) =
24,964 lies in band 0 and P(15, 15) = 4,274,282,884 in band 15. For each band
that holds a point, *D*\ :sub:`j` is the largest \|\ *s* − *m*\| over its
points, that is max(max *s* − *m*, *m* − min *s*) over the band, and::

   A  = max over the bands of D_j * 2^(j+1)
   L0 = 33 - floor(log2 A), or 0 when A = 0          (2 <= L0 <= 32 otherwise)

Every point of band *j* has P < 2^(*j* + 17), so \|\ *d* · P\| ≤ *A* · 2^16 at
every point.

*a*\ :sub:`0` is the real part of the first pass's input and its imaginary
part is zero. The window is separable, with 16-bit coefficients
W(*n*) = round(65536 · sin²(π(*n* + 0.5)/32)) and W(31 − *n*) = W(*n*):

.. list-table::
   :header-rows: 1

   * - *n*
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - W(*n*)
     - 158
     - 1411
     - 3869
     - 7438
     - 11980
     - 17321
     - 23256
     - 29556
     - 35980
     - 42280
     - 48215
     - 53556
     - 58098
     - 61667
     - 64125
     - 65378

Every value entering a transform lies in [−2^18, 2^18], and no value inside
one leaves 24 bits, so nothing overflows or saturates for any input.

The 32-point transform
^^^^^^^^^^^^^^^^^^^^^^

Each pass applies one 32-point transform to each of 32 vectors. A transform
takes an input *x*\ [0..31] of 20-bit values, forms *z*\ [*n*] = 16 · *x*\ [*n*],
so that four guard bits are carried, and runs five radix-2 stages of span
*h* = 16, 8, 4, 2 and 1. The stage of span *h* replaces every pair
(*z*\ [*p*], *z*\ [*p* + *h*]) with *p* mod 2\ *h* < *h*, in the real and
imaginary parts separately, by::

   z[p]     = (z[p] + z[p+h] + 1) >> 1
   z[p + h] = (z[p] - z[p+h] + 1) >> 1

where both right-hand sides use the old values. Between the stages:

* after span 16, *z*\ [*p*] for *p* from 24 to 31 is multiplied by −j, which
  takes (*re*, *im*) to (*im*, −\ *re*);
* after span 8, every *z*\ [*p*] is multiplied by the twiddle of exponent
  *e* = (*p* mod 8) × (((*p* >> 4) & 1) + 2 × ((*p* >> 3) & 1));
* after span 4, *z*\ [*p*] with *p* mod 8 of 6 or 7 is multiplied by −j;
* after span 2, every *z*\ [*p*] is multiplied by the twiddle of exponent
  *e* = 4 × (*p* & 1) × (((*p* >> 2) & 1) + 2 × ((*p* >> 1) & 1)).

The twiddle of exponent *e* (0 to 21) is (C(*e*), S(*e*)) with
C(*e*) = round(16384 · cos(2π\ *e*/32)) and S(*e*) = round(−16384 ·
sin(2π\ *e*/32)), 16-bit values with 14 fraction bits. A product with it is::

   re' = (re * C(e) - im * S(e) + 2^13) >> 14
   im' = (re * S(e) + im * C(e) + 2^13) >> 14

The result is Z[*k*] = (*z*\ [rev(*k*)] + 8) >> 4, a 20-bit value, where rev
reverses the five bits of *k*. Z[*k*] approximates
(1/32) Σ *x*\ [*n*] · e^(−2πj\ *nk*/32).

Block scaling
^^^^^^^^^^^^^

The second and fourth passes start with a shift taken from the largest
magnitude among the 1024 results of the pass before them. With
μ(*v*) = *v* for *v* ≥ 0 and μ(*v*) = −\ *v* − 1 otherwise, and *O* the
bitwise OR of μ(*re*) and μ(*im*) over those results::

   L = 17 - floor(log2 O), or 18 when O = 0          (-1 <= L <= 18)
   v enters as v * 2^L, or as (v + 1) >> 1 when L = -1

Forward transform and normalization
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The row pass transforms *a*\ :sub:`0`\ (*x*, *y*) over *x* for every *y* and
gives F\ :sub:`1`\ (*u*, *y*) = Z[*u*]. The column pass transforms
F\ :sub:`1`\ (*u*, *y*) over *y* for every *u*, after the block shift
L\ :sub:`1` taken from F\ :sub:`1`, and gives F(*u*, *v*) = Z[*v*].
F(*u*, *v*) · 2^(10 − L\ :sub:`0` − L\ :sub:`1`) approximates the
two-dimensional DFT of *d*\ (*x*, *y*) · P(*x*, *y*) / 2^32, and its SQNR
against that DFT computed in double precision is at least 60 dB in every
window.

Each point F(*u*, *v*) = (*a*, *b*) is then scaled to unit magnitude by a
table-seeded reciprocal square root of *a*\ ² + *b*\ ² with one Newton step.
The stored point is S = (0, 0) when *a* = *b* = 0, and otherwise::

   q  = a*a + b*b
   k  = floor(floor(log2 q) / 2)
   M  = floor(q * 2^(14 - 2k))                       (2^14 <= M < 2^16)
   R0 = T(M >> 9)
   s  = (R0 * R0 + 2^15) >> 16
   t  = (M * s + 2^13) >> 14
   R1 = (R0 * (3 * 2^16 - t) + 2^16) >> 17
   S  = ((a * R1 + 2^(k+1)) >> (k + 2), (b * R1 + 2^(k+1)) >> (k + 2))

The seed table has 96 entries of 16 bits, T(*i*) = round(2^16 ·
sqrt(32 / (*i* + 0.5))) for *i* from 32 to 127. Both parts of S have 14
fraction bits and the magnitude of S lies within 2^−12 of 1. S is the point stored in the
SPEC slot (see Window spectra).

Cross-power and inverse transform
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With S = (*sr*, *si*) the point just computed and P = (*pr*, *pi*) the same
point of the previous frame's spectrum as read from memory, the cross-power
point is::

   G = ((sr * pr + si * pi + 2^10) >> 11, (si * pr - sr * pi + 2^10) >> 11)

with each part then limited to [−2^17, 2^17 − 1], which only a corrupted
previous spectrum can reach. G is set to zero at the nine points whose *u*
and *v* are each 0, 1 or 31. These points hold the window's own spectrum and
the rest of the mean, which would otherwise draw every window towards zero
displacement. G has 17 fraction bits.

The inverse transform uses the same 32-point transform on conjugated data.
The inverse column pass transforms (*Gr*, −\ *Gi*) over *v* for every *u* and
gives H\ :sub:`1`\ (*u*, *y*) = Z[*y*], without a block shift. The inverse row
pass transforms H\ :sub:`1`\ (*u*, *y*) over *u* for every *y*, after the
block shift L\ :sub:`3` taken from H\ :sub:`1`, and gives H(*x*, *y*) = Z[*x*].
The phase plane is ρ(*x*, *y*), the real part of H(*x*, *y*), a 20-bit
value. ρ · 2^(−17 − L\ :sub:`3`) approximates the inverse DFT of G / 2^17.

Peak search
^^^^^^^^^^^

The height of a point is ρ on a scale where 32768 is a perfect match::

   h = clamp((rho + 2^(L3+1)) >> (L3 + 2), 0, 65535)

Coordinates in the phase plane are taken mod 32, so every point has eight
neighbours. A point is a local maximum when its ρ is greater than ρ at the
offsets (−1, −1), (0, −1), (1, −1) and (−1, 0) and at least equal to ρ at
(1, 0), (−1, 1), (0, 1) and (1, 1), so a plateau gives one maximum. The peaks
are the four local maxima of height at least 1 with the largest ρ, in
descending order of ρ and, for equal ρ, in ascending order of 32\ *y* + *x*.
A window with fewer local maxima has fewer peaks.

Each peak at (*x*, *y*) is refined in *x* from *l* = ρ(*x* − 1, *y*),
*c* = ρ(*x*, *y*) and *r* = ρ(*x* + 1, *y*) by a parabolic fit::

   n  = r - l
   e  = 2c - l - r                                   (always > 0)
   fx = sign(n) * floor((8 * |n| + e) / (2e))        (0 <= |fx| <= 4)

The quotient is 3 bits, computed by a serial divider, and is 4\ *n*/*e*
rounded to the nearest integer with halves away from zero, that is the
offset in eighths of a decimated sample. *fy* is formed in the same way from
ρ(*x*, *y* − 1), ρ(*x*, *y*) and ρ(*x*, *y* + 1). With the signed position
*X* = *x* − 32 for *x* ≥ 16 and *X* = *x* otherwise, and *Y* likewise, the
window's content has moved by *δ* = −(*X* + *fx*/8) decimated samples, which
is 8\ *δ* half pixels at full resolution::

   mv_x = -(8X + fx)
   mv_y = -(8Y + fy)

so that, as in the vector field, the content of the current frame lies at
its own position plus the vector in the previous frame. A peak is discarded
when *mv_x* is outside −96 to 96 or *mv_y* outside −48 to 48 (±48 and ±24
pixels). The peaks that are kept fill the window's four entries from the
first, in the order above, each valid with its vector and its height h. The
remaining entries are not valid and hold zero.

Zero test
^^^^^^^^^

The phase plane passes the zero test when h at (0, 0) is at least
(PEAK_FRAC × *h*\ :sub:`1`) >> 8, with *h*\ :sub:`1` the height of the first
entry and PEAK_FRAC committed for frame *N*. Whether the window admits the
zero-vector fallback follows from this, its valid peaks and the height of
its first entry (see Confidence and block mode).

Restarts, errors and readiness
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Case in frame *N*
     - Peaks of the window for frame *N* + 1
     - Spectrum of the window
   * - Frame *N* restarted
     - None valid
     - Stored, and used by frame *N* + 1
   * - A DEC read of the window returned an error
     - None valid
     - Stored from the data as returned. Frame *N* + 2 uses no peak of the
       window either.
   * - A SPEC read of the previous spectrum returned an error
     - None valid
     - Stored
   * - A SPEC write of the window's spectrum returned an error
     - Unchanged
     - Not written again. Frame *N* + 2 uses no peak of the window.

Every read response other than OKAY on DEC or SPEC sets ERROR.AUX_READ, and
every write response other than OKAY on SPEC sets ERROR.WRITE. No read or
write is repeated, and the processing of every window runs to its end.

The windows of frame *N* are processed in window rows, in order, and left to
right within a row. A window's entry is complete once the DEC writes of its
window row have their responses (see Memory traffic), its DEC and SPEC reads
have returned and its four passes are done. A window of a row that a short
frame did not complete gets no entry, and the next frame, which is
restarted, does not ask for it. A request for a window whose entry is not
yet complete finds the peaks not ready.

Statistics and scene cuts
~~~~~~~~~~~~~~~~~~~~~~~~~

Every searched frame (see Frame processing), with BYPASS set or clear,
gathers statistics over the blocks of its complete block rows, in block
order, and publishes them when its last block has been filtered. A restarted
frame publishes zero statistics. Frames with EN clear publish nothing.

A block is flat when its activity, the sum *A* (see Confidence and block
mode) saturated to 65535, is at most 24σ, with σ as for its confidence. A
block is still when its mode is FILTER, its ZERO_SAD is known and

   ZERO_SAD ≤ SAD + 5σ

with SAD at its final vector (see Search) and σ as for its confidence. Each
flat and still block adds one to histogram entry
16 × (*m* >> 8) + min(15, ZERO_SAD >> 9), so the difference bins are four
codes of mean absolute difference wide. A count saturates at 65535.

The margin is what makes the rule hold at any noise level. When the current
frame and the reference of a static block carry noise of the same σ, its
ZERO_SAD is about 9σ, the expected SAD *E*. A half-pixel vector averages
two or four reference samples and removes part of their noise, so the
search of a flat block often ends at a half-pixel vector whose SAD is
about 7.1σ, and the lowest of its evaluations lies on average about 2.5σ
below ZERO_SAD, with a spread of about 0.7σ. Both figures scale with σ, so
the margin of 5σ keeps such a block still at sigma 16, 32 or 48 codes alike,
as long as NOISE_LUT holds the true noise. Content that moved adds its own
difference to ZERO_SAD and leaves the block out once that exceeds the
margin. The zero vector is evaluated for a flat static block because its
window admits the fallback, either through the zero test or, for flat
content, through its low first entry, or because the block is at rest.

The confidence statistics are the number of blocks of the frame with low
confidence, taken at the search (a block with a read error counts with
confidence 0), and the mean confidence, floor(sum / blocks), over the same
blocks. PEAK_LATE counts the windows whose peaks were not ready.

HIST, CONFIDENCE and PEAK_LATE show the last published frame. All of them
change in one clock, so a read never sees two frames mixed, and a read in
that clock returns the previous frame's value.

A scene cut is declared in a searched frame with CUT_FRAC not zero. It is
declared at the first block of the frame's complete block rows, in block
order, at which two conditions hold. The number of low-confidence blocks up
to and including this block, taken at the search, has reached
(CUT_FRAC × *B*) >> 8, where *B* is the number of blocks of the frame, and
this block or an earlier one of the frame has been given a window entry
with a valid peak (see Correlation peaks). Every later block of the frame is
a PASS block with a zero record. SCENE_CUTS counts the cut and IRQ_STATUS sets SCENE_CUT. The next
frame in input order is restarted when it is searched, however late in the
cut frame the cut was declared, so it leaves unchanged, writes a zero vector
field and stores its spectrum. Like a frame restarted at its commit, it
reads no reference, no previous vector field and no peaks (see Frame
processing). Its windows may already have been correlated
with the cut frame, but those peaks are never used, because the frame after
it has a restarted predecessor and searches without peaks. STATUS shows RESTARTED for
such a frame only when its commit also restarted it.

Vector records
~~~~~~~~~~~~~~

A searched block writes MV_X and MV_Y as its final vector, VALID set,
ERROR clear and its confidence. A block with a read error writes zero
with ERROR set. A restarted frame writes zero records.

Registers
---------

The APB4 slave has no wait states (``pready`` is always high in the access
phase). A transfer to an address that is not in the table below completes
with ``pslverr`` high, reads zero and changes nothing. Writes to read-only
registers are ignored without an error. ``pstrb`` is honoured byte by byte on
read-write and write-1-to-clear registers. ``pprot`` is ignored. Reserved bits read as zero and
ignore writes. Reset values apply after every reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x74530100
     - Block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] EN, [1] BYPASS, [2] RESTART (write 1 to request; reads 1 until
       the next commit consumes it)
   * - 0x008
     - FMT
     - RW
     - WIDTH min(1920, ``MAX_LINE_WIDTH``), HEIGHT 1080
     - [12:0] WIDTH, [28:16] HEIGHT
   * - 0x00C
     - STRENGTH
     - RW
     - 0x00408010
     - [7:0] K_MIN, [15:8] K_MAX, in units of 1/128 (0 to 128); [23:16]
       CHROMA_GAIN in units of 1/64
   * - 0x010
     - MOTION
     - RW
     - 0x00200440
     - [7:0] PEAK_FRAC in units of 1/256; [15:8] LAMBDA; [23:16] CONF_GAIN
   * - 0x014
     - SCENE
     - RW
     - 0x00000080
     - [7:0] CUT_FRAC in units of 1/256 of the frame's blocks
   * - 0x020
     - STATUS
     - RO
     - 0
     - [0] IN_FRAME, [1] OUT_FRAME, [2] RESTARTED, [3] EN_ACTIVE,
       [4] BYPASS_ACTIVE, [10:8] FRAMES
   * - 0x024
     - ERROR
     - W1C
     - 0
     - [0] SHORT_LINE, [1] LONG_LINE, [2] SHORT_FRAME, [3] LONG_FRAME,
       [4] REF_READ, [5] AUX_READ, [6] WRITE, [7] PEAK_LATE,
       [8] ERROR_TABLE_FULL
   * - 0x028
     - IRQ_STATUS
     - W1C
     - 0
     - [0] FRAME_DONE, [1] INPUT_ERROR, [2] MEMORY_ERROR, [3] SCENE_CUT
   * - 0x02C
     - IRQ_ENABLE
     - RW
     - 0
     - [3:0], one enable for each IRQ_STATUS bit
   * - 0x030
     - FRAME_IN
     - RO
     - 0
     - [15:0] frames started at the input since reset, modulo 2^16
   * - 0x034
     - FRAME_OUT
     - RO
     - 0
     - [15:0] frames completed at the output since reset, modulo 2^16
   * - 0x038
     - SCENE_CUTS
     - RO
     - 0
     - [15:0] scene cuts declared since reset
   * - 0x03C
     - CONFIDENCE
     - RO
     - 0
     - [7:0] mean block confidence of the last completed frame,
       [31:16] its low-confidence blocks
   * - 0x040
     - PEAK_LATE
     - RO
     - 0
     - [15:0] windows of the last completed frame whose peaks were not
       ready in time
   * - 0x080 to 0x094
     - REF_BASE0..2_LO/HI
     - RW
     - 0
     - Reference buffer bases, each a LO word at the lower offset ([31:12]
       address bits 31 to 12, [11:0] read as zero) and a HI word ([7:0]
       address bits 39 to 32)
   * - 0x098, 0x09C
     - DEC_BASE_LO/HI
     - RW
     - 0
     - Decimated luma base, as above
   * - 0x0A0, 0x0A4
     - SPEC_BASE_LO/HI
     - RW
     - 0
     - Window spectrum base, as above
   * - 0x0A8, 0x0AC
     - VEC_BASE_LO/HI
     - RW
     - 0
     - Vector field base, as above
   * - 0x100 to 0x1FC
     - NOISE_LUT[0..63]
     - RW
     - 0x200
     - [11:0] noise sigma of luma level bin *n* (Y from 64\ *n* to
       64\ *n* + 63) in units of 1/16 code
   * - 0x200 to 0x5FC
     - HIST[0..255]
     - RO
     - 0
     - Temporal-difference histogram of the last completed frame, entry
       16 × luma bin + difference bin, [15:0] count

STATUS reports the newest committed frame: RESTARTED, EN_ACTIVE and
BYPASS_ACTIVE are its committed state, whatever EN is. IN_FRAME is set from
the input start of frame to the frame's last input line, OUT_FRAME from the
first output beat of a frame to its last. FRAMES counts the live frame
contexts, each from its commit to the retirement of its frame.

Every register is a 32-bit word, and a transfer whose ``paddr`` bits 1 and 0
are not zero completes with ``pslverr`` like an unmapped one.

FMT values are limited when written. WIDTH is rounded down to a multiple of
16 and then limited to the range 128 to ``MAX_LINE_WIDTH``, and HEIGHT is
rounded down to a multiple of 8 and limited to 128 to 4096. A read returns
the limited value.

Shadow registers and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

CTRL, FMT, STRENGTH, MOTION, SCENE, the six bases and NOISE_LUT are
shadowed. A write changes the shadow copy, which is what a read returns. The
block commits the shadow copy into the context of a new frame in the clock
in which it accepts a beat with ``s_axis_tuser`` set, and every unit uses that
context for the whole frame. The input can run a frame ahead of the output,
so a write mid-frame changes nothing until the next start of frame and then
applies to that frame in every unit.

A 40-bit base is written as a pair. A write to a LO word is staged, and the
following write to the HI word of the same base enters the shadow copy as
the pair of the staged LO word and the new HI word. Any write to the HI
word forms the pair, a byte without its strobe keeping the old high byte. A commit therefore never
sees half of a new address. A read of a LO word returns the staged word and a
read of a HI word returns the high byte of the shadow pair.

The status registers (ERROR, IRQ_STATUS, FRAME_IN, FRAME_OUT, SCENE_CUTS,
CONFIDENCE, PEAK_LATE, HIST) are not shadowed. FRAME_DONE is set when the
last beat of a frame leaves ``m_axis``, and it, the FRAME_OUT count and
``irq`` show the frame no more than four clocks after that beat. INPUT_ERROR is set together with any of
ERROR bits 0 to 3, and MEMORY_ERROR with any of bits 4 to 8. SCENE_CUT is set
when a scene cut is declared. Writing 1 to a bit of ERROR or IRQ_STATUS
clears it.

The end of a short frame is only known when the next frame's first line has
arrived, so FRAME_DONE, the FRAME_OUT count and the fall of STATUS OUT_FRAME
of a short frame follow that line rather than the frame's last beat.

CONFIDENCE, PEAK_LATE and HIST are published when the last block of a frame
is filtered, which can be before the frame's last beat. At FRAME_DONE they
hold the values of that frame, or of a later one when a frame short enough
to fit in the line buffer follows and is filtered while the output holds
off the last line of the first.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB write in the clock of a commit
     - The commit takes the shadow copy as it was before the write, and the
       write applies from the next commit.
   * - Start of frame between the LO and the HI write of a base
     - The commit uses the previous pair. The new pair enters with the HI
       write and applies from the next commit.
   * - HI written again without a new LO
     - The pair is the new HI word with the last staged LO word.
   * - RESTART and EN set in one write, or RESTART written twice before a
       commit
     - One restart of the next committed frame
   * - RESTART written while EN is clear
     - The next committed frame consumes the request, even with EN clear.
       The frame after it restarts anyway if it sets EN.
   * - Hardware sets a bit of ERROR or IRQ_STATUS in the clock in which
       software writes 1 to it
     - The bit stays set
   * - Read in the clock in which a status register changes
     - Returns the value before the change
   * - A counter register wraps
     - It continues from zero
   * - Two buffers or slots programmed to overlap in memory
     - The order of the overlapping writes is free, so the content is
       undefined

Reference buffers and slots
---------------------------

Three reference buffers rotate. A rotation index *R* is 0 after reset. A
frame committed with EN set writes reference buffer *R* at the REF_BASE\ *R*
of its commit, reads the buffer that the previous frame with EN set wrote,
at the base at which that frame wrote it, and then advances *R* to
(*R* + 1) mod 3. A frame with EN clear leaves *R* unchanged.

The decimated luma, the spectra and the vector field each hold two slots. A
slot parity *P* is 0 after reset, and a frame with EN set writes slot *P* of
each and reads slot 1 − *P*, then inverts *P*. Slot *P* lies at the base of
the frame's commit plus *P* times the slot size. Like the reference buffers,
previous-frame data is always read from the address at which it was
written, so a new base takes effect the next time its buffer or slot is
written and never sends a read to memory that holds nothing.

.. list-table::
   :header-rows: 1

   * - Store
     - Slot size
     - Written for
   * - REF (per buffer)
     - 512 × 2^ceil(log2(WIDTH/16)) bytes per tile row, HEIGHT/8 tile rows
     - frames with EN set
   * - DEC
     - 0x200000
     - frames with EN set
   * - SPEC
     - 0x400000
     - frames with EN set
   * - VEC
     - 0x80000
     - frames with EN set

Memory layouts
--------------

Every address below is a byte address, and every multi-byte value is
little-endian. A 256-bit beat at address *A* (a multiple of 32) holds bytes
*A* to *A* + 31, byte *k* in bits 8\ *k* + 7 to 8\ *k*.

Reference tiles
~~~~~~~~~~~~~~~

The reference frame is stored as tiles of 16 × 8 pixels, one tile column
per 16 pixels and one tile row per 8 lines. Each tile has a luma plane and a
chroma plane of 192 bytes. The tile row pitch is the smallest power of two of
at least WIDTH/16 tiles, times 512 bytes (65,536 bytes for a 1920-pixel line),
and a tile row is cut into 4 KiB pages of eight tile columns. In its page the
luma planes of the eight tiles lie back to back from byte 0 and the chroma
planes from byte 2048, so the luma plane of tile (*tx*, *ty*) is at::

   base + ty * pitch + (tx / 8) * 4096 + (tx % 8) * 192

and its chroma plane 2048 bytes above it. Bytes 1536 to 2047 and 3584 to 4095
of a page are never written. The planes of adjacent tiles in one page are
contiguous, so a run of them can be read as one burst.

A plane holds 128 samples of 12 bits, packed without gaps in raster
order: the sample of tile row *r* (0 to 7) and tile column *c* (0 to 15)
occupies bits 12\ *n* + 11 to 12\ *n* of the plane, counted from bit 0 of its
first byte, where *n* = 16\ *r* + *c*. In the luma plane this sample is the Y of
pixel (16\ *tx* + *c*, 8\ *ty* + *r*), in the chroma plane its C. Chroma is
therefore interleaved Cb, Cr along each row. Rows 0 to 3 fill the first 96
bytes (three beats) and rows 4 to 7 the next 96, so each half-tile is three
whole beats.

Tiles are written for every block row that is complete, that is whose
eight lines were all received. A full frame writes tile rows 0 to
HEIGHT/8 − 1. A short frame whose last block row has fewer than eight lines
does not write that row.

Decimated luma
~~~~~~~~~~~~~~

The decimated image has one sample for every 4 × 4 pixels. Its sample
(*dx*, *dy*) is the sum of the 16 luma samples Y(4\ *dx* + *i*, 4\ *dy* + *j*)
for *i*, *j* from 0 to 3, an unsigned 16-bit value (the box mean with four
fraction bits). The image is cut into windows of 32 × 32 samples, each
covering 128 × 128 pixels. There are floor(WIDTH/128) window columns and
floor(HEIGHT/128) window rows, and the samples right of and below the last
whole window are not stored. Sample (*dx*, *dy*) is stored as 16 bits at::

   slot + (dy / 32) * 65536 + (dx / 32) * 2048 + (dy % 32) * 64 + (dx % 32) * 2

so every window is 2,048 contiguous bytes, 64 bytes per decimated row. Every
stored sample of a frame is written, and only those. A short frame writes the
samples whose 16 pixels it received.

Window spectra
~~~~~~~~~~~~~~

Window (*wx*, *wy*) has 4,096 bytes at slot + *wy* × 131072 + *wx* × 4096. Point
(*u*, *v*) of its normalized spectrum is a 32-bit word at offset
4 × (32\ *v* + *u*), with the real part in bits 15 to 0 and the imaginary part
in bits 31 to 16, each a signed value with 14 fraction bits.

Vector field
~~~~~~~~~~~~

Block (*bx*, *by*) covers pixels 16\ *bx* to 16\ *bx* + 15 of lines 8\ *by* to
8\ *by* + 7. Its record is a 32-bit word at slot + *by* × 1024 + *bx* × 4:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - MV_X
     - Horizontal vector, signed, in half pixels, −96 to 96
   * - 15:8
     - MV_Y
     - Vertical vector, signed, in half pixels, −48 to 48
   * - 16
     - VALID
     - The vector was estimated
   * - 17
     - ERROR
     - The block was degraded by a read error
   * - 23:18
     - reserved
     - zero
   * - 31:24
     - CONFIDENCE
     - Match confidence, 0 to 255

The vector (MV_X, MV_Y) says that the block's content was at the
block's position plus the vector in the previous frame. A restarted frame
writes every record as zero. Records are written for every complete block
row, and the bytes of a row beyond its last block are not written.

Memory traffic
--------------

Every burst is INCR with 32-byte beats (``awsize`` and ``arsize`` 5) and never
crosses a 4 KiB boundary. ``awlock``, ``awcache``, ``awprot`` and ``awqos`` are
zero, and so are their read counterparts. A write strobe is low on every byte
that the layouts above do not define.

.. list-table::
   :header-rows: 1

   * - Burst
     - Beats
   * - Write of any store
     - 1 to 16
   * - Read of reference tiles
     - 3 to 24, a multiple of 3
   * - Read of decimated luma, spectra or the vector field
     - 1 to 16

A reference read covers a run of one to eight consecutive half-tile planes
(96 bytes each) of one plane, one tile row and one page, starting at a
multiple of 96 bytes from the page's luma or chroma origin. Every half-tile
that a read covers was missed by a lookup of a block in flight. The memory
must accept every burst in the table.

All writes use ID 0, so their responses return in order. Reads use IDs 0
to ``MAX_OUTSTANDING_READS`` − 1, each ID by at most one read at a time, and
may return in any order with beats of different IDs interleaved. The beats of
one read return in address order. The block holds ``rready`` and ``bready``
high.

Each read beat carries its own ``rresp``. A reference half-tile is errored
when any of its three beats is not OKAY, and the other half-tiles of the same
read are not affected (see Errors).

The order of writes from different stores is free. Writes of one store to
one address are issued in frame order, so the memory holds the last frame's
data. What verification can rely on is the memory image after the writes of
a frame have their responses, and the rule that no byte outside the layouts
is written. A frame leaves the block, and its context is freed, only after
every reference tile and vector-field write of that frame has its response.
The decimated-luma writes of a window row are complete, responses included,
before the correlation unit is told that the window row is ready. The
spectrum writes of a frame's last window row can follow after the frame has
left the block, about 4,400 clocks per window of that row, with up to about
3,400 clocks without AXI traffic in each window.

The block absorbs a write stall (``m_axi_awready`` or ``m_axi_wready`` low)
of 4,480 clocks at the 1080p480 raster (2200 × 1125 samples, 480 beats in
every line of 592.6 clocks) without lowering ``s_axis_tready``. The figure
was measured by ``make test`` (test ``write_stall``) on a restarted frame,
with the stall beginning at the first decimated-luma beat of line 515. A
stall of 4,520 clocks is also absorbed, and the longest one has not been
measured since the tile writer reads each block column as soon as it is
final. A longer stall can hold the input off, and no pixel or memory write
is lost.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Response
     - ERROR bit
   * - A write response other than OKAY
     - The data is not written again
     - WRITE
   * - A read response other than OKAY on a reference line
     - Every block with an errored read (see Confidence and block mode)
       passes through unfiltered with a zero record and its ERROR bit set
     - REF_READ
   * - A read response other than OKAY on decimated luma, spectra or the
       vector field
     - That window's peaks, or those previous vectors, are not used, and
       the blocks of those vectors are at rest (see Search)
     - AUX_READ
   * - More than 16 errored reference lines in one frame
     - The rest of the frame passes through
     - ERROR_TABLE_FULL

Reset
-----

``rst_n`` resets the whole block, including the register file, the frame
contexts and any AXI transaction in flight. The memory system and the
stream peers must be reset with it. A read or write that is in flight when
reset is asserted is abandoned, so the memory must not return a data beat or
a write response for it after reset. After reset ``m_axis_tvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid`` and ``irq`` are low, and
the input drops beats until the first start of frame.
