Angle processing
================

The angle pass turns every detection of a frame into two angle estimates. For
each record of the detection table the angle unit gathers the V channel values
of the record's range-Doppler cell from the range-Doppler cube, removes the
TDM-MIMO Doppler phase of each TX slot, applies the channel calibration and
places the channels on the virtual array. It then runs one azimuth transform
per populated array row and, for each of the two strongest azimuth peaks, one
elevation transform across the rows. All of these transforms run on the two
shared pipelines as ordinary transforms with their own schedules. This chapter
defines each step bit-exactly. ``rhe``, ``sat16``, the twiddle
W\ :sub:`4096`\ :sup:`e` and the transform are as in the chapter on the FFT
pipeline.

Pass order
----------

A frame runs its angle pass when ``FRAME_CTRL.POST_ENABLE`` and
``ANGLE_CTRL.ENABLE`` are both set in its profile. The sequencer starts the
pass (``seq_ang_start``) in the same cycle as the frame's CFAR and peak pass,
once the Doppler pass has ended. Every range-Doppler write of the frame then
has its write response, so no gather can read a cell that is still in the
write path. The angle unit builds its tables while the CFAR pass runs and
takes the records as the peak grouping sends them after that pass. The list
ends with the peak grouping's ``pk_seq_done``, which therefore always follows
the start of the pass. A ``pk_seq_done`` outside an angle pass ends the list
of a frame without the pass and is ignored. The next frame's Doppler pass
starts only after the angle pass has ended, so the Doppler reads and the
angle gathers never share the read engine.

At the start of the pass the angle unit copies the frame's calibration bank
and array-map bank (192 entries each) into tables of its own, and builds from
the array map the list of populated rows and, for every position of the grid
of populated rows and azimuth positions, the channel placed there.

The detections are taken from the detection table in table order. Detection i
(0 to the detection count minus 1) runs every step on pipeline i mod 2, so
each pipeline serves every other detection. Up to 32 detections per pipeline
are in flight at once, each at its own step, which hides the read latency and
the pipeline latency. Up to 8 of them per pipeline hold their channel values
on chip, from their gather until their azimuth transforms have read them. The
records leave in the order of i.

A frame with ``ANGLE_CTRL.ENABLE`` at 0 writes its records with zero in every
angle field, as they come from the detection table.

Gather
------

The record of detection i gives the range bin r and the Doppler bin d. With
k = r - BIN_START the kept bin, the V channel values of the cell are the
elements (k, d, v) for v = 0 to V - 1. In the range-Doppler cube they are the
element d mod 8 of V consecutive beats, starting at::

    doppler_cube_base + (k x L / 8 + d / 8) x V x 32

The gather reads these V beats as bursts of up to 16 beats that never cross a
512-byte boundary: the first burst runs to the next boundary or to the last
beat, and each further burst is as long as it can be. The gathers share the
32 outstanding read bursts of the read engine. Room for the V values is
reserved before the first burst is issued, so ``axi_rready`` stays 1.

A beat with a response other than OKAY gives the value 0 for its channel. It
is counted and captured as every read error is, marks the frame's header
(bit 51) and sets the record's ``READ_ERROR`` bit.

A DDM frame reads each transmitter's R channels as a gather of its own and
applies no phase compensation, as the chapter on Doppler-division MIMO
describes in section Angle pass.

Phase compensation and calibration
----------------------------------

Channel v = t x R + r belongs to TX slot t. The signed Doppler bin is
d\ :sub:`s` = d for d < L / 2 and d - L otherwise. With ``PHASE_STEP.STEP``
written as STEP, the phase of channel v in units of 2\ :sup:`-24` turns is::

    p = (t * ds * STEP) mod 2**24
    e = ((p + 2048) >> 12) mod 4096

and the channel value x = (xr, xi), 16 bits per part, is rotated by the
twiddle (wr, wi) = W\ :sub:`4096`\ :sup:`e`, which is
e\ :sup:`-j 2 pi e / 4096`::

    yr = sat16(rhe(xr*wr - xi*wi, 17))
    yi = sat16(rhe(xr*wi + xi*wr, 17))

The calibration entry of channel v, (cr, ci) signed with 1.0 at 2\ :sup:`14`,
then gives::

    zr = sat16(rhe(yr*cr - yi*ci, 14))
    zi = sat16(rhe(yr*ci + yi*cr, 14))

The host writes STEP = round(2\ :sup:`24` / (T x L)). A value of 0 turns the
compensation off, because every twiddle is then W\ :sup:`0`.

Array map
---------

Each array-map entry v holds ``ENABLE``, an azimuth position a (0 to 255) and
an elevation row e (0 to 31). With A = 2\ :sup:`AZIMUTH_LOG_SIZE` and
E = 2\ :sup:`ELEVATION_LOG_SIZE`:

* The populated rows are the distinct rows e of the enabled entries, in
  increasing order. A frame whose populated rows times A exceed 4,096 is
  refused at commit (see the interface chapter).
* An enabled channel with a < A is placed at grid position (e, a). An enabled
  channel with a at or above A is left out, but its row is still populated.
  When several enabled channels name one position, the one with the highest v
  is placed.
* A position that holds no channel is 0.
* Only entries 0 to V - 1 are channels of the frame. An enabled entry at or
  above V populates its row but places nothing.

An array with one populated row is a linear array, and the elevation
transform then sees one non-zero input. A map with one populated column gives
a flat azimuth spectrum per row, so the detection reports no azimuth peak and
runs no elevation transform (section Azimuth peaks).

Azimuth transforms
------------------

For every populated row e, in increasing order, the unit issues one transform
of A points whose input n (0 to A - 1) is z of the channel at (e, n), or 0,
sign-extended to 24 bits. The transform uses ``AZIMUTH_SCHEDULE`` and this
descriptor:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``job``
     - ``JobAzimuth``
   * - ``frame``
     - frame slot
   * - ``channel``
     - row e
   * - ``index``
     - detection i
   * - ``aux``
     - reserved for the angle unit, any value
   * - ``out_shift``
     - ``AZIMUTH_SCHEDULE.OUT_SHIFT``
   * - ``bin_start``, ``bin_count``
     - 0 and A

The reorder returns the spectrum X\ :sub:`e`\ [b] for b = 0 to A - 1 in
natural order, 16 bits per part after the output shift.

Azimuth peaks
-------------

The row power of azimuth bin b is the sum over the populated rows::

    P[b] = sum over e of (Xe[b].re^2 + Xe[b].im^2)        (37 bits, exact)

Bin b is an azimuth peak when P[b] > P[(b - 1) mod A] and
P[b] >= P[(b + 1) mod A], so a plateau gives one peak at its first bin in the
cyclic order. The first peak b\ :sub:`1` is the peak with the largest P, and
the second peak b\ :sub:`2` the peak with the largest P among the others. Ties
go to the smaller bin. A spectrum with one peak reports only the first, and a
spectrum with no peak (every P equal) reports none.

Elevation transforms
--------------------

For each reported azimuth peak, first b\ :sub:`1` and then b\ :sub:`2`, the
unit issues one transform of E points whose input n (0 to E - 1) is
X\ :sub:`n`\ [b\ :sub:`p`] when row n is populated and 0 otherwise,
sign-extended to 24 bits. Populated rows at or above E take part in P but in
no elevation transform. The transform uses ``ELEVATION_SCHEDULE`` and the
descriptor of the azimuth transforms with ``job`` ``JobElevation``,
``channel`` the peak number (0 for the first, 1 for the second), ``out_shift``
``ELEVATION_SCHEDULE.OUT_SHIFT`` and ``bin_count`` E.

With Y[m] (m = 0 to E - 1) its output, the peak's elevation bin is the m with
the largest Y[m].re\ :sup:`2` + Y[m].im\ :sup:`2` (ties to the smaller m), and
the peak's power is that value (32 bits).

Record
------

The record of detection i is the detection table's record with the angle
fields filled in (see Detection record in the interface chapter): the
azimuth bin b\ :sub:`p`, the elevation bin and the power of each reported
peak, the peak valid bits and the read error bit. The fields of a peak that is
not reported are 0.

The azimuth and elevation transforms count like every other transform. A
clamp marks the frame's header (bit 54) and counts in ``FFT_OVERFLOWS``, a
16-bit output clamp counts in ``OUTPUT_SATURATIONS``, and every input sample
counts in its pipeline's ``BUSY_CYCLES``.

Space and scheduling
--------------------

Every transform of the angle pass is issued only when its whole input is on
chip and room for its whole output is reserved, so the angle unit takes every
output sample in the cycle it is offered and never holds a pipeline. Before
its first azimuth transform, a detection reserves a spectra region of rows x A
entries in its pipeline's pool of 8,192 entries. The azimuth transforms of one
detection are issued back to back, so one row-power line per pipeline holds
the sums of the detection whose spectra are arriving. The spectra region is
freed when the detection's last elevation transform has read it, and a
detection without a reported peak frees it at once. The angle transforms take their pipeline's input only when no range
transform is ready, so range transforms keep their priority and their wait
bound, which an angle transform of at most 256 points cannot break.

Throughput
----------

A detection occupies its pipeline for rows x A + (number of peaks) x E
samples. Each detection passes the read latency, one pipeline latency for its
azimuth transforms and one for its elevation transforms, about 9,000 cycles
at 1 us read latency, so 32 detections per pipeline in flight give about 64
detections per 9,000 cycles, near 2.8 detections per microsecond, until the
pipelines or the read port are the limit. The verification chapter gives the
measured figure.

The spectra pool limits the detections in flight when populated rows times A
is large. Near 4,096 a pipeline's pool holds only two detections, and the
pass falls to about 0.2 detections per microsecond. That figure is an
estimate, and no test runs this case.

Abort
-----

When the frame in its angle pass is aborted, the angle unit issues no new
gather and no new transform. It still takes the remaining records from the
detection table and drops them, drops the data of gathers in flight and the
outputs of its transforms in flight, and writes no further record. It reports
the end of the pass once the list has ended, every gather of the frame has
delivered its last beat and every transform of the frame has been taken by
the sequencer to its last input sample, and the frame's header is then
written with bit 49 set and a count of 0.

Handshakes that are already under way complete, because a stream never
withdraws an offer:

* A gather request already offered to the Doppler reader is still taken, and
  the reader delivers every beat of a gather that it has taken.
* A transform whose first sample has been taken is sent to its last sample.
* A record already offered to the cube writer is still written. The header's
  count of 0 makes it invisible to the host.

Outputs of the frame's transforms that arrive after the end of the pass carry
the frame's slot and are dropped, like every angle output of a slot that is
not in a running pass.
