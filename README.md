# Mersing-RSP

Mersing-RSP is an imaging-radar signal processor IP in SystemVerilog. It takes
FMCW chirp samples from 16 receive lanes, runs range, Doppler and angle
transforms on two shared, run-time-sized radix-2^2 single-delay-feedback FFT
pipelines at 400 MHz, and writes a radar cube and a per-frame detection list to
memory over a 256-bit AXI4 master, under APB4 control.

```
front end -> ingest -> chirp buffer --+                          +-> cube writer -> AXI AW/W/B
                                      |                          |
AXI R -> Doppler reader --------------+-> FFT 0 -> reorder 0 ----+-> NCI -> map -> CFAR -> peaks
                                      |                          |                           |
AXI R -> angle gather ----------------+-> FFT 1 -> reorder 1 ----+-> angle <---- detections -+
sequencer: frame descriptors, job queues, scheduling     host port: APB4, shadows, counters, IRQ
```

## Features

- One 400 MHz clock on ASAP7, 16 receive lanes of 16-bit I and Q at up to
  40 Msps each with valid, frame-start, chirp-start and TX-slot inputs,
  12 TX slots and 192 virtual channels.
- Per-lane DC removal from the previous chirp's mean, interference blanking
  above a run-time threshold with a tapered ramp, and a symmetric range window
  of up to 4,096 points with 18-bit coefficients, two lanes per cycle.
- Ping-pong chirp buffer of two 16,384-sample halves (16 RX x 1,024 or
  4 RX x 4,096) with SECDED. Every dropped chirp is counted and flagged with
  every cause that applies.
- Two FFT pipelines of 8 to 4,096 points with a trailing radix-2 stage for odd
  sizes, size chosen per transform, every size with the same latency, so
  transforms of any sizes follow back to back without a flush.
- 24-bit complex datapath, 18-bit twiddles from quarter-wave tables, complex
  multipliers of three pipeline stages after a one-cycle twiddle read,
  per-stage shifts of 0 to 2 bits with round-half-even and saturation, and a
  sticky overflow flag per transform.
- Reorder ring of 8,192 entries per pipeline to natural order, with a run-time
  range-bin window, 16-bit output scaling, SECDED and a tag on every output
  (job, channel, index, size, total shift, overflow).
- Range processing at every pipeline size, 8 to 4,096 points, with any
  multiple of 8 kept bins. Range cube in 64-byte tiles, aligned for the
  write bursts and the corner-turn reads, range-Doppler cube and a detection list of up to 4,096
  records per frame, with up to 128 write and 32 read bursts of 16 beats
  outstanding.
- Doppler transforms of 16 to 512 loops with a banked Doppler window and zeros
  for missing chirps, non-coherent integration into a Q8.8 log2 map, CFAR in
  cell-averaging and ordered-statistic (rank-insertion window) modes chosen per
  frame with up to 32 training and 8 guard cells per side, cyclic in Doppler
  with no cell counted twice and truncated at the range edges, one cell per cycle, and 3x3 peak grouping.
- Angle pass per detection with gathers of the 192 virtual channels, TDM-MIMO
  Doppler phase compensation, per-channel complex calibration, a run-time
  virtual-array map, zero-filled azimuth transforms of up to 256 points per
  array row and elevation transforms of up to 32 points for the two strongest
  azimuth peaks, all on the shared pipelines.
- Doppler-division MIMO frames chosen per frame: all T transmitters send
  every chirp with their own phase ramp of 1 of M = 2 to 16 sub-bands, the
  NCI folds each range bin's Doppler totals into L / M bins and resolves
  the band rotation from the empty bands at one sample per cycle, and CFAR,
  peak grouping and the angle gathers work on the folded map with the
  resolved Doppler bin over the whole chirp rate. TDM and DDM frames follow
  each other under traffic.
- Per-frame job descriptors and a scheduler in which range transforms have
  hard priority. A ready range job waits at most one 4,096-point transform plus
  the input path.
- Range processing never loses a frame to a post-processing backlog. Each of
  three descriptor slots owns its range cube, and a frame-start that finds no
  free slot aborts the frame waiting for post-processing, never the one in it.
  A host command aborts the frame in post-processing.
- APB4 register file with shadowed per-frame profiles, a commit bit and a limit
  check, so profiles change between frames under traffic without a reset.
  Banked tables, status counters and interrupts, and the register header
  `include/mrs_regs.h`.

## State of this version

Release 1.0 (commit date 2026-12-21) was followed by range processing at 8
points and partial range tiles, a cyclic Doppler CFAR window in which no cell
counts twice, the reset of six outputs that were unknown after reset, a
frame-period formula derived from the design, per-block gate-level tables, a
shared pool of CI jobs, Doppler-division MIMO, and three RTL mends: a host
table write to a free calibration or array-map bank is no longer lost while
the angle pass reads the same bank number of the other table, the
ordered-statistic CFAR is exact at K = 8 with windows over more than 8 range
columns, and the stage-shift fields act at their chain positions in builds
below 4,096 points. `bash .ci/run` passed on commit 38bdf9e, and the later
commits change documents only. In the
table below the figures of tests that existed in Release 1.0 are those its
runs printed, and every one of those tests passed again in that CI run. The `make acceptance` figures are of Release 1.0 (commit da9fa93)
and were not run again on this version. The layout, synthesis and
gate-level rows name their commits.

Doppler-division MIMO is the first of the later features of the
requirements and is built from the profile to the detection list (chapter
Doppler-division MIMO of the specification). Its unit and top-level tests,
the synthesis of the units it changes and its mutation rows are in the table
below. Not yet done for it: the layouts of the NCI, the peak grouping and
the angle lane on its RTL, and two of its three `make acceptance` groups,
which were not run (see Known issues).

## Folders

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit, file lists `rtl/*.f`, bound checkers in `rtl/checkers` |
| `dv/` | reference model (`dv/model`), testbenches (`dv/tb`), proof harnesses (`dv/formal`), coverage exclusions (`dv/coverage`), mutation table (`dv/mutants`) |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `include/` | register header `mrs_regs.h` |
| `scripts/` | lint, elaboration, constant-table generators, proof, coverage and mutation scripts |
| `syn/` | synthesis, layout and gate-level set-up |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices and abc, Python 3.11 with the packages in `dv/requirements.txt`
(cocotb 2.1, cocotbext-axi, cocotbext-apb, NumPy, pytest). CI runs
`bash .ci/run`, which installs the Python packages and runs `make lint-elab`
and `make ci-checks`: lint, elab, formal, coverage (in place of test) and
mutants, with the proofs, coverage jobs and mutant rows in one pool of job
slots sized to the machine's cores.

| Command | Runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make lint-elab` | `make lint` and `make elab` side by side |
| `make ci-checks` | `make formal`, `make coverage` and `make mutants` in one pool of job slots |
| `make test` | model tests, unit tests and testbenches |
| `make formal` | SymbiYosys proofs of the three invariants at reduced sizes (`reorder_sample`, which does not close, runs only by name) |
| `make coverage` | the jobs of `make test` on coverage builds, then line, branch and cover-property figures |
| `make mutants` | planted faults of the mutation table against their tests |
| `make acceptance` | the long top-level groups, outside CI |
| `make reduced-tests` | the unit tests that apply at the reduced sizes of `make pnr`, each testbench built at those sizes, outside CI |
| `make synth` | ORFS synthesis of the whole block (`mrs_top`, full size) and its post-synthesis timing, failing on negative WC setup slack or a `check_setup` line; `BLOCK=<name>` takes one block, outside CI |
| `make pnr` | stock ORFS layout of every block of `PNR_BLOCKS` in `syn/Makefile`, one after another, failing if any block fails or has no result; `BLOCK=<name>` lays out one block. Each runs at `PNR_CORES` threads (every core unless given) up to global routing and takes its detailed routing behind a lock at every core, with a routing, DRC and two-corner timing verdict, outside CI |
| `make gate BLOCK=<unit>` | Icarus simulation of a unit's netlist from X through reset, routed if the run has one and synthesized otherwise, outside CI |
| `make gate-top` | reduced-size synthesis of `mrs_top` and the 256-point range acceptance frame on its netlist in Verilator, outside CI |

`make pnr` takes a block of at most 40,000 cells whole, from one configuration
and SDC in `syn/`. It lays out the host port, sequencer, reorder, peak
grouping, reset synchronizer and sink router whole, the CFAR, cube writer,
Doppler reader and FFT at the reduced sizes of `syn/config.mk`, the FFT's
entry butterfly and entry multiplier (`mrs_fft_bf`, `mrs_fft_cmul`) on their
own, and the units that stay above the limit at every size by submodule: the
NCI as `mrs_nci_lane` and `mrs_nci_map`, the ingest as `mrs_ingest_input`,
`_front`, `_blank`, `_lanes`, `_buffer`, `_read`, `_jobs` and `_events`, and
the angle unit as `mrs_angle_tables`, `_pass`, `_records`, `_request`,
`_intake`, `_issue` and `_spectra` (design chapter, sections Layout and
Reduced sizes). A whole run takes many hours, so the figures below come from
`make pnr BLOCK=<name>` runs of single blocks.

## Measured results

The table gives the targets of the block and the figures you most need. The
synthesis, layout and gate-level runs of each unit, and the other simulation
figures, are in the Measured results chapter of the specification.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Chirps dropped at 80 to 85 % range load with the previous frame's Doppler and angle jobs queued | none | none in one loaded frame each (R = 16, 15 and 13 at 1,024 points, 84.7 to 85.0 % with R = 16), every kept bin, list, header and angle record exact | `make test` (`test_range_load`, `_85`, `_84`, `_83`, `_81`) |
| The same, three full frames at 80 to 85 %, idle cycles with work queued | no chirp dropped, at most 8 idle cycles, busy within 5 % on each pipeline | no chirp dropped, all exact; longest idle gap with work queued 7 cycles; busy +0.02 to +0.30 % per pipeline and frame (Release 1.0) | `make acceptance` (`test_range_load_long`) |
| Idle input cycles between transforms of any sizes | at most 8 | 0 on one pipeline, 1 to 8 at the top | `make test` (`test_fft_rate`, `*_idle_gaps`, `test_range_start_gap`) |
| Busy cycles against the ideal sample count | within 5 % | 100.0 % on one pipeline, +0.07 to +0.46 % per pipeline and frame at the top | `make test` (`test_fft_rate`, `test_range_load*`, `test_doppler_lockstep`, `test_doppler_rate`) |
| Longest wait of a ready range job, advancing cycles | at most 4,112 | 4,095 at 4,096 points | `make test` (sequencer checker, `test_range_sizes`) |
| FFT SQNR at the 24-bit output, default schedule | at least 90 dB at 512 points, 84 dB at 4,096 | 92.12 dB and 90.23 dB | `make test` (`test_sqnr_default_schedule`) |
| Mean rounding error over at least 100,000 outputs | below 0.02 LSB | at most 0.0013 LSB with one shift in S5 and S6, 0 by construction at the default schedule | `make test` (`test_sqnr_default_schedule`, `test_mean_error_late_shift`) |
| Range frame, 4 RX x 3 TX x 16 loops at 256 points, AXI backpressure, 1 us latency, write errors | every kept bin bit-exact | 49,152 and 79,872 words exact | `make test` (`test_range_accept`) |
| The same at 4,096 points | every kept bin bit-exact | exact, both frames (Release 1.0) | `make acceptance` (`test_range_accept4k`) |
| Range processing at every size, 8 to 4,096 points | every kept bin bit-exact | exact at every size, 8-point frames with the Doppler, detection and angle passes exact, partial tiles exact | `make test` (`test_range_sizes`, `test_eight_points`) |
| Point targets at 18 dB post-integration SNR within one bin in range, Doppler and azimuth, 200 scenes | at least 95 % | 406 of 406 with and without the angle pass (Release 1.0) | `make acceptance` (`test_frame_scenes_long`, `test_angle_scenes_long`) |
| Mode changes between 4,096-point, 16-loop and 128-point, 128-loop frames, settings written mid-frame | every frame as the model | 4 frames, every frame exact (Release 1.0) | `make acceptance` (`test_frame_modes_long`) |
| Full frames to the cubes, list and header, with and without the angle pass | bit-exact | 0 words differ | `make test` (`test_frame_exact`, `test_angle_exact`, `test_eight_points`, `test_cfar_cut`) |
| Outstanding AXI bursts | at most 128 writes, 32 reads | 128 writes and 32 reads reached, never more | `make test` (`test_write_limit`, `test_frame_loops`) |
| CFAR scans at TRAIN 32, GUARD 8, both modes | one cell per cycle | one cell per cycle in both scans | `make test` (`test_one_cell_per_cycle`) |
| Host writes to a free calibration or array-map bank while the angle pass reads the other table's bank of the same number | every write taken and kept, the other entry of its pair unchanged | about 3,100 writes a frame kept in both bank orders, busy-bank writes refused, both frames exact; every alignment of a unit read and host access kept in the host port testbench | `make test` (`test_angle_table_writes`, `test_angle_read_other_table`) |
| Ordered-statistic CFAR at K = 8 with GUARD + TRAIN of 33 or more, TDM and DDM | every record as the model | exact in 7 top-level frames and at TRAIN 32 with GUARD 1 to 8 in the detection chain, both modes | `make test` (`test_cfar_columns`, `test_range_window_over_short_columns`) |
| Stage-shift fields S0 to S6 on a 1,024-point build | each field at its chain position, as in the default build | range, Doppler, azimuth and elevation fields exact against the model; tag schedules at the FFT inputs as specified in 16-point to 4,096-point builds | `make test` (`test_reduced_shifts`, `test_schedule_fields`) |
| Shortest frame period from the design's steps, checked at four profiles and at 4,096 points | every frame exact at the period | exact at 6,250 to 30,112 cycles, the angle-pass term among them, margins 564 to 4,340 cycles. Passes of 0 to 238 records one at a time took the sum with their list length, up to the read slot, and exactly where the read slot saves no cycle. The 4,096-point case was measured before the cut Doppler window, and its new profile was not run (see Tests that fail) | `make test` (`test_frame_period`), `make acceptance` (`test_frame_period_long`) |
| DDM frames at R = 4, T = 3, M = 4, L = 64 with backpressure and a write error, and with the angle pass | bit-exact | 0 words differ in both frames (range cube, range-Doppler cube, list and header), the failed write marked and counted | `make test` (`test_ddm_exact`) |
| TDM and DDM frames in turn with profiles committed mid-frame, DDM frames back to back under the slot rule; abort in each DDM pass, read error in the gathers, reset mid-frame | every frame as the model | exact, 7 of 7 tests | `make test` (`test_ddm_modes`, `test_ddm_abort`) |
| DDM band cases: a rotation tie, 13 refused sets (symmetric tables, L = 16 at M = 4), two targets in one folded cell, neighbouring folded cells of different rotations, M = 2 and 16, a gather split at 512 bytes at R = 3 | every frame as the model | all exact, 6 of 6 tests | `make test` (`test_ddm_bands`) |
| CFAR with TRAIN 32 at L / M = 8 and 16 and at TDM L = 16, windows with no training cell refused | every frame as the model | exact, both modes | `make test` (`test_ddm_cfar`) |
| DDM point targets at 18 dB post-integration SNR within one bin in range, resolved Doppler and azimuth | at least 95 % | 3 of 3 targets in 3 scenes, 2 of them beyond L / 2M bins, every list exact | `make test` (`test_ddm_scenes`); the 200 scenes of `test_ddm_scenes_long` were not run |
| Full DDM frame at R = 16, T = 12, M = 16, L = 256 (192 virtual channels) with the angle pass | bit-exact | 0 of 4,194,304 memory words differ (RTL of commit 5ecf42f) | `make acceptance` (`test_ddm_full`) |
| Band resolution rate: route input held against the same TDM frame | one sample per cycle at every R, L and M | 0 cycles held at R = 1 and 2 with back-to-back last channels; 65,536 folded cells exact | `make test` (NCI `test_rate`, `test_full_map`) |
| Post-synthesis setup slack of the units DDM changes, slow corner | at least 0 | NCI +205.4, CFAR +996.6, peak grouping +495.6, host port +981.8, sequencer +1,093.3, ingest +967.1 and angle +432.4 ps (commit 496337f) | `make synth BLOCK=<unit>` |
| Post-synthesis setup slack of every unit, slow corner | at least 0 | met in every unit, worst +205.4 ps in the NCI (commits in the results chapter) | `make synth BLOCK=<unit>` |
| Post-synthesis setup slack of the whole block | at least 0 | +205.4 ps, 950,188 cells, commit 503f6d1 | `make synth` |
| Layout, every net routed, no DRC violation, no negative slack at WC and BC | every unit | not met: the cube writer at -12.5 ps and the Doppler reader at -1.3 ps of BC hold, the peak grouping and the NCI submodules not routed, the angle lane's own logic in no block (see Missed targets) | `make pnr BLOCK=<name>` |
| Gate-level reset of the synthesized netlists | every output known, or unknown only while its listed qualifier is inactive | passed in all 11 units and 13 of 14 submodules and stages; `mrs_fft_bf` fails by design. Every unit on its present RTL up to DDM (commits in the results chapter). Passed on the routed netlists of the host port, sequencer and `mrs_angle_tables` (commit efe64bb) and of the peak grouping, reorder and ingest buffer | `make gate BLOCK=<unit>` |
| Unit tests at the reduced sizes of `make pnr` | none | 34 of 35 tests that apply pass, on commit 4be6fee | `make reduced-tests` |
| SymbiYosys proofs of the three invariants | every proof passes | 6 of 6 of `make formal` (commit 38bdf9e); `reorder_sample` undecided | `make formal` |
| Line and branch coverage, test-plan cover properties | at least 90 %, every one hit | 99.7 % of lines (7,707 of 7,733), 99.3 % of branches (1,899 of 1,912), 70 of 70 required cover properties hit (113 of all 114), commit 38bdf9e | `make coverage` |
| Mutation table of deliberate test bugs | every one killed, at most 2 waived | 83 rows, 81 killed, 2 waived, commit 38bdf9e | `make mutants` |
| CI run on a clean clone | about half an hour | passed in 2,202 s on 8 cores with an empty HOME (6 proofs, 85 test jobs on coverage builds and 83 mutant rows in one pool: lines 99.7 %, branches 99.3 %, 70 of 70 required cover properties hit, 81 killed and 2 waived), commit 38bdf9e, with a helper's unit simulations running beside it. Not timed on 2 cores | `bash .ci/run` |

## Known issues

The verification limits are in the verification chapter of the
specification, section Known limits.

### Missed targets

- `make pnr` over every block was not run whole, and it fails on the
  misses below. Routed and passing with the present flow, in which reset
  recovery and removal are timed in the repairing stages: `mrs_fft` at 16
  points (commit e919a41, hold repaired to 50 ps), `mrs_angle_pass`,
  `mrs_angle_records`, `mrs_ingest_input` and `mrs_ingest_events` (commits
  503f6d1 and 11ad1ed), and `mrs_reset_sync` and `mrs_sink_route` (commit
  c68a5ba). Routed and passing before the reset checks entered the flow, on
  the present RTL (commit efe64bb): the host port, the sequencer, the CFAR
  at MaxTrain 16 and `mrs_angle_tables`. Routed and passing on earlier RTL
  and flow: the reorder and the ingest buffer, `mrs_fft_bf` and
  `mrs_fft_cmul`, `mrs_ingest_front`, `_blank`, `_lanes`, `_read` and
  `_jobs`, `mrs_angle_intake`, `_issue`, `_request`, `_pick` and
  `_spectra`, and the peak grouping on the RTL just before Doppler-division
  MIMO. None of these earlier layouts was run again after the flow change
  (results chapter, section Layout). A block with many macros needs 13 to
  19 GB for its detailed routing, so such runs go one at a time (design
  chapter, section Router memory). Missed, with the best figures:
  - `mrs_cube_writer`, third attempt (commit 503f6d1): routed with no DRC
    violation, WC +799.9 / +4.8 ps, BC setup +1,358.6 ps, and the reset
    removal checks now meet (+32.8 ps), but BC hold -12.5 ps on a flop
    into its burst address macro. It ran with hold repaired to 20 ps and
    was not run again with the 50 ps that a block with macros now takes.
  - `mrs_doppler_reader`, third attempt (commit b8e9f61, cell rows 5 um
    from the macros): routed with no DRC violation at a 19.3 GB peak,
    WC +645.9 / +51.1 ps, BC setup +1,415.3 ps, but BC hold -1.3 ps on a
    flop into a bank macro. Also not run again with the 50 ps repair.
  - The peak grouping on its present RTL: its run of this flow was stopped
    by the kernel for memory at 18.6 GB in its first detailed-routing pass,
    and it was not run again.
  - `mrs_nci_lane` and `mrs_nci_map` (the NCI by submodule) were not laid
    out.
  - The own logic of `mrs_angle_lane` outside its submodules (its context
    stores and pool RAM banks, about 32,000 cells and 32 macros) is in no
    block of `make pnr`, so the angle lane is not yet covered by layout.
  - The unit layouts take 500 ps of each 2,500 ps cycle for the neighbour on
    every port, but some handshakes run combinationally through more than
    one unit (the cube writer's ready through `mrs_sink_route` into the
    reorder and the NCI). Only the whole-block timing of `make synth`, with
    ideal clocks and no wire load, sees such a path whole.
  - The layout verdict does not itself check the clock period or that
    every port has both a minimum and a maximum delay (it relies on the
    one SDC and on `check_setup`), does not judge the slew, capacitance and
    fan-out violators that it writes to `pnr_drv.rpt`, and extracts one
    parasitic corner for both WC and BC, where the fakeram macros also have
    one timing model.
  - `make synth` was run on commit 503f6d1 (WC setup +205.4 ps, no
    `check_setup` line) and not again after the ingest's own logic moved
    into submodules, which was proven equivalent.
- `make gate` passed on the routed netlists of the host port, the
  sequencer, the CFAR and `mrs_angle_tables` (commit efe64bb), of
  `mrs_reset_sync` and `mrs_sink_route` (commit c68a5ba) and of the
  peak grouping, the reorder and the ingest buffer. The routed netlists of
  the other earlier layouts were not run under the per-block tables.
- `bash .ci/run` was not timed on two cores. From single-job measurements
  before Doppler-division MIMO it was estimated at about 6,550 s there,
  within the two-hour limit; the DDM jobs add to that and were not
  measured alone.

### Tests that fail

- `test_frame_period_long` (`make acceptance`) failed after the cyclic
  Doppler window was cut, because its window of GUARD 8 at L = 16 left no
  training cell and its profile was refused. Its profile now takes GUARD 2
  with TRAIN 32, the widest reach a window has at L = 16, and the group was
  not run again.
- `test_gather_sizes` of the Doppler reader fails at the reduced size of one
  outstanding read burst (`make reduced-tests`), because its check of two
  gathers in flight needs two bursts. It passes at full size.
- `test_cfar_hold` fails and runs by name only
  (`make -C dv/tb/top cfar_hold`). No top-level stimulus makes the peak
  grouping hold a CFAR cell. The detection chain testbench reaches it
  (`test_peak_holds_cfar`).
- The proof `reorder_sample` does not close and runs by name only
  (`make formal FORMAL_PROOFS=reorder_sample`). Its induction step is
  undecided at the 600 s limit.

### Features not yet built

- The later features of the requirements after Doppler-division MIMO:
  block-floating-point cube compression, multi-PRF Doppler ambiguity
  resolution, interleaved chirp profiles and a third pipeline.
- Doppler-division MIMO lacks its closure: of the units it changes, the
  NCI, the peak grouping, the ingest and the angle unit outside
  `mrs_angle_tables` have no layout of their DDM RTL, `make synth BLOCK=mrs_top` was not run on it, and the
  `make acceptance` groups `test_ddm_scenes_long` (200 scenes) and
  `test_ddm_cells` (65,536 folded cells at the top) were written but not
  run. The shortest frame period is
  derived for TDM frames only (design chapter, section Frame period).

### Design limits

- Below the minimum range period a frame-start can find two frames in range
  processing and the third slot in post-processing, and the new frame is
  refused with all its chirps as NO_BUFFER. At 2,400 cycles 2 of 10 frames
  were refused (`make test`, `test_period_below`, `test_overload_below`).
- `ABORT_POST` in a CFAR and peak pass without the angle pass does not
  shorten that pass, whose records are still written. It recovers a frame
  only once memory answers again (interface chapter, section Errors).
- After reset the FFT output tag fields other than `valid` are undefined
  until the pipeline has filled, 33 cycles on the 16-point netlist. Their
  delay lines are not reset, and a zero tag during the fill slowed `fft_flow`
  past its 600 s limit (FFT chapter, section Known limits).
- The ingest reads the sequencer's frame-start answer at a fixed cycle, and
  `ing_seq_missing` reads 0 for a frame cut before it. The sequencer does not
  read that output, and the checker cannot see a late answer that repeats the
  one before (ingest chapter, section Frame-start answer).
- The angle unit is large, 243,031 cells against 157,467 for one FFT
  pipeline (`make synth BLOCK=mrs_angle`). Its contexts, elevation buffers
  and power lines are flop arrays, and its grid map is held per pipeline.
- The angle pass falls to about 0.2 detections per microsecond when
  populated rows times A is near 4,096, because a pipeline's spectra pool
  then holds only two detections. The figure is an estimate, and no test
  runs this case (angle chapter, section Throughput).
- In a DDM frame two targets at one range bin whose Doppler bins differ by a
  multiple of L / M share a folded cell, which holds one rotation, so the
  weaker target is lost or given a wrong Doppler bin. The CFAR training cells
  of a folded cell can hold the copies of targets in other bands (chapter
  Doppler-division MIMO, section Band resolution).
- The detection map holds 20 bits a cell (the value and a DDM frame's
  rotation) in 32-bit macros, so 12 bits of every word are unused.
- The per-sample overflow flag at the FFT output is not specified, only its
  OR over a transform. The reorder ORs the flags, so only the OR reaches a
  port.
- A frame aborted after its CFAR and peak pass has already raised
  LIST_OVERFLOW and counted `LIST_OVERFLOWS` when its list was cut, but its
  aborted header leaves bit 48 clear (interface chapter, section Memory
  formats).
- Profile writes take one wait state each. The wait keeps the frame-start pin
  out of the path to `apb_pready` (interface chapter, section Registers).
- Some RTL is repeated where one shared module could serve, in the element
  counters of the cube writer's tiles and beats and the first-found loops
  over frame slots in the sequencer (design chapter, section Known limits).
