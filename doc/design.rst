Design
======

Mersing-RSP turns FMCW chirp samples from 16 receive lanes into a radar cube
and a per-frame detection list in system memory. All transforms (range,
Doppler, azimuth and elevation) run on two shared FFT pipelines of 8 to 4,096
points at one sample per cycle, so the block carries 640 Msps of range input at
80 % of its capacity and uses the rest for the post-processing of the previous
frame.

.. code-block:: text

   front end -> ingest -> chirp buffer --+                          +-> cube writer -> AXI AW/W/B
                                         |                          |
   AXI R -> Doppler reader --------------+-> FFT 0 -> reorder 0 ----+-> NCI -> map -> CFAR -> peaks
                                         |                          |                           |
   AXI R -> angle gather ----------------+-> FFT 1 -> reorder 1 ----+-> angle <---- detections -+
   sequencer: frame descriptors, job queues, scheduling     host port: APB4, shadows, counters, IRQ

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Sample ingest
     - ``mrs_ingest``
     - DC removal, blanking, range window, chirp buffer and its two read ports
   * - FFT pipeline (two)
     - ``mrs_fft``
     - twelve SDF butterflies, five multipliers with twiddle tables, W8
       rotator, descriptor FIFO
   * - Reorder (two)
     - ``mrs_reorder``
     - bit-reversal ring, range-bin window, scaling to 16 bits, SECDED
   * - Cube writer
     - ``mrs_cube_writer``
     - every AXI write: range tiles, range-Doppler cube, detection list
   * - Doppler reader
     - ``mrs_doppler_reader``
     - every AXI read: corner turn and angle gathers, Doppler buffer and window
   * - Non-coherent integration
     - ``mrs_nci``
     - power accumulator, log2, detection map
   * - CFAR
     - ``mrs_cfar``
     - cell-averaging and ordered-statistic engine, flag memory
   * - Peak grouping
     - ``mrs_peak``
     - 3x3 local maximum, detection table
   * - Angle processing
     - ``mrs_angle``
     - phase compensation, calibration, array map, azimuth and elevation jobs
   * - Sequencer
     - ``mrs_sequencer``
     - frame descriptors, job queues, pipeline input mux, scheduler
   * - Host port
     - ``mrs_host``
     - APB4 register file, shadows, tables, counters, interrupts

Common modules sit in ``rtl/common``: the package ``mrs_pkg`` (widths, structs,
enums), the single-port RAM wrapper ``mrs_ram_sp`` and the 1R1W wrapper
``mrs_ram_1r1w`` built from two single-port banks, the flop FIFO ``mrs_fifo``
and RAM FIFO ``mrs_fifo_ram``, the (39,32) SECDED encoder and decoder, and the
reset synchronizer. Every memory above 4,096 bits is an ``mrs_ram_sp``, which
maps to the ASAP7 fakeram macros in synthesis and to a behavioural array in
simulation. Assertions sit in checker modules in ``rtl/checkers`` that are
bound to the units in simulation.

Frame flow
----------

The block works on two frames at once. While the chirps of frame f arrive,
their range transforms run and the range cube of frame f is written. In the
gaps, an earlier frame runs its post-processing in three phases: the Doppler
pass, the CFAR and peak pass, and the angle pass with the detection list. Only
one frame is in post-processing at a time.

The sequencer holds three frame descriptor slots, and each slot owns one
range cube, so slot s writes at ``RANGE_CUBE_BASE_s``. A frame holds its slot
while it is in range processing, while it waits for post-processing and while
it is in post-processing. A frame-start takes the committed shadow set into
the lowest-numbered free slot. When no slot is free, the new frame takes the
slot of a waiting frame, which is aborted before it has written anything but
its range cube. The frame in post-processing is never aborted by a
frame-start, so the block always finishes the list it has started. The
detection list bases alternate for each frame that starts its Doppler pass,
and the list header names the slot, so you can find the range cube of every
listed frame.

Frame period
~~~~~~~~~~~~

Post-processing works on one frame at a time. A frame holds it from its
Doppler grant, the cycle in which the sequencer starts its Doppler pass,
until the sequencer frees its slot, 4 cycles after the write response of
its list header. With h the cycle of that response, the next frame can be
granted in cycle h + 5, as the interface chapter gives (section Errors).
The post-processing time is counted from the grant to the cycle in which
the next frame can be granted. Post-processing keeps up when this
post-processing time fits in one frame period, so the shortest frame period
P\ :sub:`min` is the longest post-processing time of the profile. Every term
of it below follows from what the design does in each step, counted in
cycles of the 400 MHz clock.

Two terms belong to your memory. READ is the read latency, from the
handshake of a read burst on AR to its first beat on R while no beat of an
earlier burst is still to come. A burst whose first beat waits behind the
beats of earlier bursts does not count, because the steps take the beats one
per cycle from the first. WRITE is the write-response latency, from the
handshake of a burst's last W beat to its response on B. The formula takes
the longest of each, with reads returning one beat per cycle after their
latency and AW and W never held. In the top-level testbench READ is 2 cycles
and WRITE is 2 or 3 cycles, plus the latency each test gives its memory
model. In the frame period tests the memory answers one write burst per
cycle. In the other tests it answers one
every other cycle, so WRITE grows there when bursts come faster.

The post-processing time of a frame without the angle pass, with
``CFAR_CTRL.DOPPLER_ENABLE`` set, is the sum of the steps below. V = T x R
is the channel count, L the loops, K the kept range bins, GUARD_DOPPLER and
GUARD_RANGE the guard cells of the Doppler and the range scan, TD the
training cells a side of the Doppler scan (CFAR step below), D the number
of records in the list (at least 1), and FftLatency is
``mrs_pkg::FftLatency``, 4,150 cycles.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - What the design does
   * - First Doppler sample
     - READ + 2 x L + 15
     - The Doppler reader's first burst leaves 4 cycles after the grant. The
       first block of a channel is L range tiles of 2 beats, which arrive
       one beat per cycle. The last beat reaches the pipeline input at most
       12 cycles later, through the buffer's write slot, the bank read, two
       word stages, the window product, rounding, saturation and the lane's
       output queue. The buffer banks take writes and reads in alternate
       cycles, so half of all passes take 11 cycles here.
   * - Doppler transforms
     - K x V x L / 2 - 1
     - K x V transforms of L points, bin k on pipeline k mod 2, follow each
       other with no idle cycle, so the last sample comes this long after
       the first.
   * - Range term
     - I
     - Cycles by which range transforms of later frames delay the last
       Doppler sample, 0 when none enters a pipeline before it (see below).
   * - Pipeline and reorder
     - FftLatency + L + 19
     - The pipeline latency, then the reorder reads the last transform in
       natural order once its L samples are written. 1 cycle goes to the
       pipeline input register and 18 to the reorder's write, ring and
       read stages.
   * - End of the Doppler pass
     - WRITE + 23
     - The last range-Doppler beat leaves the cube writer 3 cycles after the
       last reorder output and is answered WRITE cycles later. The sequencer
       sees the answer 4 cycles later and then waits its 16-cycle map drain.
       The last map write comes 7 cycles after the reorder output and is
       counted in the cycle after, never later than the sequencer sees a
       response that comes 1 cycle or more after its beat, so the map cells
       do not hold the pass.
   * - CFAR
     - 2 x K x (L + TD + GUARD_DOPPLER) + GUARD_DOPPLER + GUARD_RANGE +
       112
     - The Doppler scan reads K rows of L + 2 x (TD + GUARD_DOPPLER) cells
       and the range scan K x L cells, one per cycle. TD is the cut count of
       the cyclic Doppler window, min(GUARD_DOPPLER + TRAIN_DOPPLER,
       floor((L - 1) / 2)) - GUARD_DOPPLER (chapter Doppler pass and
       detection, section CFAR), so it is below TRAIN_DOPPLER when the
       window would reach past floor((L - 1) / 2) bins. Each scan then
       flushes its window with 51 + GUARD cells, the 33
       places of the largest training window and the 18 stages of the
       statistic. Starting the two scans and handing over between them takes
       10 cycles.
   * - Peak grouping
     - 2 x K + 5
     - The CFAR step ends in the cycle after the peak grouping takes the
       last cell. The peak grouping then replays the last and the first
       Doppler column to close its cyclic 3 x 3 neighbourhood, decides its
       last cell 2 x K + 4 cycles later and starts reading its list in the
       cycle after that. The list begins with Doppler column 0, which the
       replay decides last, so no record leaves earlier.
   * - Records
     - floor(5 x (D - 1) / 4) + 10
     - The first record is written 10 cycles after the list read starts: 4
       cycles for the table read and the output queue, 1 in the angle unit, 4
       for the record address in the cube writer and 1 to issue the burst.
       The records then follow 4 in every 5 cycles, because the record
       queues of the peak grouping and of the cube writer have 4 places and
       each place is free again 5 cycles after it is filled.
   * - Last record
     - WRITE + 4
     - The detection phase ends 4 cycles after the last record's response.
   * - List header
     - WRITE + 9
     - The header is written 4 cycles later and answered WRITE cycles after
       that, in cycle h. The sequencer sees the response in cycle h + 3 and
       frees the slot in cycle h + 4, and the next grant can come in cycle
       h + 5.

Added up, the shortest frame period without the angle pass is::

    Pmin = FftLatency + READ + 3 x WRITE + 3 x L
           + K x V x L / 2 + I + 2 x K x (L + TD + GUARD_DOPPLER + 1)
           + GUARD_DOPPLER + GUARD_RANGE + floor(5 x (D - 1) / 4) + 196

Take D as the longest list that your frames give. A list without records
ends the detection phase 2 cycles after its read starts, WRITE + 12 cycles
before the sum with D = 1. The cube writer keeps at most 128 bursts in
flight, so the records keep their rate only while WRITE stays below about
155 cycles. That limit is read from the RTL and not tested.

With ``CFAR_CTRL.DOPPLER_ENABLE`` cleared the Doppler scan does not run, so
the sum is then an upper bound. That case is not measured.

The formula is derived for TDM frames only. In a DDM frame V is R, the CFAR
and peak steps run over L / M Doppler bins, and the last folded map cell is
written L + 21 cycles after the last reorder output instead of 7, because the
fold of the last range bin starts only after its last total. The DDM period
has not been derived or measured.

With the angle pass, the last four steps are replaced by the detection
steps below, for a list of D records (D at least 1). The records reach the
angle unit only once the peak grouping has decided the first Doppler
column, at the end of its replay. Each pipeline then has 32 detection
contexts, a context is freed when its record leaves, and the records leave
in list order. The detections therefore run in m = ceil(D / 64) waves, the
last of D\ :sub:`last` = D - 64 x (m - 1) detections, and a context takes
one turnaround TURNAROUND from one detection to its next. A is the azimuth
size, E the elevation size and ROWS the populated rows of the array map.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - What the design does
   * - Peak grouping
     - 2 x K + 13
     - The replay and the start of the list read as above, then 4 cycles
       for the table read and the output queue and 4 in the angle unit to
       the cycle of the first record's gather request.
   * - Detection waves
     - m x TURNAROUND - 5
     - TURNAROUND = 2 x FftLatency + READ + V + (ROWS + 1) x A + E +
       2 x (2 x E + 4) + 74 for detections with two azimuth peaks. A
       detection gathers V beats after the read
       latency, fetches ROWS x A azimuth inputs one per cycle, and passes
       the pipeline and the reorder (A more). For each of the two azimuth
       peaks the elevation input is filled from the spectra pool in E
       cycles and streamed in E, with up to 4 cycles between them, and the
       elevation transform passes the pipeline and the reorder (E more).
       The 74 fixed cycles are the pipeline input and reorder stages of the
       two passes (2 x 19) and 36 cycles in the gather request, the intake,
       the row-power sum, the peak picks and the record queue. The first
       record leaves 5 cycles before the first turnaround ends.
   * - Records of the last wave
     - (D\ :sub:`last` - 1) x SPACING
     - The records come SPACING = max(V, 2 x E + 4, (ROWS x A + 2 x E) / 2)
       cycles apart. The read port takes one beat per cycle, and each
       pipeline serves every other record with an elevation engine of
       2 x (2 x E + 4) cycles and an input of ROWS x A + 2 x E samples per
       detection.
   * - Last record and list header
     - 2 x WRITE + 15
     - The last record's response, then the header and its response as
       above.

Added up, the shortest frame period with the angle pass is::

    Pmin = FftLatency + READ + 3 x WRITE + 3 x L
           + K x V x L / 2 + I + 2 x K x (L + TD + GUARD_DOPPLER + 1)
           + GUARD_DOPPLER + GUARD_RANGE + 191 + m x TURNAROUND
           + ceil((D_last - 1) x SPACING)

Every count without the angle pass was measured cycle by cycle in the
top-level simulation of the noise frames below, at the ports and where the
sequencer, the CFAR and the peak grouping hand over, with READ and WRITE of
2 and 2, 16 and 12, 16 and 13, and 20 and 20 cycles, in runs that are not
kept. The frame period tests check the sum at each of their profiles. The
sum with the record steps was checked with lists of 0 to 8 records at
N = L = K = 16, and with noise frames of 217 to 238 records at lane mask
0x3, T = 1, N = K = 64 and L = 32, ordered statistic in both scans with
TRAIN 4, GUARD 1, RANK 1 and offsets 0, at READ and WRITE of 2 and of 20
cycles, where the read slot saves its cycle, and at READ 16 and WRITE 13,
where it does not and every pass takes the sum exactly (``make -C dv/tb/top
frame_period``, ``test_period_list_lengths``, ``test_period_long_lists``,
``_slow`` and ``_exact``). A further run timed 349 passes at the ports, from
4 cycles before the first Doppler read to h + 5, over 137 TDM profiles with
K of 8 to 64, L of 16 to 64, V of 1 to 32, both CFAR modes, cut Doppler
windows, 0 to 478 records, READ of 2 to 40 and WRITE of 2 to 41 cycles.
Every pass took the sum or one cycle less. That run is not kept. Since the
Doppler window was cut, the sum has been checked again only at the profiles
of 16 to 64 points, and the 4,096-point profile is refused (Mersing-RSP,
section Known issues). The angle counts were measured at two angle profiles,
the profile of ``test_period_angle`` and one with T = 4, A = E = 16 and 100
more cycles of read latency, where passes without range transforms took
25,865 and 29,299 cycles against sums of 25,885 and 29,321. The second
profile runs in no kept test. The 4 cycles to the first burst, the Doppler
buffer stages, the CFAR flush, the map drain and the blanking flush were
also counted stage by stage in the RTL. The other stages are named by the
units they pass. The 36 cycles of the turnaround are the fixed part left
over at those two profiles.

The angle steps hold while ROWS x A is at most 256, so that the spectra pool
of 8,192 entries holds 32 detections per pipeline. Above that the pool, not
the contexts, limits the detections in flight, and these steps do not
apply.

The angle steps are an upper bound. The 4 hand-over cycles of the elevation
engine are the longest it takes. A detection with one azimuth peak runs one
elevation transform, and a detection without a peak (every row power equal,
as when all its channel values are 0) runs none, so its record leaves about
one FftLatency sooner. At the profile of ``test_period_angle``, where all
125 records have two peaks, a pass without range transforms took 25,865
cycles against a sum of 25,885. With a calibration table of zeros, so that
no record has a peak, the same frame took 16,728 cycles against the same sum
(``make -C dv/tb/top frame_period``, ``test_period_angle`` and
``test_period_angle_flat``).

The range term I comes from range transforms of later frames, which have
priority over post-processing transforms. At a steady frame period of
P\ :sub:`min` or more, a post-processing time is shorter than a period, so
at most one frame's range transforms fall inside it. I is bounded by::

    I <= V x L x N / 2 + 2 x N + 16 x GROUP_COUNT        without the angle pass
    I <= V x L x N + 2 x N + 16 x GROUP_COUNT            with the angle pass

with the V, L, N and GROUP_COUNT of the frame whose range transforms they
are. The two input engines take range transforms from one queue as soon as
their held place is free, so each pipeline carries half of them, and one
transform more when the split is uneven. The reorder reads a range region
ahead of the last Doppler region, which can hold that region up to N more
cycles. Each group's transforms add at most 8 idle cycles on the way in and
8 on the way out (section Scheduling). With the angle pass the records leave
in order, so a delay on either pipeline holds the list, and the range
samples of both pipelines count. Range tiles written among the records hold
the list as well, by at most 2 cycles for each tile of 16 samples, which is
less than those samples count in I. P\ :sub:`min` takes I at this bound. The
bound is argued from these rules, and the frame period tests check it only
at their own profiles.

Without the angle pass, without range transforms during the Doppler pass and
without range tiles among the records, the post-processing time is exactly
the sum of the steps with the
latencies your memory gives, except for the read slot (1 cycle) and, when
the write latency varies, the responses that come sooner than WRITE. When L is
512, the 64 bursts of the first block exceed the 32 outstanding reads, so
the block arrives without a gap only while READ stays below about
490 cycles. That case is read from the RTL and not tested.

A frame is in range processing from its frame-start until every range
transform of its chirps has left the pipelines and every range write has its
response. The last chirp group of a frame closes with the Nth valid of its
last chirp, at the latest when the next frame starts. Its range transforms
then need the minimum range period::

    Prange = FftLatency + ceil(G x R / 2) x N + N + WRITE + 87 + W

* The half closes 2 cycles after the Nth valid and waits 47 cycles for the
  blanking flush of its last samples. The first range job is offered 4
  cycles later, and the second pipeline takes its first sample 8 cycles
  after that offer.
* ceil(G x R / 2) x N is the last group's G x R range transforms on the two
  pipelines.
* The pipeline latency and the reorder of the last transform take
  FftLatency + N + 17 cycles after its last sample, fewer when its range-bin
  window ends below N. Its last range tile
  leaves the cube writer 5 cycles after the reorder, is answered after WRITE,
  and the frame's range processing ends 5 cycles after that response.
* W is the largest post-processing transform that the first range transform
  can find in a pipeline, at most 512 samples (section Scheduling), and 0
  when post-processing is idle.

P\ :sub:`range` is counted from the Nth valid of the last chirp. A frame cut
short by the next frame-start closes its group at that frame-start, which
the frame period tests do not measure. P\ :sub:`range` is shorter than
P\ :sub:`min`, because the range term of P\ :sub:`min` alone holds the range
transforms of a whole frame.

A range-only frame never waits, so it is never aborted. It holds its slot
for at most one period of chirps and P\ :sub:`range`, so its frame-starts
find a free slot at every period of P\ :sub:`range` / 2 or more. This
follows from the slot rule and is not tested at that period.

The block behaves as follows for a steady frame period P:

* At P\ :sub:`min` or above, every frame completes and none waits for
  post-processing.
* Between P\ :sub:`range` and P\ :sub:`min`, frames can queue for
  post-processing. Once the post-processing times exceed P, each frame
  waits and is granted in the cycle after the frame before it leaves
  post-processing, so the waits grow from frame to frame. A frame-start that
  finds no free slot aborts the waiting frame (the older one if two wait)
  and takes its slot. The block completes one frame per post-processing
  time, always the newest frame that was waiting, and no chirp is dropped
  for want of a slot. Each aborted frame raises FRAME_OVERRUN and is counted
  in ``FRAMES_ABORTED``.
* Below P\ :sub:`range`, a frame-start can find two frames in range
  processing and the third slot in post-processing. The new frame is then not
  taken, and its chirps are dropped with cause NO_BUFFER.

P\ :sub:`min` and P\ :sub:`range` are upper bounds, so frames a little below
them still keep up whenever the range term or the post-processing wait that
they allow for does not occur. The margins measured at each tested profile
are in the Measured results chapter.

At R = 4, T = 1, L = N = K = 16 with frames 2,400 cycles apart, which is
below both periods, 10 frames gave 4 done, 4 aborted while waiting and 2 not
taken, each of the 2 at a frame-start that found one frame in
post-processing and two in range processing. These counts come from
``make -C dv/tb/top frame_period`` (``test_period_below``).

``CTRL.ABORT_POST`` ends the frame in post-processing early, for example when
its post-processing falls behind because memory answers slowly. Its list
header is still written, once every transaction the frame has issued is
answered, with the aborted bit set and no records.

AXI does not order reads after writes, so the sequencer counts each frame's
outstanding writes. A frame's Doppler pass starts after the write responses
of all its range tiles, and its angle pass after those of all its range-Doppler
writes. The next frame's Doppler pass starts only after the list header of
the frame has its write response. No write of one frame is therefore in
flight during the Doppler pass of the next.

Ingest and chirp buffer
-----------------------

Each lane has DC removal (the previous chirp's mean of that lane,
a sum shifted by n with round-half-even, 0 after reset), interference blanking
and the symmetric range window, then saturation to 16-bit I and Q. Valids are
at least 8 cycles apart, so one datapath serves two lanes per cycle with
per-lane state.

The chirp buffer has two halves of 16,384 samples. A half holds a group of G
consecutive chirp positions of one frame, where G comes from the ``GROUP``
register and divides T x L. Sample n of channel slot c (chirp index in the
group times R plus lane rank) is at address c x N + n. A half moves through
the states free, writing, closed and reading. It closes when it holds G chirp
positions or when the frame ends, and its range transforms become ready. It is
free again when every transform has read its data. Dropped and missing chirps
count as positions of the group, so every group closes after G positions and
no group is shorter than the others. A half is never written while it is being
read.

Each frame keeps a chirp map of T x L bits, one per chirp position, set when
the chirp is stored. The Doppler reader uses zero for every element of a
position whose bit is clear, rather than what an older frame left in the
cube, and the list header marks the frame.

Scheduling
----------

Jobs are single transforms. Range transforms have hard priority over Doppler
and angle transforms, and a transform is never preempted. When a pipeline's
input path finishes a transform it takes the next range transform if one is
ready, otherwise the next post-processing transform. When both pipelines can
take a range transform in the same cycle, the choice between them is free.
The first sample of the next transform enters in the cycle after the last
sample of the previous one whenever it is offered in that cycle, so
post-processing transforms follow each other without an idle cycle.

Each pipeline's input engine holds one range transform besides the one it
streams, and takes the next one from the range queue as soon as that place is
free, so a range transform waits in the queue only behind other range
transforms. A range transform is ready on a pipeline from the cycle after its
engine takes it from the queue, or, when an earlier range transform of the
engine is still waiting for its first sample, from the cycle after that
sample. It is taken in the cycle its first sample leaves the chirp-buffer read
port, into the pipeline or dropped for an aborted frame. Counted in cycles in
which that pipeline advances, a ready range transform is taken within 4,112
cycles: one 4,096-point transform and an allowance of 16 cycles for the input
path (the read request, the chirp-buffer grant and read, the decode stage and
the prefetch FIFO). A post-processing transform delays a ready
range transform by at most 512 samples, because a post-processing transform
starts only while no range transform is held or offered. The range wait
checker of each input engine asserts the bound in every top-level test.

When the range queue is empty, the sequencer passes a range transform to an
engine in the cycle the ingest offers it, and the engine requests the
chirp-buffer slot in that cycle. The frame lookup that completes the
descriptor follows one cycle later, before any sample can arrive. The read
port starts a slot as soon as its first pair is at the head of the prefetch
FIFO. When both read ports need neighbouring banks of one half, the first read
of a slot goes first, otherwise the port that waited last. No port then waits
two cycles in a row, so one pair in hand is enough to stream a transform
without a bubble. With the read port free, the first sample of a range
transform reaches the pipeline 7 cycles after the ingest offers it: the read
request, two cycles of bank read, the read register, the decode stage, the
prefetch FIFO and the pipeline input register. The ingest offers one
transform per cycle, so when a group closes while both pipelines are idle,
the second pipeline starts 8 cycles after the first offer.

The sharing targets are measured at the pipeline inputs. Work is queued for a
pipeline while the ingest offers a range transform (``ing_seq_job``), while a
range transform that the sequencer has taken has not yet entered a pipeline,
and while a Doppler or angle transform is offered for that pipeline. Range
transforms are served in the order of the ingest, so the oldest one not yet
started waits from the cycle in which it became the oldest (the cycle after
the previous one started, or the cycle it was offered) to the cycle of its
first sample, and the top-level testbench holds that wait to the bound above,
4,112 cycles. When work is queued for a pipeline in the cycle
after it takes the last sample of a transform, the pipeline leaves at most 8
advancing cycles without input, while work is queued, before the next
transform, whatever the two sizes. A transform that becomes ready while its
pipeline is idle starts after the fixed input path. The busy cycles of a
pipeline over a frame are its input samples plus every cycle in which work was
queued for it and it took no input, and they stay within 5 % of its input
samples.

A transform is issued when all its input is on chip and every on-chip consumer
that cannot stall has reserved room for its whole output (NCI accumulator
lines, angle spectra entries). The reorder ring is not reserved at issue:
its entries are taken when samples leave the FFT and freed as they are read,
so a 4,096-point range transform does not block the pipeline for the FFT's
latency. The ring fills only while the AXI write path holds the reorder's
output, and nothing that the write path waits for depends on a pipeline, so
no cycle of waits can form.

Doppler transforms of range bin k go to pipeline k mod 2, so the transforms
of one range bin pass one pipeline in channel order. The NCI uses the channel
index in the tag: channel 0 writes the power, later channels add it and the
last converts the sum to log2, with no stored count.

Formal check of the range wait
------------------------------

The range wait bound is also checked by SymbiYosys, run by ``make formal``
from ``dv/formal/sequencer_range_wait.sby``. The property is the counter
assertion of ``mrs_sequencer_range_chk``, the checker bound to every input
engine. It counts the advancing cycles of a ready range transform and must
never pass the largest transform plus the 16-cycle input path. The sequence
form of the same bound sits beside it and runs in simulation only.

The harness holds one input engine, its chirp-buffer read port on port 0 of
the chirp buffer and a second read port on port 1, so the bank arbitration is
the real one, with a slot's first pair winning a conflict. The largest
transform is 32 points, so the bound is 48 advancing cycles. The following
are left free in every cycle, within the limits given:

.. list-table::
   :header-rows: 1

   * - Input
     - Limits
   * - Range transforms offered to the engine, with any half and slot
     - none
   * - Chirp size of each half
     - 8, 16 or 32 points
   * - Pipeline advance, aborted frames, frame descriptors
     - none
   * - Doppler and angle streams
     - once started, a transform is offered without a gap and ends within 32
       samples
   * - Read requests of the second port, any half and slot, and the readiness
       of its consumer
     - none
   * - A range transform's descriptor
     - given in the cycle after the transform is taken, as the job queue
       gives it
   * - Chirp-buffer read data
     - none

The proof is unbounded. It uses k-induction over 2 cycles with the
``smtbmc`` engine and yices, so the bound holds for waits that begin in any
reachable state. The harness asserts the helper invariants that the
induction needs, and they are proved with the bound:

* No read port is refused a bank two cycles in a row, the same property as
  the bank wait of the ingest chapter.
* The level, flags and pointers of every FIFO agree, and each read port
  counts its pairs in flight.
* The engine's port holds exactly the slots of its active range transform
  and of its requested next one, each of 4, 8 or 16 pairs, with the last tag
  on the last pair of each and the fetch counter in step with the pairs
  already granted.
* The states of the engine agree with its port and with the Doppler and
  angle streams.
* Each pair reaches the prefetch FIFO by the time the consumer needs it at
  full rate, counted from the first pair of its slot, or for the next slot
  from the end of the active one. A pair that waits for room in the FIFO is
  exempt, because the FIFO then holds at least eight pairs ahead of it. A
  slot whose first sample has been taken never finds the FIFO empty.
* The wait counter plus the work ahead of the ready transform stays within
  the bound. The work ahead is the samples left of the transform in front of
  it, the cycles until the first pair of its own slot can reach the FIFO and
  the cycle that its descriptor may still need.

The proof leaves out range slots of 64 points or more, which only the range
wait checker covers, in simulation. The sizes it takes in already show the
ways in which the prefetch FIFO shapes a wait. Two 8-point slots fit in the
FIFO together, the fetch of the next 16-point slot waits for room, and a
32-point slot does not fit on its own, so even the fetch of the active slot
waits for room, as it does at every larger size. Both read ports run at
these sizes against the model in ``test_two_ports_small_slots`` of the ingest
unit testbench, and the input engine runs with its real read port in the
top-level tests, at larger sizes. The proof failed on two deliberate test
bugs, each in a copy of the RTL that is not kept: a chirp buffer whose
arbitration leaves the priority with the port that won, and an input engine
that starts a Doppler transform while a range transform is held. These runs
are those of commit 95bf302, with the harness of that commit.

FFT pipeline and reorder
------------------------

The chapter on the FFT pipeline specifies the chain, its arithmetic and the
reorder bit-exactly. Every transform size has the same latency, so transforms
of any sizes follow back to back and the pipeline advances with invalid
samples between them. Only the reorder's skid buffer can hold a pipeline.

Layout
------

The block is laid out with the stock OpenROAD flow on ASAP7, from the
configuration and constraint file that also serve synthesis
(``syn/config.mk`` and ``syn/constraint.sdc``). At about 900,000 cells the
whole block is too large for one layout run on a 24 GB machine, so it is
laid out unit by unit, and ``make synth`` synthesizes and times the whole
block at full size. ``make pnr`` lays out every block of ``PNR_BLOCKS`` in
``syn/Makefile`` one after another, each through synthesis, floorplan,
placement, CTS, global and detailed routing and a report step, and fails if
any block fails or leaves no result. The blocks are the units whole or at
their reduced sizes, and the submodules of the units that stay above the
limit at every size (section Reduced sizes). ``make pnr BLOCK=<name>`` lays
out one block. A block above 40,000 cells after synthesis is refused.

``PNR_JOBS`` sets how many blocks run side by side (1 unless given). Their
detailed routing still runs one at a time, because each waits for a lock
file (``PNR_ROUTE_LOCK``) and then takes every core (``PNR_ROUTE_CORES``).
The logs of each block are in ``build/pnr``, and its work files in
``build/syn``.

Synthesis reads the RTL with slang behind Yosys ``read_slang``, which types a
bit- or part-select of a signed named type, or of a field of one, as signed,
where IEEE 1800-2017 (sections 7.4.1 and 11.8.1) makes every select unsigned.
Such a select is passed through ``$unsigned`` wherever it is widened or used
in arithmetic, because the netlist would otherwise sign-extend it where
Verilator zero-extends it. ``make lint`` fails on every select of this kind
that is left unprotected (verification chapter, section Make targets).

The round-half-even bits of the ingest and the Doppler reader are protected
in this way. The other selects of this kind, in the output clamp of the
reorder and the saturation of the ingest and the Doppler reader, are as wide
as their targets or are only compared, so both tools read them alike.
``mrs_ingest_lanes`` matched its ``read_slang`` netlist over 200,000 random
cycles in a run that is not kept. The check reads only the full-size
``mrs_top`` build, so selects that exist only at the reduced sizes of
``make pnr`` and ``make gate-top`` are not checked.

Floorplan and routing settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit takes the same settings. The RAM macros are many copies of a few
fakeram sizes whose pins sit in one column on M4 along the left edge (about
75 pins on the 42 um edge of a 256x32 macro), so the floorplan is set for pin
escape rather than for packing.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Core size
     - Blocks with macros: from their macro rows and halos
       (``syn/core_area.py``) plus their cells at 30 % use
       (``PNR_CELL_UTILIZATION``). Blocks without macros: 25 % core use
     - The utilization rule counts macro area, so it gave the peak stage a
       core of 119,477 um2 for 28,473 um2 of macros and 804 um2 of cells.
       The script places the macros as ``macro_grid.tcl`` does, on the
       absolute grid, and grows the core until they fit, because the core
       edge is not on that grid and a row can lose a step (the ingest
       buffer's first core did not hold its last macro)
   * - Macro placement
     - ``syn/macro_grid.tcl``: rows from the top edge of the core, all in
       R0, 10 um apart, x snapped to 0.432 um and y to 2.160 um
     - Every M4 pin lands on a routing track and every pin column faces an
       open channel. The flow's macro placer needs 17 minutes or more for
       the host port's 28 macros
   * - Macro halo
     - 5 um
     - Channels between macros of 10 um, with rows for cells in the middle
   * - Global routing reserve
     - 40 % of every layer (``syn/fastroute.tcl``)
     - The platform keeps 25 %, which leaves the detailed router no spare
       tracks around the macro pin columns
   * - I/O pins
     - Every track of M4 and M5
     - The sequencer has 4,046 pins, more than its edge holds at every
       second track
   * - Hold repair margin
     - 20 ps after CTS and after global routing (``HOLD_SLACK_MARGIN``),
       50 ps in a block with macros (``PNR_MACRO_HOLD_MARGIN``)
     - With a repair to 0 ps, the routed parasitics leave a flop-to-RAM
       path of the FFT entry butterfly 1.6 ps short at BC. A flop that
       drives a fakeram input directly meets the macro's 50 ps hold time
       with little to spare, and the routed clock reached such flops up to
       28 ps earlier against the macros than the global-route estimate, so a
       repair to 20 ps left the 16-point FFT at -4.9 ps, the cube writer at
       -12.5 ps and the Doppler reader at -1.3 ps
   * - Cell rows beside macros
     - 2 um from a macro side (platform ``MACRO_ROWS_HALO_X``), 5 um in the
       Doppler reader
     - The Doppler reader's 69 macros and 2,912 I/O pins left cells crowding
       the pin columns, and its earlier detailed routing ended its first
       pass with 8,952 violations
   * - Reset recovery and removal
     - Timed from floorplan to global routing (``syn/reset_checks.tcl``)
     - The flow leaves these checks off, so its hold repair never saw the
       removal check of a flop whose reset pin the ``rst_n`` tree reaches
       early, and the report step found it short at BC
   * - Threads
     - ``PNR_CORES`` up to global routing, every core for detailed routing
     - The detailed router's memory does not grow with its threads (section
       Router memory), so a block with many macros is best run alone with
       every core

Router memory
~~~~~~~~~~~~~

The detailed router of this OpenROAD build divides each pass into workers of
7 by 7 GCells, splits them into four checkerboard groups and runs each group
in batches of at most 1,024 workers. Every worker of a batch keeps its
routing grid until the whole batch has ended. On ASAP7 a GCell is 0.57 um
and the grid of one worker, with its margin and the fine tracks of M1 to M7,
holds about 12 MB. The router's memory is therefore about its starting
figure plus one batch of workers: it grows with the die area while a
checkerboard group holds fewer than 1,024 workers (a die under about 250 um
on a side) and is 14 to 18 GB above that, whatever the number of threads.
A worker over dense logic holds more than one over macros, so on a small die
the memory follows the routing held by a quarter of the design at once: the
16-point FFT (31,424 cells on 116.6 x 175.0 um, 319 workers a batch) and the
sequencer (20,794 cells on 114.3 um square, 210 workers a batch) reached 10.0
and 9.0 GB, and the host port (40,314 nets and 28 macros on 163.3 x 261.4 um)
20.2 GB. Two such runs side by side do not fit on a 24 GB machine, which is why
earlier runs of the reorder, the host port, the peak grouping, the chirp
buffer and the cube writer were stopped for memory.

The peak grouping, the smallest unit that had been stopped, was used to find
this. Every probe ran the detailed router from the same kind of placed and
globally routed design (``make pnr BLOCK=mrs_peak``) and was stopped in its
first pass. Memory is the router's resident size.

.. list-table::
   :header-rows: 1

   * - Probe
     - Die, GCell grid
     - Router memory
     - Finding
   * - Set-up of Release 1.0, 3 threads
     - 347.8 um square (core 119,477 um2 at 25 % use), 610 x 610 GCells,
       2,179 I/O pins, 80 macros (64 of 256x32, 16 of 256x34)
     - 1.9 GB at the start of the first pass, 9.2 GB at 10 % of it with 0
       violations, still rising by about 20 MB a second when stopped
     - growth with the pass, not with violations
   * - Core sized from the macro rows, one change
     - 307.2 x 287.3 um (27 % less area), 538 x 504 GCells
     - 1.6 GB at the start, 8.0 GB at 10 %
     - a smaller die alone does not bound the memory
   * - The same design, router alone without its maze log
     - as above
     - 7.5 GB at 10 %
     - the maze log is not the cause
   * - I/O pins at the placer's default spacing instead of every track
     - 347.8 um square
     - the same growth, 2.2 to 8.1 GB in the first 120 s of the pass at 2
       threads
     - the pins are not the cause
   * - Platform global-routing reserve instead of 40 %
     - 347.8 um square
     - the same growth, 2.6 to 7.8 GB in the first 100 s at 2 threads
     - the layer reserve is not the cause
   * - Macro halo of 2 um instead of 5 um
     - 347.8 um square
     - not reached, detailed placement failed in the repair after global
       routing (DPL-0036)
     - the halo cannot be cut this far with the grid placement
   * - Core sized from the macro rows, 3 threads, run past the first batch
     - 307.2 x 287.3 um, 5,544 workers in the first pass, first batch of
       1,024
     - 7.4 GB at 10 %, 13.5 GB at 20 % (526 violations), then flat at 13.6
       to 13.7 GB
     - the memory is one batch of workers, about 11.7 MB each

The fix follows from it. A block with macros gets a core sized from its macro
rows, which keeps a small unit's die below the batch limit and cuts the
number of workers and so the run time of a large one (the peak grouping
goes from 7,744 to 5,376 workers per pass, on a die of 381.0 x 222.5 um). A
block whose die stays above the limit needs 14 to 18 GB for its detailed
routing, so it must be laid out alone, and with more threads, because threads
add no memory.

With the fix, the peak grouping reached +362.1 ps of WC setup slack after
global routing and ended its first detailed-routing pass in 30.6 minutes at 6
threads, with 2,926 violations and a peak of 17.6 GB. By type and layer they
were end-of-line keep-out (930 on M2), rechecks (559 on M2, 267 on M3),
end-of-line spacing (152 on M2), shorts (120 on M6, 108 on M2), metal spacing
(26 to 79 on each of M1 to M6) and cut spacing (87 on V3 to V6). The run was
then stopped by the kernel for memory in its second pass, while the 16-point
FFT was routed beside it at 8.5 GB. The router writes its list of violations
with the nets, pins and instances they touch only from the second pass on, so
that list was not obtained in that run.

A second attempt ran the detailed router alone at 8 threads from the same
global route, and it routed the block with no violation in six passes (2,926,
277, 100, 18, 18 and 0 violations) at a peak of 18.7 GB, in 41 minutes
(results chapter, section Layout). The list after the second pass holds 277
violations: 148 end-of-line keep-out, 42 metal spacing, 37 cut spacing, 33
end-of-line spacing, 14 shorts and 3 rechecks, 194 of them on M2. Of these,
256 involve only the wires and vias of nets, 13 a macro pin and 8 a standard
cell, and none an I/O pin. The violations are ordinary routing congestion
among the nets, which the repair passes clear, and not a set-up fault of the
pins or macros.

Timing constraints
~~~~~~~~~~~~~~~~~~

Every port except the clock has its own minimum and maximum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 2,500 ps, on the ``clk`` port, or virtual in a block without one
     - 400 MHz
   * - Input and output delay, maximum
     - 500 ps
     - The neighbouring unit gets a fifth of the period for its
       clock-to-output or setup time and the wire
   * - Input delay, minimum
     - 20 ps
     - Below the fastest flop clock-to-output at the fast corner (34 ps)
   * - Output delay, minimum
     - 0 ps
     - The receiving flop's hold time at the fast corner is within a few
       picoseconds of zero
   * - Delay reference
     - Clock pin of the first standard-cell flop (ASAP7 ``DFF`` cell) by
       name, never a macro's. In a block without a clock port, the edge of
       the virtual clock
     - The neighbour's flops sit on the same balanced clock tree, so its
       edges arrive with the insertion delay, not at the clock port. A
       macro's clock pin has its own insertion delay
   * - ``rst_n``
     - As a data input, no driving cell
     - The release comes from a synchronizer on ``clk``, and the flow
       buffers the reset net as a tree

A block without a clock port must hold no register, and reading the
constraints fails otherwise. The sink router ``mrs_sink_route`` is the only
such block. Its input-to-output paths get the same budget as a feedthrough
path of a block with flops, because there the reference's insertion delay
appears at both ends and cancels. CTS finds no clock net in it, warns and
goes on, and the later stages warn that the virtual clock cannot be
propagated, which leaves it ideal as intended.

The reset synchronizer ``mrs_reset_sync`` has no ``rst_n`` port. Its reset
input ``rst_n_in`` is timed as a data input, with the data delays and the
driving cell, because it drives only the two synchronizer flops and needs no
buffer tree. The layout therefore times the recovery and removal of both
flops against a release 20 to 500 ps after the reference edge, the data path
between the flops and the path to ``rst_n_out``. In ``mrs_top``,
``rst_n_in`` comes from the block's ``rst_n`` port and may be released at
any time. A release close to a clock edge can leave the first flop
metastable, but the second flop samples the 0 that the first one held in
reset and takes the resolved value a cycle later. The recovery and removal checks are
therefore stricter than the circuit needs, and no exception is set.

The timing is read at two corners, WC (slow cells, 0.63 V, 100 C) and BC
(fast cells, 0.77 V, 25 C). The fakeram macros have one timing model, which
is used at both corners. ``make synth`` times the netlist with ideal clocks
and no wire load. It fails on negative WC setup slack or a ``check_setup``
line, and it prints the worst BC hold slack without judging it, because a
flop that drives a fakeram input directly meets the macro's 50 ps hold time
only after the layout's hold repair. It leaves out reset recovery and
removal, because the reset net has no buffer tree before placement. The
layout report checks hold and both reset checks. The SDC has no timing
exception.

Report
~~~~~~

The report step (``syn/pnr_report.tcl``, judged by ``syn/pnr_check.py``)
extracts the routed parasitics with OpenRCX and prints the routed and
unrouted nets, the DRC count of the detailed router's report and of its
metric, the worst setup and hold slack at WC and BC, the cell, macro and
physical-only cell counts, the area, the utilization, the die size, the port
delay reference pin with its cell or the virtual clock, the number of flops
and latches (``all_registers``), and the wall time from synthesis to the
report. A run fails on any of the following:

- a signal net with two or more pins and no wire, or the router's own
  check finding an unrouted net
- a violation in the detailed router's DRC report or in its DRC metric
- negative setup or hold slack at either corner
- a line from ``check_setup``, such as an unconstrained endpoint
- a delay reference pin that is not a standard-cell flop's
- a virtual clock as the delay reference in a netlist with a flop, a latch
  or a macro
- no delay reference, or more than one
- a figure that the report does not contain

Results
~~~~~~~

The layout figures of every unit, each with its make target, are in the
Layout table of the Measured results chapter, and the units without a passing
layout are listed under the known issues of the overview (Mersing-RSP,
section Known issues). The butterfly needs the hold margin above, and with
it ends at +16.4 ps of BC hold slack. The ingest front end and the CFAR need
their pins two tracks apart (``syn/config.mk``), because at every track the
clock pin's M5 wire comes too close to its neighbours on the die edge.

The units with many fakeram macros need 13 to 22 GB for their detailed
routing (section Router memory), so only one of them can run at a time on a
24 GB machine. Run alone at 8 threads from their global routes, the host
port, the peak grouping, the reorder, the chirp buffer and the CFAR routed in
14 to 41 minutes, with 2,900 to 8,200 violations after the first pass that
the repair passes cleared.

Reduced sizes
~~~~~~~~~~~~~

Six units and the lanes of the angle unit are above the limit at full size.
``make pnr`` builds each of them at a reduced size, which is the same RTL
with one top-level parameter set smaller. The values are named in ``syn/config.mk`` and reach the flow's
SystemVerilog reader only with ``SIZE=reduced``, which ``make pnr`` sets.
Every other target, the simulations and ``make synth`` included, builds the
full size. ``make pnr`` removes the old netlist first, because it may be a
full-size one left by ``make synth``. The reduced counts below come from
``make -C syn synth-only BLOCK=<unit> SIZE=reduced`` and the full ones from
``make synth BLOCK=<unit>``. The figures of the ingest, the angle unit and
the angle lane at both sizes, and the full count of the ingest, were
measured on the RTL of commit 058ef1c. Every other figure is of commit
5f4c3e2 or older and is not measured on the delivered RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Full size
     - Reduced size
     - Cells after synthesis, reduced (full)
     - Reason
   * - ``mrs_cfar``
     - ``MaxTrain``
     - 32
     - 16
     - 30,737 (49,038)
     - The ordered-statistic slots of the training window hold most cells
   * - ``mrs_cube_writer``
     - ``PackerDepth``
     - 2
     - 1
     - 39,210 (48,844)
     - Every entry of the four tile and beat queues holds a whole tile (578
       bits) or beat (322 bits) in flops
   * - ``mrs_doppler_reader``
     - ``MaxReadBursts``
     - 32
     - 1
     - 39,752 (52,033)
     - The return queue holds 72 bits in flops for every outstanding read
       burst. At 2 bursts the unit has 40,193 cells
   * - ``mrs_fft``
     - ``LogMaxSize``
     - 12
     - 4
     - 32,272 (about 157,000)
     - The largest transform size below the limit, because every step of
       the size adds a pair with its twiddle multiplier (67,033 cells at 6)
   * - ``mrs_ingest``
     - ``NumLanes``
     - 16
     - 4
     - 46,886 (85,596)
     - The fewest lanes the pair engine takes. About 3,300 cells go per
       lane, and about 33,000 do not depend on the lane count
   * - ``mrs_angle``
     - ``LogMaxAzimuth``
     - 8
     - 4
     - 169,702 (242,849)
     - The power lines of both pipelines shrink to 16 bins, but the
       multipliers, context stores and tables do not depend on the size.
       At 8 points, the smallest size the unit takes, it has 166,582 cells
   * - ``mrs_angle_lane``
     - ``LogMaxAzimuth``
     - 8
     - 4
     - 62,869 (100,337)
     - The size of the unit that holds it. The issue stage, the context
       stores and the pick logic do not depend on the size, so 8 points
       saves only 647 cells

A reduced unit serves layout and the tests below only. It buffers less than the full one, so it
writes or reads at a lower rate, and a routed reduced build shows that the
unit's structure routes and meets timing at that size, not that the
full-size unit does. The reduced CFAR takes at most 16 training cells, the
reduced ingest ignores the lane-mask bits at and above ``NumLanes`` (in
``mrs_top`` the commit check refuses such a mask), and the reduced angle unit
takes azimuth transforms of at most 16 points. A smaller ``MaxWriteBursts``
would not shrink the cube writer, because its burst address RAM of 128 words
of 64 bits is a macro, and at 64 words or fewer it falls under the 4,096-bit
limit of ``mrs_ram_sp`` and is built from flops.

The ingest, the angle unit and the angle lane stay above the limit at every
size their parameters allow, so ``make pnr`` refuses them, and they are laid
out by submodule. ``NumLanes`` is the only parameter of ``mrs_ingest``, and 4
lanes is the fewest it takes. ``LogMaxAzimuth`` is the only parameter of
``mrs_angle`` and ``mrs_angle_lane``, and its smallest value, 3, leaves
166,582 and 62,222 cells. The reduced angle units therefore keep 16-point
azimuth, which runs more of the angle tests than 8 points. A layout of a
whole unit needs the hierarchical build of the stock flow, with the laid-out
submodules as macros, and no make target runs it. Every
submodule is below the limit when synthesized alone at 16-point azimuth and
4 lanes with ``make -C syn synth-only BLOCK=<module> SIZE=reduced``. The
counts below are figures of commit 158d9b3 and are not measured on the
delivered RTL either, except those of ``mrs_ingest_input`` and
``mrs_ingest_events``, which were measured on commit 7db1b95.
The own logic of ``mrs_angle`` is in ``mrs_angle_pass`` and
``mrs_angle_records``, which are laid out. The own logic of
``mrs_angle_lane`` outside its submodules (the context stores and the pool
RAM banks) is in no block of ``make pnr`` yet (Mersing-RSP, section Known
issues).

``mrs_ingest`` holds only the instances of its submodules and the wiring
between them. Its input register, which takes the front-end samples while the
ingest is enabled, is in ``mrs_ingest_input``. The ECC event queue, the
blanked-sample count of each chirp and the host event are in
``mrs_ingest_events``.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells, macros
   * - ``mrs_angle_tables``
     - 14,731
   * - ``mrs_angle_request``
     - 2,726
   * - ``mrs_angle_intake``
     - 25,983, 1
   * - ``mrs_angle_issue``
     - 17,535, 24
   * - ``mrs_angle_spectra``
     - 13,362
   * - ``mrs_angle_pick``
     - 3,355
   * - ``mrs_ingest_front``
     - 1,582
   * - ``mrs_ingest_blank``
     - 5,201
   * - ``mrs_ingest_lanes``
     - 19,623
   * - ``mrs_ingest_buffer``
     - 9,442, 16
   * - ``mrs_ingest_read``
     - 3,897
   * - ``mrs_ingest_jobs``
     - 2,553, 16
   * - ``mrs_ingest_input``
     - 447
   * - ``mrs_ingest_events``
     - 627

Tests at the reduced sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~

A reduced build is the same RTL with other parameters, so you run
``make reduced-tests`` to build the unit testbenches again at the reduced
sizes and run the tests that apply there. The sizes are read from
``syn/config.mk``, so the testbenches build what ``make pnr`` lays out. The
lists of tests are kept in the ``Makefile``, and after a change of a size
you must check that they still apply. Each testbench is built in its own
folder under ``build/reduced`` with the size as a ``-G`` parameter and shows
the built size on an output. The Doppler reader, ingest and angle tests are
told the size by the same make variable and fail when the build differs.
The FFT tests fail on a build other than 16 points, the CFAR tests refuse a
training window wider than the build takes and the angle tests a larger
azimuth transform. The ingest model stores only the lanes below the lane
count, as the reduced ingest does. The target runs one testbench at a time,
outside CI, and fails on a failed, missing or extra test and on a failed
build.

A test applies unless its stimulus or its check needs more than the reduced
build has. The submodules with reduced sizes are tested inside their units
(the lanes and spectra of ``mrs_angle``, and the input register, front end,
blanking and lane passes of ``mrs_ingest``).

``make lint`` checks the full sizes only. Verilator warns in the reduced
builds about indices one bit wider than the select they index. In the
16-cell CFAR, ``cut_index`` and ``enter_index`` of ``mrs_cfar_window`` have 6
bits for the 25 entries of its tag lines and stay below 25, because GUARD
above 8 is refused, and the rank index of ``mrs_cfar_chk`` has 7 bits for 33
entries. The 16-point and 8-point reorders of the FFT testbench warn alike in
``mrs_reorder_read``.

.. list-table::
   :header-rows: 1

   * - Block
     - Reduced parameters
     - Testbench and tests run
     - Tests that do not apply
     - Result
   * - ``mrs_fft``
     - ``LogMaxSize`` 4 (16 points), 576 descriptor entries as at full size
     - FFT and reorder testbench, group ``layout`` with the reorder of 16
       points and 32 entries: ``test_reduced_exact``,
       ``test_reduced_backpressure``, ``test_reduced_windows``,
       ``test_reduced_stall`` and ``test_eight_point_stream``. Group
       ``layout8`` with the reorder of 8 points and 16 entries:
       ``test_reduced8_exact``, ``test_reduced8_backpressure``,
       ``test_reduced8_windows`` and ``test_reduced8_stall``
     - Every test of the groups ``exact``, ``numeric`` and ``ring``, and
       ``test_back_to_back_mixed`` and ``test_range_with_queued_doppler`` of
       ``rate``. Each needs transforms of 32 to 4,096 points
     - All 9 pass (``make reduced-tests``)
   * - ``mrs_cfar``
     - ``MaxTrain`` 16
     - Detection chain testbench (``mrs_nci``, ``mrs_cfar``, ``mrs_peak``):
       ``test_random_cell_average``, ``test_point_targets_ordered_statistic``,
       ``test_guard_zero_range_only``, ``test_list_overflow``,
       ``test_peak_holds_cfar`` and
       ``test_range_window_over_short_columns_train_16``
     - ``test_windows_wider_than_cube``, ``test_ordered_statistic_ties_and_edges``,
       ``test_one_cell_per_cycle`` and ``test_range_window_over_short_columns``
       need TRAIN 32, and ``test_long_doppler_back_to_back`` needs a Doppler
       TRAIN of 20
     - All 6 pass (``make reduced-test-detect``, the detection chain job of
       ``make reduced-tests``)
   * - ``mrs_cube_writer``
     - ``PackerDepth`` 1
     - None. The cube writer has no unit testbench, and ``mrs_top`` has no
       parameter for its packer depth, so no test runs at the reduced size
     - Every test
     - Not tested
   * - ``mrs_doppler_reader``
     - ``MaxReadBursts`` 1
     - Doppler reader testbench: ``test_gather_sizes``,
       ``test_doppler_with_gathers``, ``test_stream_back_to_back``,
       ``test_abort`` and ``test_abort_latency``
     - ``test_gather_latency_hidden`` needs 32 read bursts in flight.
       ``test_buffer_full`` needs reads faster than the transforms take
       samples, and one burst at 100 to 300 cycles of latency is slower
     - 4 of 5 pass (``make reduced-tests``). ``test_gather_sizes`` fails on
       its check of at least two gathers in flight, because one outstanding
       burst lets the next gather start only after the last beat of the one
       before. Every burst, element and error of it matches
   * - ``mrs_ingest``, ``mrs_ingest_input``, ``mrs_ingest_front``,
       ``mrs_ingest_blank``, ``mrs_ingest_lanes``
     - ``NumLanes`` 4
     - Ingest testbench: ``test_short_chirp_counts``,
       ``test_two_ports_small_slots``, ``test_drop_cause_bits`` and
       ``test_repeated_tx_slot``
     - ``test_bursts_all_lanes``, ``test_disabled_is_unchanged`` and
       ``test_flush_into_next_frame`` need 16 lanes, and
       ``test_odd_lanes_minimum_size`` needs lanes 6, 13 and 15
     - All 4 pass (``make reduced-tests``)
   * - ``mrs_angle``, ``mrs_angle_lane``, ``mrs_angle_spectra``
     - ``LogMaxAzimuth`` 4 (16 points)
     - Angle testbench: ``test_rows_and_unused_channels``,
       ``test_single_row``, ``test_single_column``, ``test_zero_detections``,
       ``test_read_errors``, ``test_backpressure``,
       ``test_late_start_and_output_gaps``, ``test_abort_mid_pass``,
       ``test_pass_through``, ``test_no_populated_rows``,
       ``test_phase_step_off`` and ``test_throughput_small_array``
     - ``test_wide_grid_pool_limit`` needs a 256-point and
       ``test_throughput_large_array`` a 64-point azimuth transform
     - All 12 pass (``make reduced-tests``)

Gate-level reset
----------------

You run ``make gate BLOCK=<unit>`` after ``make synth`` or ``make pnr`` to
simulate a netlist of the unit in Icarus Verilog. The routed netlist is used
when the run has one (``6_final.v``, or the netlist of ``5_route.odb``, which
is then written into the build folder with OpenROAD), and the synthesized
netlist (``1_2_yosys.v`` or ``1_synth.v``) otherwise. The run prints which one
it took. You can read the results of another run with ``SYN_WORK=<folder>``,
which is only read, or name a netlist with ``GATE_NETLIST=<file>``.

The ASAP7 cell models of the platform, whose flops are UDPs that keep X, are
copied into the build folder at run time, and the macros use the models in
``syn/models``. Every flop output in the copies is delayed by 10 ps. In a
routed netlist the clock reaches the flops through buffers of zero delay, and
without the delay a flop on a short clock branch could change before a flop
on a long branch has sampled it.

Every flop starts at X, and every data input is held at zero. In each
checked phase every output must be free of X and Z, unless the block's table
below lists it. A block without a reset port goes through the same phases,
and its outputs are also checked at each falling edge of the first phase.

.. list-table::
   :header-rows: 1

   * - Phase
     - Length
     - Check
   * - ``rst_n`` unknown, clock running
     - 4 cycles
     - none, the number of unknown outputs is printed
   * - ``rst_n`` low, clock stopped
     - 4 clock periods
     - every output, once, so the known ones must come from the
       asynchronous reset alone
   * - ``rst_n`` low, clock running
     - 16 cycles
     - every output in the last cycle
   * - ``rst_n`` high
     - 256 cycles
     - every output at each falling clock edge

Outputs that may be unknown
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A listed output comes from a register, RAM or delay line that is not reset,
and its value is used only while its qualifier is active. The qualifier is an
output of the same block. It is a one-bit port, one bit of a packed port
written as ``port[bit]`` with bit 0 at the least significant bit of the
netlist port, or a port of several bits, which is inactive only when every
bit is at the inactive level. When a cell names two qualifiers joined by
"and", both must be inactive. At each check a listed output may hold X or Z
only while every qualifier is known and at its inactive level. A listed
output that holds X or Z while a qualifier is unknown or active fails the
run, as does an unknown output that is not listed. Outputs that are reset,
such as ``host_seq_profile`` and ``seq_ing_frame_slot``, are never listed.

The valid bit of ``fft_tag_t`` is its most significant bit, bit 21 of 22, and
it qualifies the data, the descriptor and the other tag fields of an FFT
sample port. Some qualifiers of several bits are counts or states, and at
zero they say that nothing is in use:

- ``seq_host_frames_live`` at zero means that no frame holds a descriptor
  slot, so no tag or job names a slot.
- ``jobs_front_state`` at zero means that both chirp-buffer halves are free
  (``HalfFree``), so no half descriptor is read.
- ``rows_populated`` and ``rows_count`` at zero mean that no array row is
  populated, so no azimuth transform reads a row rank or row number.

An output whose use is qualified only by an input of its block has no
qualifier at its port, so it is never listed and must be known from the
reset on. Read data returned a fixed number of cycles after a request that
the block receives is the usual case. Each output of this kind is driven by a
reset register, or it is gated to 0 by a reset flag that the first write of
its register or ring slot sets, as the table below gives. It reads 0 until
that first write, and at every time its consumer reads it the data is the
same as from an unreset register. Neither way adds a pipeline stage.

.. list-table::
   :header-rows: 1

   * - Block
     - Output
     - Known after reset by
   * - ``mrs_host``
     - ``host_ing_window_coef``, ``host_dr_window_coef``,
       ``host_ang_calibration``, ``host_ang_array_map``
     - reset read data registers
   * - ``mrs_nci``
     - ``nci_cfar_read_value``
     - reset read data register
   * - ``mrs_ingest_lanes``
     - ``lanes_blank_diff``
     - gate, open from the first sample written
   * - ``mrs_ingest_blank``
     - ``blank_lanes_value``, ``blank_lanes_level``
     - gate, open while the ring slot being read has been written
   * - ``mrs_angle_issue``
     - ``context_pool_base``
     - reset pool base registers

The gates sit on the wide sample words (544 flops behind
``lanes_blank_diff`` and 2,368 ring flops at 16 lanes), where a reset on
every flop would add as many loads to the reset net. The read data and pool
base registers are reset.

``make gate`` reads the tables of this section. Each ``list-table`` titled
with a block name in double backquotes is that block's table, with the
columns Output, Qualifier and Inactive level. A block with nothing listed has
the single row none. The run fails before it simulates when the block has no
table, when a line or cell of the table cannot be parsed, or when the table
names a port that is not an output of the netlist or a bit beyond the width
of its port. It prints every listed output with its qualifiers, and at the
end the number of checks in which the output was unknown.

.. list-table:: ``mrs_fft``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``fft_ro_data``
     - ``fft_ro_tag[21]``
     - low
   * - ``fft_ro_tag``
     - ``fft_ro_tag[21]``
     - low
   * - ``fft_ro_desc``
     - ``fft_ro_tag[21]``
     - low

.. list-table:: ``mrs_reorder``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ro_sink_sample``
     - ``ro_sink_valid``
     - low
   * - ``ro_sink_tag``
     - ``ro_sink_valid``
     - low

.. list-table:: ``mrs_ingest``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ing_host_window_bank``
     - ``ing_host_window_valid``
     - low
   * - ``ing_host_window_index``
     - ``ing_host_window_valid``
     - low
   * - ``ing_seq_job``
     - ``ing_seq_job_valid``
     - low
   * - ``ing_seq_data0``
     - ``ing_seq_data0_valid``
     - low
   * - ``ing_seq_data1``
     - ``ing_seq_data1_valid``
     - low

.. list-table:: ``mrs_host``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``apb_prdata``
     - ``apb_pready``
     - low

.. list-table:: ``mrs_sequencer``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``seq_frames``
     - ``seq_host_frames_live``
     - low
   * - ``seq_frame_numbers``
     - ``seq_host_frames_live``
     - low
   * - ``seq_fft0_data``
     - ``seq_fft0_tag[21]``
     - low
   * - ``seq_fft0_desc``
     - ``seq_fft0_tag[21]``
     - low
   * - ``seq_fft1_data``
     - ``seq_fft1_tag[21]``
     - low
   * - ``seq_fft1_desc``
     - ``seq_fft1_tag[21]``
     - low
   * - ``seq_dr_open_frame``
     - ``seq_dr_open``
     - low
   * - ``seq_cw_header``
     - ``seq_cw_header_valid``
     - low
   * - ``seq_cw_header_frame``
     - ``seq_cw_header_valid``
     - low

.. list-table:: ``mrs_doppler_reader``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``dr_seq0_data``
     - ``dr_seq0_valid``
     - low
   * - ``dr_seq0_first``
     - ``dr_seq0_valid``
     - low
   * - ``dr_seq0_last``
     - ``dr_seq0_valid``
     - low
   * - ``dr_seq0_desc``
     - ``dr_seq0_valid``
     - low
   * - ``dr_seq1_data``
     - ``dr_seq1_valid``
     - low
   * - ``dr_seq1_first``
     - ``dr_seq1_valid``
     - low
   * - ``dr_seq1_last``
     - ``dr_seq1_valid``
     - low
   * - ``dr_seq1_desc``
     - ``dr_seq1_valid``
     - low
   * - ``dr_ang_gather``
     - ``dr_ang_gather_valid``
     - low
   * - ``dr_host_window_bank``
     - ``dr_host_window_valid``
     - low

.. list-table:: ``mrs_cube_writer``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - none
     -
     -

.. list-table:: ``mrs_nci``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - none
     -
     -

.. list-table:: ``mrs_cfar``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``cfar_pk_cell``
     - ``cfar_pk_valid``
     - low

.. list-table:: ``mrs_peak``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``pk_ang_record``
     - ``pk_ang_valid``
     - low

.. list-table:: ``mrs_angle``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ang_dr_gather``
     - ``ang_dr_gather_valid``
     - low
   * - ``ang_host_table_bank``
     - ``ang_host_table_valid``
     - low
   * - ``ang_seq0_data``
     - ``ang_seq0_valid``
     - low
   * - ``ang_seq0_first``
     - ``ang_seq0_valid``
     - low
   * - ``ang_seq0_last``
     - ``ang_seq0_valid``
     - low
   * - ``ang_seq0_desc``
     - ``ang_seq0_valid``
     - low
   * - ``ang_seq1_data``
     - ``ang_seq1_valid``
     - low
   * - ``ang_seq1_first``
     - ``ang_seq1_valid``
     - low
   * - ``ang_seq1_last``
     - ``ang_seq1_valid``
     - low
   * - ``ang_seq1_desc``
     - ``ang_seq1_valid``
     - low
   * - ``ang_cw_record``
     - ``ang_cw_valid``
     - low
   * - ``ang_cw_frame``
     - ``ang_cw_valid``
     - low

The reset synchronizer is run with ``rst_n_in`` as its reset, and its output
``rst_n_out``, which the asynchronous reset clears, must be known in every
checked phase. The reorder output router ``mrs_sink_route`` has no clock, no
reset and no flop, latch, clock gate or macro. ``make gate`` runs it on a
time base of the clock period that drives no port, through the same phases
with every input at zero, and checks every output at each falling edge of
the time base from the first phase on. The run shows that every output is
driven by the inputs alone, and it fails if the netlist holds a state-holding
cell. The clock and reset of a run are the ports named by ``GATE_CLOCK`` and
``GATE_RESET`` (``clk`` and ``rst_n``, or ``none``), and ``syn/Makefile``
sets them for these two blocks.

.. list-table:: ``mrs_reset_sync``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - none
     -
     -

.. list-table:: ``mrs_sink_route``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - none
     -
     -

The submodules laid out on their own are checked at the size that
``make pnr`` lays out (``SIZE=reduced``), which changes port widths but not
port names.

.. list-table:: ``mrs_ingest_front``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - none
     -
     -

.. list-table:: ``mrs_ingest_blank``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ing_host_window_bank``
     - ``ing_host_window_valid``
     - low
   * - ``ing_host_window_index``
     - ``ing_host_window_valid``
     - low
   * - ``blank_lanes_half``
     - ``blank_lanes_start``
     - low
   * - ``blank_lanes_slot``
     - ``blank_lanes_start``
     - low
   * - ``blank_lanes_index``
     - ``blank_lanes_start``
     - low
   * - ``blank_lanes_log_size``
     - ``blank_lanes_start``
     - low
   * - ``blank_lanes_lane_count``
     - ``blank_lanes_start``
     - low
   * - ``blank_lanes_frame``
     - ``blank_lanes_start``
     - low
   * - ``blank_lanes_window_enable``
     - ``blank_lanes_start``
     - low

.. list-table:: ``mrs_ingest_lanes``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``lanes_buffer_half``
     - ``lanes_buffer_write``
     - low
   * - ``lanes_buffer_second``
     - ``lanes_buffer_write``
     - low
   * - ``lanes_buffer_bank``
     - ``lanes_buffer_write``
     - low
   * - ``lanes_buffer_row``
     - ``lanes_buffer_write``
     - low
   * - ``lanes_buffer_code``
     - ``lanes_buffer_write``
     - low

.. list-table:: ``mrs_ingest_read``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ing_seq_data``
     - ``ing_seq_data_valid``
     - low
   * - ``read_buffer_half``
     - ``read_buffer_request``
     - low
   * - ``read_buffer_bank``
     - ``read_buffer_request``
     - low
   * - ``read_buffer_row``
     - ``read_buffer_request``
     - low
   * - ``read_buffer_tag``
     - ``read_buffer_request``
     - low
   * - ``read_buffer_first``
     - ``read_buffer_request``
     - low
   * - ``read_jobs_done_half``
     - ``read_jobs_done``
     - low
   * - ``read_events_half``
     - ``read_events_single`` and ``read_events_double``
     - low

.. list-table:: ``mrs_ingest_jobs``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``jobs_read_frame``
     - ``jobs_front_state``
     - low
   * - ``jobs_read_log_size``
     - ``jobs_front_state``
     - low
   * - ``ing_seq_job``
     - ``ing_seq_job_valid``
     - low

.. list-table:: ``mrs_ingest_buffer``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``buffer_read_code``
     - ``buffer_read_valid``
     - low
   * - ``buffer_read_tag``
     - ``buffer_read_valid``
     - low

.. list-table:: ``mrs_ingest_input``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``fe_i_s1``
     - ``fe_valid_s1``
     - low
   * - ``fe_q_s1``
     - ``fe_valid_s1``
     - low

.. list-table:: ``mrs_ingest_events``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - none
     -
     -

.. list-table:: ``mrs_angle_pass``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``pass_frame``
     - ``pass_active``
     - low
   * - ``pass_log_loops``
     - ``pass_active``
     - low
   * - ``pass_log_folded``
     - ``pass_active``
     - low
   * - ``pass_channels``
     - ``pass_active``
     - low
   * - ``pass_virtual_channels``
     - ``pass_active``
     - low
   * - ``pass_rx_count``
     - ``pass_active``
     - low
   * - ``pass_bin_start``
     - ``pass_active``
     - low
   * - ``pass_cube_base``
     - ``pass_active``
     - low
   * - ``pass_phase_step``
     - ``pass_active``
     - low
   * - ``pass_log_azimuth``
     - ``pass_active``
     - low
   * - ``pass_log_elevation``
     - ``pass_active``
     - low
   * - ``pass_azimuth_fft_shift``
     - ``pass_active``
     - low
   * - ``pass_elevation_fft_shift``
     - ``pass_active``
     - low
   * - ``pass_azimuth_out_shift``
     - ``pass_active``
     - low
   * - ``pass_elevation_out_shift``
     - ``pass_active``
     - low
   * - ``pass_calibration_bank``
     - ``pass_active``
     - low
   * - ``pass_array_map_bank``
     - ``pass_active``
     - low
   * - ``pass_band_mask``
     - ``pass_active``
     - low
   * - ``pass_last_transmitter``
     - ``pass_active``
     - low
   * - ``pass_bands``
     - ``pass_active``
     - low

.. list-table:: ``mrs_angle_records``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ang_cw_record``
     - ``ang_cw_valid``
     - low
   * - ``ang_cw_frame``
     - ``ang_cw_valid``
     - low

.. list-table:: ``mrs_angle_tables``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``calibration_channel``
     - ``calibration_write``
     - low
   * - ``grid_addr``
     - ``grid_write``
     - low
   * - ``grid_data``
     - ``grid_write``
     - low
   * - ``rows_rank``
     - ``rows_populated``
     - low
   * - ``rows_number``
     - ``rows_count``
     - low

.. list-table:: ``mrs_angle_request``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``ang_dr_gather``
     - ``ang_dr_gather_valid``
     - low
   * - ``out_delta_tag``
     - ``out_delta_write``
     - low
   * - ``out_delta``
     - ``out_delta_write``
     - low

.. list-table:: ``mrs_angle_intake``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``out_tag``
     - ``out_valid``
     - low
   * - ``out_channel``
     - ``out_valid``
     - low
   * - ``out_sample``
     - ``out_valid``
     - low
   * - ``out_error``
     - ``out_valid``
     - low
   * - ``out_last``
     - ``out_valid``
     - low

.. list-table:: ``mrs_angle_issue``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``pool_read_addr``
     - ``pool_read``
     - low
   * - ``ang_seq_data``
     - ``ang_seq_valid``
     - low
   * - ``ang_seq_first``
     - ``ang_seq_valid``
     - low
   * - ``ang_seq_last``
     - ``ang_seq_valid``
     - low
   * - ``ang_seq_desc``
     - ``ang_seq_valid``
     - low

.. list-table:: ``mrs_angle_spectra``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``pool_write_addr``
     - ``pool_write``
     - low
   * - ``pool_write_data``
     - ``pool_write``
     - low
   * - ``pick_context``
     - ``pick_valid``
     - low
   * - ``pick_first_bin``
     - ``pick_valid``
     - low
   * - ``pick_second_bin``
     - ``pick_valid``
     - low
   * - ``elevation_context``
     - ``elevation_valid``
     - low
   * - ``elevation_second``
     - ``elevation_valid``
     - low
   * - ``elevation_bin``
     - ``elevation_valid``
     - low
   * - ``elevation_power``
     - ``elevation_valid``
     - low

.. list-table:: ``mrs_angle_pick``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``out_context``
     - ``out_valid``
     - low
   * - ``out_first_bin``
     - ``out_valid``
     - low
   * - ``out_second_bin``
     - ``out_valid``
     - low

The FFT stages laid out on their own are checked with the parameters of the
4,096-point pipeline's entry stage. The butterfly's sample and tag outputs,
``valid`` included, come from its RAM delay line, which has no reset by
design. Its qualifier ``out_tag[21]`` is therefore unknown after reset, and
the butterfly fails the check on its own. The reset of the pipeline is
checked on ``mrs_fft``, whose output stage gates ``valid`` by a fill count
and resets its tag register. The multiplier resets the side register that
carries the tag, so ``out_side[21]`` is the valid bit of a known tag and
qualifies the product and its overflow flag.

.. list-table:: ``mrs_fft_bf``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``out_re``
     - ``out_tag[21]``
     - low
   * - ``out_im``
     - ``out_tag[21]``
     - low
   * - ``out_tag``
     - ``out_tag[21]``
     - low

.. list-table:: ``mrs_fft_cmul``
   :header-rows: 1

   * - Output
     - Qualifier
     - Inactive level
   * - ``out_data``
     - ``out_side[21]``
     - low
   * - ``out_overflow``
     - ``out_side[21]``
     - low

The result of every unit, with the netlist it was run on, is in the
Gate-level reset table of the Measured results chapter. The reset check holds
the data inputs at zero, so it does not show the race that the flop delay
removes. Two deliberate test bugs in copies of the sequencer netlist, which
are not kept, were caught at commit 9cc58f0: a ``seq_dr_abort`` flop that has
lost its reset fails in the phase with the clock stopped, and one that loads X
fails in the first cycle after reset.

Top-level test on a netlist
---------------------------

You run ``make gate-top`` to synthesize ``mrs_top`` at reduced sizes with the
same ORFS configuration at one thread, and then to run the 256-point range
acceptance frame (``test_range_accept``, with AXI backpressure, 1 us read
latency and injected write errors) on its netlist in Verilator. The
testbench is the RTL one without the checkers and the pipeline load
monitor, whose unit ports a flat netlist does not have, and every kept bin is
compared bit-exact with the model as in RTL simulation. The reduced sizes are
set by ``GATE_TOP_PARAMS``, a list of top-level parameters and values. It is
handed to slang, and as ``-G`` options to the testbench, whose parameters
have the same names.

The netlist is not built with the ASAP7 Verilog cell models, whose flops are
UDPs and which Verilator builds slowly. Instead ``make gate-top-flatten``,
which ``make gate-top-test`` runs first, replaces every cell by the function
of its liberty file. Yosys reads the TT liberty
files of the five RVT libraries (``read_liberty -ignore_miss_func``), which
turns each cell into gates and each flip-flop into a Yosys flop primitive,
then flattens the netlist and writes it as plain assignments and
``always`` blocks into ``build/gate_top/flat/mrs_top.v``. The macros stay
instances of the models in ``syn/models``. The script is
``syn/flatten_cells.tcl``, and it fails when the netlist names a cell that
no liberty file defines. A flat copy newer than its netlist is reused. The
model is compiled without C++ optimization (``-O0``), and ``GATE_TOP_THREADS``
(default 2) sets the jobs of the C++ build. You can give another netlist
with ``GATE_TOP_NETLIST=<file>``, which is only read, for example to run the
test with ``make -C syn gate-top-test`` on the netlist of an earlier
synthesis.

No make target compares a flat copy with its netlist. At commit 6826423
Icarus Verilog ran the synthesized ``mrs_reorder`` netlist (23,065 cells, 16
of them macros) with the ASAP7 models and its flat copy side by side for
3,000 cycles of random inputs after reset, and every output bit that was
known with the ASAP7 models (180,125 bits) was equal in the flat copy. The
same comparison reported 2,013 wrong bits on a flat copy of the
``mrs_ingest_jobs`` netlist whose ``ing_seq_job_valid`` output had lost its
inverter (a deliberate test bug). Verilator builds the ``mrs_reorder``
netlist on its own in 79 s flattened and in 575 s with the ASAP7 models,
both at two jobs with the default C++ optimization.

Three parameters of ``mrs_top`` reduce it, and their defaults give the full
size.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - ``make gate-top``
     - Effect
   * - ``FftLogMaxSize``
     - 12
     - 8
     - largest transform of both pipelines, and both reorder buffers sized
       to match
   * - ``AngleLogMaxAzimuth``
     - 8
     - 3
     - largest azimuth transform of the angle unit
   * - ``IngestNumLanes``
     - 16
     - 4
     - lanes of the ingest, and of ``fe_i`` and ``fe_q``

The test needs 256-point transforms and four receivers, and it runs no angle
pass. The ingest and the angle unit are therefore built at the smallest sizes
they take. The chirp buffer and the 32 contexts of the angle unit have no size
parameter, so they stay at full size. The synthesis maps with the flow's area
script (``ABC_AREA=1``), because the netlist is only simulated and ABC
runs for more than 51 minutes with the default speed script.

A player record always holds 16 lanes. A testbench built with fewer lanes
drives the low lanes of each record and gives its lane count on the output
``lane_count``. The accept test reads it, and at fewer than 16 lanes it moves
its receivers from lanes 4, 5, 10 and 11 to lanes 0 to 3. The model then
stores only the lanes below the lane count, as the reduced ingest does. At
16 lanes nothing changes. In a netlist build only the testbench signals are
public (``dv/tb/top/netlist.vlt``). The ``--public-flat-rw`` option that
cocotb adds would keep every net of the netlist, so it is switched off.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
   * - ``accept`` on the RTL of commit cbbe5ac at the ``make gate-top``
       sizes
     - passed, 2 frames bit-exact
     - 399 s, 187 s of it in the test
   * - ``accept`` on the full-size RTL of commit cbbe5ac
     - passed, 2 frames bit-exact
     - 538 s, 264 s of it in the test
   * - Synthesis (``make -C syn gate-top-synth``)
     - 628,324 cells and 621 macros
     - 1,391 s
   * - Flattening (``make -C syn gate-top-flatten``)
     - 1,496,501 gates and macros, 6,708 MB peak
     - 308 s
   * - Verilator build of the flat netlist and ``accept`` on it, 3 build
       threads
     - passed, 2 frames bit-exact (49,152 and 79,872 words), 8.0 GB peak
     - 2,883 s, 2,077 s of it in the test

The RTL runs were made with ``make -f dv/tb/top/Makefile accept
FFT_LOG_MAX_SIZE=8 ANGLE_LOG_MAX_AZIMUTH=3 INGEST_NUM_LANES=4``, which sizes
both the build and the test's model, and without the three sizes.

The netlist keeps about 70 % of the 895,555 cells of the full-size one
(``make synth BLOCK=mrs_top``). The flip-flops of the reduced netlist of commit
cbbe5ac show where the cells are: the angle unit holds 23,349 of the 95,439,
each FFT 12,618, the cube writer 9,108 and the Doppler reader 8,544. The
test needs the 256-point FFTs, and the angle unit's contexts, the chirp
buffer and the remaining units have no size parameter. A Verilator build of
the netlist with the ASAP7 cell models, whose flops are UDPs, is still in
translation after 56 minutes at one thread and 6.3 GB, without a C++ file
written, so the test takes the flat netlist instead.

The full-size netlist (about 900,000 cells) cannot be simulated on an
8-core, 24 GB machine in a working day, for the following reasons:

- Icarus runs the 33,260-cell host netlist of commit 94aeb42 at about 19
  cycles per second of CPU time, so the two frames of the test, about
  267,000 cycles, would need days at full size.
- Verilator builds that host netlist with the cell models in 713 s at two
  jobs, about 90 s of it to translate and the rest to compile the C++. At
  the same rate per cell a full-size build would take about 5 hours.

Known limits
------------

The frame-start decision of the sequencer is a long combinational path. The
Doppler start feeds the choice of the waiting frame, which feeds the load
enables of the descriptor slots. The present sequencer meets timing after
synthesis with +1,012.4 ps of setup slack at the slow corner, but its routed
figures (+698.2 ps of WC setup slack) come from the RTL of commit f48223c, so
this path has no routed timing.

The routed sequencer holds only +4.3 ps of hold slack at WC and +8.0 ps at
BC, because its run repaired hold to 0 ps and not to the 20 ps margin of the
floorplan and routing settings.

The angle unit is the largest unit, at 243,031 cells after synthesis against
157,467 for one FFT pipeline. Its 32 detection contexts per pipeline, its
elevation buffers and its power lines are flop arrays, and its grid map is
held once per pipeline.

The detection map holds 20-bit words (the 16-bit value and the 4-bit DDM
rotation) in 32-bit macros, so 12 of every 32 macro bits are unused. The DDM
totals buffers of the NCI hold 36-bit totals in 256x32 macros, two macros
wide, so 28 of every 64 of their macro bits are unused.

Some logic is repeated where one shared module could serve, for example the
element counters of the cube writer's tiles and beats and the first-found
loops over frame slots in the sequencer.

Design choices
--------------

Each row gives an alternative that the design does not take, the choice it
takes instead and the reason.

.. list-table::
   :header-rows: 1

   * - Alternative
     - Design
     - Reason
   * - Reorder ring space reserved when a transform is issued
     - Ring entries taken at the FFT output and freed as read
     - Reserving at issue also covers the FFT latency and idles a pipeline
       for about 4,100 cycles per 4,096-point transform
   * - Reorder halves as two banks with a skew
     - Two banks interleaved by row, written two samples per write slot and
       read two per read slot
     - Single-port banks then never see the write and read streams collide,
       for every size and region base
   * - Two range cube bases
     - Three bases, one per descriptor slot, and a waiting frame gives way
       at a frame-start that finds no free slot
     - With two bases a 4,096-point frame followed by a short frame is
       always aborted, and with one base per slot no frame ever needs the
       cube of another
   * - Commit bit kept while shadows are rewritten
     - Any shadow write clears the commit
     - Otherwise a frame-start can take a half-written set
   * - Busy banks are those of live descriptors
     - Also the banks of the kept profile and of a pending commit
     - Otherwise a kept profile can read a table while the host rewrites it
   * - Chirp group G computed from the buffer size
     - G written by the host, a divisor of T x L, checked at commit
     - A computed G can leave a short last group, which leaves the next
       frame without a free half
   * - Chirp with more than N valids dropped
     - Chirp ends at its Nth valid, extra valids counted
     - At G = 1 the half has closed and its transforms started before the
       extra valid arrives
   * - Peak grouping reads three map banks per cycle
     - Peak grouping takes the cells from the CFAR stream and keeps the
       previous column in its own ring
     - The CFAR reads ahead into the next Doppler column, so at small K its
       reads and the neighbour reads would fall into one map bank
   * - Detections in column order (k, then d)
     - Detections in the order of the CFAR range pass (d, then k)
     - The range pass walks each Doppler column along k, and the list follows
       it without a sort
   * - Default schedule with late shifts
     - No shift in any stage
     - Under the noise of the numeric targets no shift is needed, and every
       shift costs SQNR at 512 points
