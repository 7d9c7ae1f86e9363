Sample ingest and range path
============================

The ingest conditions every stored lane of every chirp, writes the result to
the chirp buffer and offers one range transform per stored chirp and lane
once its half closes. The sequencer feeds these transforms to the two
pipelines, and the cube writer stores the kept bins as tiles of the range
cube.

Lane processing
---------------

Each stored lane of a chirp passes three steps, in this order, separately for
I and for Q. Sample n (0 to N - 1) of the chirp with raw value x gives::

    d = x - mean                         (DC removal, 17 bits)
    b = blank(d)                         (interference blanking)
    y = sat16(rhe(b * w[n], 17))         (range window)

* ``mean`` is the mean of the previous chirp of the same lane: the sum of its
  N raw values shifted right by its n with round-half-even, ``rhe(sum, n)``.
  Every chirp that reaches its Nth valid updates the mean of each lane,
  whether the chirp is stored or not. The valids after an ignored
  ``fe_chirp_start`` do not update it. After reset the
  mean is 0. With ``DC_ENABLE`` at 0, ``mean`` is taken as 0 but is still
  updated.
* ``blank`` passes d unchanged while ``BLANK_ENABLE`` is 0. Blanking is
  described with its own unit.
* ``w[n]`` is coefficient ``min(n, N - 1 - n)`` of the frame's range window
  bank, an 18-bit unsigned value with 1.0 at 2\ :sup:`17`. With
  ``RANGE_WINDOW_ENABLE`` at 0, w[n] is 2\ :sup:`17`.

``rhe`` and ``sat16`` are as in the FFT chapter. The 16-bit result y is the
sample that the range transform receives, sign-extended to 24 bits.

Chirp buffer and groups
-----------------------

A frame's chirp positions fill the chirp buffer in groups of G, one group per
half. The ingest alternates halves, starting each frame in the half after the
one it used last. A group closes when its G positions have passed (stored,
dropped or missing) or when the frame ends. A chirp whose ``fe_chirp_start``
finds the next half still in use is dropped with cause NO_BUFFER.

When a half closes, the ingest offers one range job per stored chirp of the
group and per stored lane, in order of chirp and then lane rank. Every range
transform has size N, the frame's range schedule and this descriptor:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``job``
     - ``JobRange``
   * - ``frame``
     - frame slot
   * - ``channel``
     - v = t x R + r, with t the chirp's TX slot and r the lane rank
   * - ``index``
     - loop l of the chirp
   * - ``aux``
     - 0
   * - ``out_shift``
     - ``RANGE_SCHEDULE.OUT_SHIFT``
   * - ``bin_start``, ``bin_count``
     - ``RANGE_BINS``

Range tiles
-----------

The cube writer packs every 16 consecutive kept bins of one range transform
into a tile of 64 bytes and writes it as one 2-beat burst at the range-cube
address of the Memory formats section, using the range cube base of the
frame's number modulo 3. The tiles of one transform are written in order of
k. Bins outside the window are never written, and neither are the tiles of a
dropped or missing chirp.

A range frame is complete when every range transform of the frame has been
written and every write has its response. Only then can the frame's Doppler
pass start.
