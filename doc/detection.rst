Doppler pass and detection
==========================

After its range cube is written, a frame with ``POST_ENABLE`` set runs three
post-processing phases: the Doppler pass, which writes the range-Doppler cube
and builds the detection map, the CFAR and peak pass, which finds the
detections, and the list phase, which writes the detection list. When
``ANGLE_CTRL.ENABLE`` is also set, the angle pass starts with the CFAR and
peak pass and adds the angle fields to every record before it is written (see
the chapter on angle processing). Only one frame is in post-processing at a
time.
This chapter defines each step bit-exactly. ``rhe``, ``sat16`` and the FFT are
as in the chapter on the FFT pipeline, and the memory formats are in the
interface chapter.

Doppler pass
------------

The Doppler pass starts when every range-tile write of the frame has its
response and the previous frame in post-processing is done, that is when its
list header has its write response. It walks the kept range bins in blocks of
16, and in each block the channels in order v = 0 to V - 1. For block b and
channel v the Doppler reader reads the L
range tiles of (b, v), which are contiguous in the range cube, as bursts of 16
beats. It then offers 16 Doppler transforms, one per range bin k = 16 b to
16 b + 15 of the block, and sends bin k to pipeline k mod 2. So every
transform of one range bin runs on one pipeline in channel order.

When K mod 16 is 8, the last block, b = (K - 8) / 16, holds only the 8 bins
16 b to 16 b + 7, four on each pipeline. Its tiles are partial tiles, which
are read whole like any other tile (interface chapter, section Range tiles),
and it offers 8 Doppler transforms per channel. At N = 8 the pass has this one
block.

Each input sample of the Doppler transform of bin k and channel v at loop l is
formed from the cube element x (16-bit I and Q)::

    y = sat16(rhe(x * w[l], 17))

separately for I and Q, with w[l] the coefficient ``min(l, L - 1 - l)`` of the
frame's Doppler window bank, or 2\ :sup:`17` when ``DOPPLER_WINDOW_ENABLE`` is
0. The element x is taken as 0 when the chirp of loop l and TX slot t (the
slot of channel v, t = v / R) is clear in the frame's chirp map, and when the
beat that holds it was read with a response other than OKAY.

A Doppler transform has L points, the frame's Doppler schedule and this
descriptor: ``job`` ``JobDoppler``, ``frame`` the slot, ``channel`` v,
``index`` k (the kept bin, 0 to K - 1), ``aux`` 0, ``out_shift``
``DOPPLER_SCHEDULE.OUT_SHIFT``. The reorder sends all L bins in natural order
d = 0 to L - 1. Every output sample goes to the cube writer, which writes the
range-Doppler cube one beat per 8 consecutive Doppler bins, and to the NCI.

When the frame is aborted during its Doppler pass, the reader issues no read
of the pass later than two cycles after it sees the abort. Only the reads in
flight are completed, and their data is dropped. No new Doppler
transform is started, and the pass ends once everything in flight has
drained, so the next frame's pass gets the whole read port.

Non-coherent integration
------------------------

The NCI adds the power of every Doppler output over the channels. For the
output (k, v, d) with 16-bit parts I and Q::

    p = I * I + Q * Q                        (32 bits)
    acc(k, d) = p               if v = 0
    acc(k, d) = acc(k, d) + p   if 0 < v     (39 bits)

When v = V - 1 the sum is converted to the map value, a Q8.8 log2::

    map(k, d) = 0                                    if acc = 0
    map(k, d) = 256 * e + LOG2_FRACTION[m]           otherwise

where e is the position of the leading one of acc (0 to 38), m is the 8 bits
below the leading one (acc shifted right by e - 8, or left by 8 - e when e is
below 8, and masked to 8 bits), and::

    LOG2_FRACTION[m] = min(255, floor(256 * log2(1 + m / 256) + 0.5))

for m = 0 to 255, computed in IEEE double precision. The detection map holds
K x L cells of 16 bits. A cell is written only by the last channel of its range
bin, so the map needs no clearing and an aborted pass leaves no state that a
later frame reads.

In a DDM frame the last channel's totals are not converted one by one. The
NCI folds the M bands of each range bin into L / M cells, each holding the
map value of its occupied sum and the rotation s*, as the chapter on
Doppler-division MIMO gives in section Band resolution. The map then has
K x L / M cells, and the rotation of every cell of a TDM frame is 0.

Each NCI stream keeps the totals to be folded in a buffer of three range
bins, one ``mrs_ram_sp`` of 512 x 36 bits per bin, because the 16 channels of
a DDM frame at most keep acc(k, d) below 2\ :sup:`36`. A bin is handed to the fold
engine when its last total is written, and the engine starts reading it in
the next cycle, M totals per folded bin, one per cycle. The score adders work
on 20-bit halves over two cycles, the minimum over the M scores is a tree of
four levels with two cycles each, and the occupied sum is formed in two more
cycles. The last map cell of a DDM frame is therefore written L + 21 cycles
after its last Doppler sample is taken, where a TDM frame takes 7 cycles. The
NCI testbench (``make -C dv/tb/nci``) checks both figures on every frame. A
map word holds the value in bits 15:0 and s* in bits 19:16.

CFAR
----

The CFAR runs two passes over the map of the frame, each with its own window
of ``TRAIN`` training cells and ``GUARD`` guard cells on each side of the cell
under test. The cells at distance 1 to GUARD are guard cells and never count.
In a DDM frame the map has L / M Doppler bins, which take the place of L
everywhere in this section (see the chapter on Doppler-division MIMO, section
Detection).

* The Doppler pass works along d for every k. The window is cyclic over the
  L Doppler bins, and on each side it reaches at most floor((L - 1) / 2) bins
  from the cell under test, so no cell counts twice and neither the cell
  under test nor a guard cell counts. The number of training cells per side
  is::

      TD = min(GUARD + TRAIN, floor((L - 1) / 2)) - GUARD

  and the training cells are at d - j and d + j modulo L for j = GUARD + 1
  to GUARD + TD, so n = 2 x TD for every cell. TD equals TRAIN unless
  GUARD + TRAIN exceeds floor((L - 1) / 2), which can happen only at L = 16,
  32 and 64. For example L = 16, GUARD 2 and TRAIN 8 give TD = 5 (offsets
  3 to 7 on each side), and L = 64, GUARD 8 and TRAIN 32 give TD = 23. A
  set with floor((L - 1) / 2) <= GUARD leaves TD at 0 or below and is
  refused at commit (see the interface chapter, section Registers), so TD
  is always between 1 and TRAIN.
* The range pass works along k for every d, one Doppler column after the
  other (d = 0 to L - 1, and k = 0 to K - 1 in each column). Its training
  cells are at k - j and k + j for j = GUARD + 1 to GUARD + TRAIN. The window
  is truncated: only training cells with 0 <= k' < K are used, so n is
  between 0 and 2 x TRAIN.

In cell-averaging mode the statistic is the average of the n training cells,
formed with a reciprocal table instead of a divide::

    statistic = (sum * RECIPROCAL[n]) >> 16
    RECIPROCAL[n] = floor(65536 / n + 0.5)        for n = 1 .. 64

where sum is the exact sum of the n training cells. The table covers every n
of both passes, because n is at most 2 x TRAIN = 64.

In ordered-statistic mode the statistic is the RANK-th smallest of the n
training cells (RANK 1 is the smallest), or the largest one when n is below
RANK. The rank is therefore min(RANK, n), with RANK as written and never
scaled. This clamp applies to the range window cut at a cube edge and to the
Doppler window cut to 2 x TD cells alike. With RANK = 2 x TRAIN (64 at
TRAIN = 32) the statistic is the largest training cell of every window,
full, truncated or cut. For example L = 16, GUARD 2, TRAIN 8 and RANK 12 in
the Doppler direction give n = 10, so the Doppler statistic is the largest of
the 10 cells. A cell with n = 0 has no statistic and is never detected, which
can happen only in the range pass.

The threshold of a pass is the statistic plus that direction's ``OFFSET``, and
a cell passes when its map value is strictly greater than the threshold
(16-bit values, the sum taken in 17 bits). The Doppler pass stores one pass
bit per cell. A cell is detected when it passes the range pass and, if
``DOPPLER_ENABLE`` is set, the Doppler pass.

Peak grouping
-------------

A detected cell is reported when its map value is the maximum of its 3 x 3
neighbourhood. Neighbours in Doppler wrap around (d - 1 of d = 0 is L - 1), and
neighbours outside 0 <= k < K do not exist. Every neighbour counts, detected or
not. Cells are ordered as the range pass visits them, by d and then k (the
order index d x K + k), and the comparison breaks ties by that order: a cell is a peak when its value is
strictly greater than every neighbour with a smaller order index and at least
equal to every neighbour with a larger order index. A plateau therefore gives
one peak at its first cell in that order when each of its other cells has a
neighbour of the plateau earlier in the order.

In a DDM frame a neighbour takes part in the comparison only when its resolved
Doppler bin is within one bin of the cell's, as the chapter on
Doppler-division MIMO gives in section Detection.

Peaks go to the detection table in the order of the range pass (d, then k)
until it holds 4,096. Further peaks are counted for the header and raise LIST_OVERFLOW.

Detection list
--------------

Each peak gives one record (see the interface chapter): the range bin
BIN_START + k, the Doppler bin d, map(k, d) and the range-pass statistic of the
cell. The cube writer writes the records of the table in order to the frame's
list base (``LIST_BASE_0`` or ``_1``, alternating for each frame that starts
its Doppler pass, ``LIST_BASE_0`` first after reset), then the
header once every record has its response. The frame is done when the header
has its response.
