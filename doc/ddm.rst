Doppler-division MIMO
=====================

A frame runs in TDM or DDM mode, chosen per frame by ``DDM_CTRL.ENABLE``. In
a TDM frame the transmitters take turns, one TX slot per chirp, as the other
chapters describe. In a DDM frame all T transmitters send every chirp, and the
front end gives transmitter t a phase ramp of b\ :sub:`t` / M turns per chirp.
The L Doppler bins are divided into M = 2\ :sup:`LOG_BANDS` sub-bands of
L\ :sub:`d` = L / M bins, and the ramp moves transmitter t by
b\ :sub:`t` x L\ :sub:`d` bins, an exact circular shift, window included. At
least one band is always empty, because T is below M, and the block finds which
rotation of the band table a target has from the empty bands. The unambiguous
Doppler span of a DDM frame is therefore the whole chirp rate, where a TDM
frame gets 1 / T of it.

This chapter gives every DDM step bit-exactly. Anything it does not name works
as in a TDM frame with one TX slot.

Profile
-------

The DDM fields are ``DDM_CTRL`` (ENABLE, LOG_BANDS m, TX_COUNT T) and the band
table ``DDM_BANDS_LO`` and ``DDM_BANDS_HI`` (entries b\ :sub:`0` to
b\ :sub:`11`, 4 bits each), see the interface chapter, section Registers. They
are shadowed and committed with the rest of the profile, and each frame keeps
the fields of its own descriptor. In a DDM frame ``CHIRP_PROFILE.TX_SLOTS`` and
``PHASE_STEP`` are neither used nor checked. In a TDM frame the DDM fields are
neither used nor checked.

With ENABLE set, the limit check refuses the set (previous profile kept,
``CONFIG_ERRORS`` counted, ``IRQ_STATUS.CONFIG_ERROR`` raised) when any of
these holds, with M = 2\ :sup:`m`:

* m is outside 1 to 4, or T is outside 1 to 12,
* T is not below M,
* an entry b\ :sub:`t` with t < T is M or above, or two such entries are equal,
* L / M is below 8,
* the occupancy mask of the table, the M-bit word O with bit b\ :sub:`t` set
  for every t < T, equals one of its rotations by s = 1 to M - 1 bits (O is
  then symmetric and two rotations give the same score, for example
  b = (0, 2) at M = 4),
* G x ``GROUP_COUNT`` differs from L, because every chirp is one loop,
* K x L / M exceeds 65,536, which replaces the TDM limit on K x L,
* the Doppler CFAR GUARD is floor((L\ :sub:`d` - 1) / 2) or more.

Entries b\ :sub:`t` with t at or above T are not checked. The range, bin and
schedule limits of a TDM frame hold with V = R.

Range and Doppler passes
------------------------

A DDM frame is a TDM frame with one TX slot as far as the range and Doppler
passes go. The ingest ignores the TX-slot input of a DDM frame's chirps, so no
chirp is dropped for its slot, and chirp l of the frame is loop l. The range
cube and the range-Doppler cube hold R channels per chirp, with v the lane
rank r in both address formulas of the interface chapter (V = R there). The
Doppler pass issues R transforms of L points per range bin, exactly as a TDM
frame with T = 1.

Band resolution
---------------

The NCI sums the power of the R channels into acc(k, d) as in a TDM frame.
At the last channel of range bin k it does not convert the L totals. It writes
them to a totals buffer, and a fold engine reads them back in transposed
order. For folded bin j = 0 to L\ :sub:`d` - 1 the engine takes the M totals::

    P[n] = acc(k, j + n * Ld)                  for n = 0 .. M - 1

and for every rotation s = 0 to M - 1 forms the score, the sum of the totals of
the bands that are empty at that rotation::

    score[s] = sum of P[n] over every n with ((n - s) mod M) not in {b[t] : t < T}

The chosen rotation s* is the s with the smallest score, the lowest s on a
tie. The occupied sum is::

    total = P[0] + ... + P[M - 1]              (40 bits)
    occupied = total - score[s*]

and the map cell (k, j) gets the Q8.8 log2 of the occupied sum, formed as in
the detection chapter, section Non-coherent integration, with e the position
of the leading one of the 40-bit occupied sum (0 to 39). The cell also holds
s* (4 bits). The map of a DDM frame has K x L\ :sub:`d` cells, at the
positions of a TDM map of L\ :sub:`d` Doppler bins.

The totals of a range bin arrive one per cycle at most, and the engine reads
one total per cycle, so band resolution keeps the NCI's rate of one sample per
cycle at every R, L and M, R = 1 included. The engine starts the fold of a bin
in the cycle after its last total at the latest and never pauses. Each NCI
stream has its own totals buffer of three range bins and its own engine.

Two targets at one range bin whose Doppler bins differ by a multiple of
L\ :sub:`d` share a folded cell. The cell then holds one rotation, the one
with the smallest score, and the weaker target is lost or given a wrong
Doppler bin. The CFAR training cells of a folded cell can also hold the copies
of targets in other bands.

Detection
---------

CFAR and peak grouping run on the folded map with L\ :sub:`d` Doppler bins in
place of L, as in the detection chapter. The Doppler window of the CFAR is
cyclic over L\ :sub:`d` bins and takes
TD = min(GUARD + TRAIN, floor((L\ :sub:`d` - 1) / 2)) - GUARD training cells
per side. The range pass visits the L\ :sub:`d` columns in order.

Each cell (k, j) has the resolved Doppler bin::

    r(k, j) = j + s*(k, j) * Ld                (0 to L - 1)

In a DDM frame a neighbour (k', j') of the 3 x 3 comparison takes part only
when its resolved bin is within one bin of the cell's, counted cyclically over
L, that is when (r(k', j') - r(k, j)) mod L is 0, 1 or L - 1. The other
neighbours are ignored, as if they did not exist. Folded cells next to each
other can hold targets far apart in Doppler (j = 10 with s* = 0 and j = 11
with s* = 1 at L\ :sub:`d` = 32 are 33 bins apart), and both are reported.
The tie rule by order index j x K + k is unchanged.

The record of a peak carries the resolved bin r(k, j) in its Doppler field and
s* in its ``ROTATION`` field (see the interface chapter, section Memory
formats). Both fields are as in TDM in a TDM frame, where ``ROTATION`` is 0.

Angle pass
----------

For a detection at kept range bin k with resolved bin r and rotation s*, the
folded bin is j = r mod L\ :sub:`d`, and transmitter t < T lies at::

    d[t] = j + ((s* + b[t]) mod M) * Ld

The angle unit gathers, for each t in order, the R channels at (k, d[t]) of
the range-Doppler cube, which are R consecutive beats from::

    doppler_cube_base + (k x L / 8 + d[t] / 8) x R x 32

Every gather is split into bursts that never cross a 512-byte boundary, as in
the angle chapter, section Gather. The element d[t] mod 8 of beat r is virtual
channel v = t x R + r, so V = T x R channels reach calibration and the array
map in the order of a TDM frame. No TDM phase compensation is applied, because
all transmitters send at once. Calibration, array map, transforms and peak
picking are as in a TDM frame with V = T x R. A read error on any beat of the
T gathers sets the record's ``READ_ERROR`` bit.

Mode changes
------------

TDM and DDM frames can follow each other under traffic with the usual shadow
and commit rule. Every unit reads the mode, M, T and the band table from the
descriptor of the frame it works on, so the range path and the post-processing
units can work on frames of different modes at once.
