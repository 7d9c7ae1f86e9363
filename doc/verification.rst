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
     - FFT testbench
     - running
   * - Back-to-back sizes (4,096 then 16, 16, 16 and 256 then 8, 8), at most
       8 idle cycles, no hold, busy cycles within 5 %
     - FFT testbench
     - running
   * - Stream of 8-point transforms at full rate
     - FFT testbench
     - running
   * - 4,096-point range transforms with Doppler transforms queued, no idle
       input cycle
     - FFT testbench
     - running
   * - SQNR at 512 and 4,096 points and mean rounding error over 100,000
       outputs under the default schedule
     - FFT testbench
     - running
   * - All-ones 4,096-point input under an aggressive schedule saturates and
       flags, never wraps
     - FFT testbench
     - running
   * - Size and schedule change on the cycle a transform ends
     - FFT testbench
     - running
   * - Range-bin window straddling the reorder halves, at the first and at
       the last bin
     - FFT testbench
     - running
   * - Backpressure mid-transform, drain with no further input, reset in
       mid-traffic, ECC injection
     - FFT testbench
     - running
   * - Range frame 4 RX, 3 TX, 16 loops at 256 and 4,096 points, AXI
       backpressure and write errors, bit-exact cube
     - top-level testbench
     - not built
   * - Short last group, frame gap zero, 60 % load (R = 12, N = 256, T = 3,
       L = 32)
     - top-level testbench
     - not built
   * - Long frame followed by short frames at 40 Msps with no gaps, every
       frame completes
     - top-level testbench
     - not built
   * - Dropped chirp in a frame that reuses a cube with an old target, no
       false detection, header marked
     - top-level testbench
     - not built
   * - Extra valids at G = 1, a short last chirp, frame-start before T x L
       chirps, ``END_FRAME``
     - top-level testbench
     - not built
   * - Shadow writes racing frame-start after a commit, table writes to the
       bank of the kept profile
     - top-level testbench
     - not built
   * - Full frame to the detection list, 200 random scenes
     - top-level testbench, own make target
     - not built
   * - Mode changes between frames under traffic
     - top-level testbench
     - not built
   * - CFAR window at a cube edge, AXI error while chirps keep coming
     - top-level testbench
     - not built
   * - Reset of the block in mid-traffic, APB access in the first cycle
       after reset
     - top-level testbench
     - not built

Mutation testing
----------------

The mutation table (``dv/mutants/mutants.tsv``) holds deliberate test bugs:
one-line faults drawn from the RTL with ``shuf`` and a fixed list of operators,
each applied to a copy of the repository and run against the test named in
its row. A fault is killed when that test fails, including by its cycle
watchdog. A build error or a wall-clock time-out is not a kill. A unit's rows
join ``make mutants`` when its own tests pass.
