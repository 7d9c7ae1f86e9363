Verification
============

The block is verified with cocotb 2.1 on Verilator against one bit-exact,
transaction-level Python model (``dv/model/mrs_model``), written from this
specification. NumPy float64 FFTs bound the model's error independently.
Every simulation builds with assertions on and starts from a random initial
state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``). Every test has a cycle watchdog and compares
every output sample and tag field with the model.

Three invariants carry correctness:

* every accepted sample leaves the pipelines exactly once with its tag,
* a chirp-buffer half is never written while it is being read,
* a range job is served within its bound.

The first is asserted by the FFT and reorder checkers, which count the samples
of every transform in and out and check the order of first and last. The other
two belong to the ingest and the sequencer and are written with them.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each shipped build, with the checkers
   * - ``make elab``
     - Yosys ``read_slang`` of each shipped build, failing on a latch, a
       combinational loop, an undriven or a multiply driven net
   * - ``make test``
     - model self-tests, unit tests of the common modules, FFT and reorder
       testbench
   * - ``make mutants``
     - the planted faults of the mutation table for the units whose tests pass

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Where
     - State
   * - Bit-exact FFT and reorder at every size from 8 to 4,096, random data,
       schedules and descriptors, with and without backpressure
     - ``test_fft_exact``
     - passing
   * - Back-to-back sizes (4,096 then 16, 16, 16 and 256 then 8, 8), at most
       8 idle cycles, no hold, busy cycles within 5 %
     - ``test_fft_rate``
     - passing
   * - Stream of 8-point transforms at full rate
     - ``test_fft_rate``
     - passing
   * - 4,096-point range transforms with Doppler transforms queued, no idle
       input cycle
     - ``test_fft_rate``
     - passing
   * - SQNR at 512 and 4,096 points and mean rounding error over 100,000
       outputs under the default schedule and with late shifts
     - ``test_fft_numeric``
     - passing
   * - All-ones 4,096-point input under an aggressive schedule saturates and
       flags, never wraps
     - ``test_fft_numeric``
     - passing
   * - Size and schedule change on the cycle a transform ends
     - ``test_fft_exact``
     - passing
   * - Range-bin window straddling the reorder halves and the ring end, at
       the first and at the last bin
     - ``test_fft_ring``
     - passing
   * - Backpressure mid-transform, drain with no further input, reset in
       mid-traffic, ECC injection
     - ``test_fft_ring``
     - passing
   * - Range frame 4 RX, 3 TX, 16 loops at 256 points, AXI backpressure,
       1 us latency and write errors, bit-exact cube
     - ``test_range_accept``
     - passing
   * - The same at 4,096 points
     - ``test_range_accept4k``, ``make acceptance``
     - passing, outside CI
   * - Last chirp followed by no input, the frame completes
     - ``test_range_frame_end``
     - passing
   * - Drops: no free half, short chirp, extra valids, bad TX slot, valids
       closer than 8 cycles, missing positions
     - ``test_range_drops``, ``test_range_no_buffer``
     - passing
   * - Registers, reset values, PSLVERR, commit rules, refused set
     - ``test_range_regs``
     - passing
   * - Reset of the block in mid-traffic, APB access in the first cycle
       after reset
     - ``test_range_reset``
     - passing
   * - Short last group at 60 % load, back-to-back frames
     - ``test_review_cases``
     - passing
   * - Extra valids at G = 1, short last chirp, frame-start before T x L
       chirps, ``END_FRAME``, ignored chirp-starts
     - ``test_review_cases``
     - passing
   * - Shadow writes and commits meeting frame-start, table writes to the
       bank of the kept profile
     - ``test_review_cases``
     - passing
   * - Mode changes between range-only frames under traffic
     - ``test_mode_change``
     - passing
   * - NCI, CFAR and peak grouping chained, both CFAR modes, windows at the
       cube edges
     - ``test_detect``
     - passing
   * - Long frame followed by short frames at 40 Msps with no gaps, every
       frame completes
     - top-level testbench
     - not built
   * - Full frame bit-exact: range cube, range-Doppler cube, list and
       header, 1 us read latency, long AW and W backpressure at the end
     - ``test_frame_exact``
     - passing
   * - Point-target scenes, targets at 18 dB or more found within one bin
     - ``test_frame_scenes``
     - passing
   * - Dropped chirp in a frame that reuses a cube with an old target, no
       false detection, header marked
     - ``test_frame_drops``
     - passing
   * - Full frame to the detection list, 200 random scenes
     - ``test_frame_scenes_long``, ``make acceptance``
     - passing, outside CI
   * - Range load at 85 % for R = 16, 15 and 13 with Doppler and angle jobs
       queued
     - top-level testbench
     - not built
   * - CFAR window at the cube edges in a full frame, both modes
     - ``test_frame_edges``
     - passing
   * - AXI read error while chirps keep coming
     - ``test_frame_read_error``
     - passing
   * - Abort in mid Doppler pass, the next frames exact; both pipelines
       ending a Doppler block together, Doppler input within 10 % of ideal
     - ``test_frame_abort``
     - passing

Point-target scenes
-------------------

A scene holds point targets of amplitude A per channel in complex Gaussian
noise of variance sigma\ :sup:`2` per part, generated with NumPy. The SNR of a
target is N x L x A\ :sup:`2` / (2 sigma\ :sup:`2`), its power against the
noise power in one range-Doppler cell of one channel, so the non-coherent
integration over the channels adds margin on top. A target counts as found
when a record lies within one bin of it in range and in Doppler. The scene
tests print every miss.

Mutation testing
----------------

The mutation table (``dv/mutants/mutants.tsv``) holds deliberate test bugs:
one-line faults drawn from the RTL with ``shuf`` and a fixed list of operators,
each applied to a copy of the repository and run against the test named in
its row. A fault is killed when that test fails, including by its cycle
watchdog. A build error or a wall-clock time-out is not a kill. A unit's rows
join ``make mutants`` when its own tests pass.
