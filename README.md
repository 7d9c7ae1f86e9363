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
- Range cube in 64-byte tiles, aligned for the write bursts and the
  corner-turn reads, range-Doppler cube and a detection list of up to 4,096
  records per frame, with up to 128 write and 32 read bursts of 16 beats
  outstanding.
- Doppler transforms of 16 to 512 loops with a banked Doppler window and zeros
  for missing chirps, non-coherent integration into a Q8.8 log2 map, CFAR in
  cell-averaging and ordered-statistic (rank-insertion window) modes chosen per
  frame with up to 32 training and 8 guard cells per side, cyclic in Doppler and
  truncated at the range edges, one cell per cycle, and 3x3 peak grouping.
- Angle pass per detection with gathers of the 192 virtual channels, TDM-MIMO
  Doppler phase compensation, per-channel complex calibration, a run-time
  virtual-array map, zero-filled azimuth transforms of up to 256 points per
  array row and elevation transforms of up to 32 points for the two strongest
  azimuth peaks, all on the shared pipelines.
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

## Release 1.0

Release 1.0, commit date 2026-12-21.

`bash .ci/run` ran on commit 9de2eae, and the later commits of the release
change documents only. `make acceptance` and `make synth BLOCK=mrs_top` ran
on commit da9fa93, whose RTL differs from the release only in four comments
and one lint waiver. The `range_load_long` group of `make acceptance`, with
the full-length 85 % case and the per-pipeline busy check added after that
commit, ran again on the release's tests and RTL. The unit syntheses, the
gate-level runs and the netlist top-level test ran on the same RTL. A layout
figure from an earlier commit names it.

After the release, the table read data of the host port, the map read data of
the NCI, the look-ahead samples of the ingest and the pool bases of the angle
unit were made known from the reset (design chapter, section Gate-level
reset). The syntheses and gate-level runs of these four units, and of the
ingest and angle submodules concerned, ran again on commit d1ec300. The
whole-block synthesis, the acceptance runs, the layouts and the netlist
top-level test were not run again.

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
`bash .ci/run`, which installs the Python packages and runs lint, elab,
formal, coverage (in place of test) and mutants.

| Command | Runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | model tests, unit tests and testbenches |
| `make formal` | SymbiYosys proofs of the three invariants at reduced sizes (`reorder_sample`, which does not close, runs only by name) |
| `make coverage` | the jobs of `make test` on coverage builds, then line, branch and cover-property figures |
| `make mutants` | planted faults of the mutation table against their tests |
| `make acceptance` | the long top-level groups, outside CI |
| `make reduced-tests` | the unit tests that apply at the reduced sizes of `make pnr`, each testbench built at those sizes, outside CI |
| `make synth BLOCK=<top>` | ORFS synthesis and slow-corner timing of one block, outside CI |
| `make pnr BLOCK=<unit>` | stock ORFS layout of one unit at `PNR_CORES` threads (2 unless given), with a routing and two-corner timing verdict, outside CI |
| `make gate BLOCK=<unit>` | Icarus simulation of a unit's netlist from X through reset, routed if the run has one and synthesized otherwise, outside CI |
| `make gate-top` | reduced-size synthesis of `mrs_top` and the 256-point range acceptance frame on its netlist in Verilator, outside CI |

`make pnr` takes a unit of at most 40,000 cells whole, from one configuration
and SDC in `syn/`. It takes the CFAR, cube writer, Doppler reader and FFT at
the reduced sizes of `syn/config.mk`, and the ingest and angle units by
submodule. The FFT's entry butterfly and entry multiplier (`mrs_fft_bf`,
`mrs_fft_cmul`) can also be laid out on their own (design chapter, section
Layout).

## Measured results

The table gives one row per target of the block and the figures you most
need. The synthesis, layout and gate-level runs of each unit, and the other
simulation figures, are in the Measured results chapter of the
specification.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Chirps dropped at 80 to 85 % range load with the previous frame's Doppler and angle jobs queued | none | none in one loaded frame each (R = 16, 15 and 13 at 1,024 points, 84.7 to 85.0 % with R = 16 and valids 9, 9, 10, 9 and 10 cycles apart), every kept bin, list, header and angle record exact (188 to 379 detections in the previous frame) | `make test` (`test_range_load`, `_85`, `_84`, `_83`, `_81`) |
| The same, three full frames at 80 to 85 %, idle cycles with work queued | no chirp dropped, at most 8 idle cycles, busy within 5 % on each pipeline | no chirp dropped at 80 % (R = 16), 81 % (R = 13), 83 % (R = 15), 84 % (R = 16) and 85 % (R = 16), 3 full frames each, every kept bin, list, header and angle record exact; longest idle gap with work queued 7 cycles; busy +0.02 to +0.30 % per pipeline and frame | `make acceptance` (`test_range_load_long`) |
| Idle input cycles between transforms of any sizes | at most 8 | 0 on one pipeline, 1 to 6 at the top in the load cases, 8 and 7 when a range transform becomes ready just after an angle transform or while a pipeline idles | `make test` (`test_fft_rate`, `*_idle_gaps`, `test_range_start_gap`) |
| Busy cycles against the ideal sample count | within 5 % | 100.0 % on one pipeline, +0.24 to +0.46 % per pipeline and frame at the top in the load cases, +0.07 % on each pipeline in the Doppler lockstep frame, at most +0.20 % in a Doppler pass with both pipelines ending each block together (at most 4,104 cycles for 4,096 between the polls around it) | `make test` (`test_fft_rate`, `test_range_load*`, `test_doppler_lockstep`, `test_doppler_rate`) |
| Longest wait of a ready range job, advancing cycles | at most 4,112 (one 4,096-point transform plus the input path) | 1,023 at 1,024 points, 4,095 at 4,096 points | `make test` (sequencer checker, `test_range_sizes`) |
| FFT SQNR at the 24-bit output, 512 points, default schedule | at least 90 dB | 92.12 dB | `make test` (`test_sqnr_default_schedule`) |
| FFT SQNR at the 24-bit output, 4,096 points, default schedule | at least 84 dB | 90.23 dB | `make test` (`test_sqnr_default_schedule`) |
| Mean rounding error over at least 100,000 outputs, with one shift in S5 and S6, and at the default schedule | below 0.02 LSB | with the late shift, 0.0013 and 0.0010 LSB (real and imaginary) over 100,352 outputs at 512 points, 0.0003 and 0.0002 LSB over 102,400 outputs at 4,096 points. At the default schedule 4.4e-14 LSB, zero by construction | `make test` (`test_sqnr_default_schedule`, `test_mean_error_late_shift`) |
| Range frame, 4 RX x 3 TX x 16 loops at 256 points, AXI backpressure, 1 us latency, write errors | every kept bin bit-exact | 49,152 and 79,872 words exact | `make test` (`test_range_accept`) |
| The same at 4,096 points | every kept bin bit-exact | every kept bin exact, both frames, 1,156 s | `make acceptance` (`test_range_accept4k`) |
| Point targets at 18 dB post-integration SNR within one bin in range and Doppler, 200 scenes | at least 95 % | 406 of 406 (100 %), no record near no target, no miss to print, 2,768 s | `make acceptance` (`test_frame_scenes_long`) |
| The same with the angle pass, also within one azimuth bin | at least 95 % | 406 of 406 (100 %), no record near no target, no miss to print, 2,866 s | `make acceptance` (`test_angle_scenes_long`) |
| Mode changes between 4,096-point, 16-loop and 128-point, 128-loop frames, settings written mid-frame | shadows take effect at the frame boundary, every frame as the model | 4 frames, every frame exact, longest range job wait 4,094 cycles (limit 4,112), 1,131 s | `make acceptance` (`test_frame_modes_long`) |
| Full-length angle load, 60 % load, list overflow, frame sequence and overload runs | as their `make test` forms | all pass: angle pass of 1,257 detections at 1.83 per microsecond while the next frame runs range at 80 % load, hold 0 cycles, 60 % load with a short last group (R = 12, N = 256, T = 3, L = 32, two frames back to back), list overflow in two frames, 4,096-point then 128-point frames with no abort (longest range job wait 4,094 cycles), overload back to back and in the middle, frame-start swept over a frame's last valid and over every cycle of a Doppler grant | `make acceptance` (`test_angle_load_long`, `test_review_cases_long`, `test_header_overflow`, `test_frame_sequence_long`, `test_overload_long`) |
| Full frames to the range cube, range-Doppler cube, detection list and header, with and without the angle pass | bit-exact | 0 words differ, 2 frames each, with 1 us read latency and long write backpressure in `test_frame_exact`, and an empty list in `test_angle_exact`; 2 frames at N = 8 and one of K = 24 with partial tiles in `test_eight_points` | `make test` (`test_frame_exact`, `test_angle_exact`, `test_eight_points`) |
| Outstanding AXI bursts | at most 128 writes, 32 reads | 128 writes for 6,941 cycles and never more at a B latency of 1,400 to 1,600 cycles, 32 reads in flight in a 512-loop frame with 1 us reads, every word exact | `make test` (`test_write_limit`, `test_frame_loops`) |
| CFAR scans at TRAIN 32, GUARD 8, both modes | one cell per cycle | one cell per cycle in the range scan, the Doppler scan one read per cycle after a fixed 127 cycles | `make test` (detection chain testbench, `test_one_cell_per_cycle`) |
| Frames faster than post-processing, angle pass with about 124 records a frame, periods of 8,512 and 12,000 cycles | no chirp dropped, every cube exact, each completed list exact in alternate bases, completions at least the whole post-processing times less one | no chirp dropped, all exact, 3 and 4 frames completed (2 and 4 whole post-processing times), 2 and 1 waiting frames aborted with no header | `make test` (`test_overload`) |
| Angle pass throughput, V = 16, A = 16, E = 8, one row, 1 us read latency | stated, no target | 2.63 detections per microsecond alone, 1.57 under 80 % range load, 1.83 in the full-length run | `make test` (`test_angle_rate`, `test_angle_load`), `make acceptance` (`test_angle_load_long`) |
| APB table read wait while a unit reads the same bank in every cycle | at most 1 cycle | 1 cycle | `make test` (host port testbench `test_table_read_bound`, top-level `test_table_read_wait`) |
| Post-synthesis setup slack of every unit, slow corner | at least 0 | met in every unit, worst +205.4 ps in the NCI | `make synth BLOCK=<unit>` |
| Post-synthesis setup slack of the whole block, slow corner | at least 0 | +205.4 ps (895,555 cells, 717 macros, 452,166.3 um2, 4,068 s at one thread, 3.6 GB) | `make synth BLOCK=mrs_top` |
| Layout, every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every unit | not met. Passed by `mrs_sequencer` (RTL of commit f48223c), the FFT stages `mrs_fft_bf` and `mrs_fft_cmul`, five ingest and six angle submodules. Stopped for memory in detailed routing, with their WC setup after global routing: `mrs_reorder` +1,066.2 ps, `mrs_peak` +299.3 ps, `mrs_host` +420.8 ps (RTL of commit f48223c), `mrs_ingest_buffer` +954.4 ps, `mrs_cube_writer` +770.4 ps. Not laid out: NCI, CFAR, Doppler reader, FFT at 16 points | `make pnr BLOCK=<unit>` |
| Unit tests at the reduced sizes of `make pnr` | none | 34 of 35 tests that apply pass, in the FFT, detection chain, Doppler reader, ingest and angle unit testbenches built at those sizes. `test_gather_sizes` fails at one outstanding read burst. The cube writer has no test at its size | `make reduced-tests` |
| Gate-level reset, synthesized netlist of every unit, of every ingest and angle submodule at its layout size and of both FFT stages | every control output known from the asynchronous reset and for 256 cycles after it | passed in all 11 units and in 13 of the 14 submodules and stages, with each output that may be unknown listed beside its qualifier. Failed in `mrs_fft_bf` by design, whose `valid` comes from its unreset delay line (its reset is checked on `mrs_fft`). Host port, NCI, ingest and angle unit and their changed submodules on commit d1ec300, the others on the release RTL. Routed netlists not run under these tables | `make gate BLOCK=<unit>` after `make synth` or `make -C syn synth-only BLOCK=<module> SIZE=reduced` |
| Range frame at 256 points on the reduced-size `mrs_top` netlist (256-point pipelines, 8-point azimuth, 4 lanes) | every kept bin bit-exact | exact, 49,152 and 79,872 words, netlist of 628,324 cells and 621 macros, 1,391 s synthesis, 2,883 s build and run at 8.0 GB | `make gate-top` |
| SymbiYosys proofs of the three invariants at reduced sizes | every proof passes | 6 of 6 run by `make formal`. Unbounded are `fft_flow` (abc pdr), `fft_flow_desc` (k-induction, depth 10), `ingest_half_writes` and `ingest_half_reads` at every legal profile, and `sequencer_range_wait` at range slots of 8 to 32 points. `reorder_flow_bmc34` is bounded at 34 (first transform only). `reorder_sample` is undecided at 600 s | `make formal`, `make formal FORMAL_PROOFS=reorder_sample` |
| Line and branch coverage of `rtl/`, test-plan cover properties | at least 90 %, every one hit | 99.7 % of lines (7,112 of 7,133), 99.3 % of branches (1,750 of 1,762), 36 of 36 required cover properties hit (78 of all 78) | `make coverage` |
| Mutation table, 68 deliberate test bugs | every one killed, at most 2 waived | 66 killed, 2 waived, in 738 s | `make mutants` |
| CI run on a clean clone | about half an hour | passed in 2,310 s: lint 60 s, elab 62 s, formal 256 s (6 of 6 proofs), coverage 1,189 s, mutants 738 s, on commit 9de2eae (the later commits change documents only) | `bash .ci/run` |

## Known issues

### Missed targets

- `mrs_reorder` is not routed. Both attempts were stopped for memory in the
  first detailed-routing pass, the second at 50 % with 1,363 violations and
  13.3 GB. WC setup +1,066.2 ps after global routing
  (`make pnr BLOCK=mrs_reorder`).
- `mrs_peak` is not routed. Its run was stopped for memory at 7.3 GB in the
  first detailed-routing pass. WC setup +299.3 ps after global routing
  (`make pnr BLOCK=mrs_peak`).
- `mrs_host` is not routed, on the RTL of commit f48223c. Its router held
  15.2 GB with 1,704 violations at 30 % of the first pass when it was
  stopped. WC setup +420.8 ps after global routing (`make pnr BLOCK=mrs_host`).
- `mrs_ingest_buffer` is not routed. Detailed routing was stopped in its first
  repair iteration at 30 % with 840 violations (9.3 GB at one thread). WC
  setup +954.4 ps after global routing (`make pnr BLOCK=mrs_ingest_buffer`).
- `mrs_fft` at 16 points is not laid out on the release RTL. Its best figure
  is WC setup +638.6 ps after global routing on the RTL of commit 158d9b3
  (`make pnr BLOCK=mrs_fft`).
- `mrs_cube_writer` is not routed. Its run at one packer entry was stopped
  for memory at 12.6 GB, 30 % into the first detailed-routing pass with
  1,640 violations. WC setup +770.4 ps after global routing
  (`make pnr BLOCK=mrs_cube_writer`).
- `mrs_nci` (260 macros), `mrs_cfar` and `mrs_doppler_reader` are not laid
  out, and none of them has a layout figure.
- The glue logic of `mrs_ingest`, `mrs_angle` and `mrs_angle_lane` outside
  the laid-out submodules is never routed. It has no layout target of its
  own. No value of their parameters brings them under 40,000 cells: 46,886
  at 4 lanes, 166,582 and 62,222 at 8-point azimuth
  (`make -C syn synth-only BLOCK=<unit> SIZE=reduced`). A whole unit needs
  the flow's hierarchical build with the laid-out submodules as macros, which
  no make target runs.
- `mrs_sequencer` is routed and passing only on the RTL of commit f48223c
  (WC setup +698.2 ps). The present RTL has synthesis timing
  only, +1,012.4 ps (`make synth BLOCK=mrs_sequencer`), across a long
  frame-start decision path (design chapter, section Known limits).
- In units with many fakeram macros the detailed router's memory grows with
  its progress to 10 to 15 GB and more, so each needs a 24 GB machine to
  itself for hours. The cause of that growth was not found (design chapter,
  section Layout).
- `bash .ci/run` takes 2,310 s, above the half-hour aim. The coverage jobs
  (1,189 s) and the mutation table (738 s) take most of it (`bash .ci/run`).

### Tests that fail

- `test_gather_sizes` of the Doppler reader fails at the reduced size of one
  outstanding read burst (`make reduced-tests`). Its check of at least two
  gathers in flight cannot hold, because the next gather's first burst waits
  for the last beat of the one before. Every burst, element and read error
  of the test matches the memory. It passes at full size
  (`make -C dv/tb/doppler_reader`).
- `test_cfar_hold` fails and runs by name only
  (`make -C dv/tb/top cfar_hold`). No top-level stimulus makes the peak
  grouping hold a CFAR cell, because the next CFAR pass starts only after the
  peak grouping is done. The held cell is reached in the detection chain
  testbench (`test_peak_holds_cfar`).
- The proof `reorder_sample` does not close and runs by name only
  (`make formal FORMAL_PROOFS=reorder_sample`). Its base case holds and its
  induction step is undecided at the 600 s limit (verification chapter,
  section Reorder sample proof).
- The FFT model test `test_pipeline_model_order_and_speed` in `make test`
  asserts a wall-clock limit of 10 s. It can fail on a busy machine, and it
  took 13 s in one run.

- `test_frame_period_long` (`make acceptance`, group `frame_period_long`)
  cannot pass since the cyclic Doppler window was cut. Its Doppler window of
  GUARD 8 at L = 16 leaves no training cell, so the set is refused at commit,
  and the test formula stops with an error for it. The group itself has not
  been run since the cut. A valid window at L = 16 reads
  at most 7 cells a side, which gives a P_min of 471,614 cycles, below the
  524,512-cycle chirp span of the profile, so the profile needs new sizes.
  Its figures in the results chapter were measured before the cut.

### Verification limits

See the verification chapter of the specification, section Known limits.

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
- The routed sequencer holds only +4.3 ps of hold slack at WC and +8.0 ps at
  BC. Its run repaired hold to 0 ps, not to the 20 ps margin
  (`make pnr BLOCK=mrs_sequencer`).
- The angle unit is large, 243,031 cells against 157,467 for one FFT
  pipeline (`make synth BLOCK=mrs_angle`). Its contexts, elevation buffers
  and power lines are flop arrays, and its grid map is held per pipeline.
- The angle pass falls to about 0.2 detections per microsecond when
  populated rows times A is near 4,096, because a pipeline's spectra pool
  then holds only two detections. The figure is an estimate, and no test
  runs this case (angle chapter, section Throughput).
- The detection map is 16 bits wide and sits in 32-bit macros. Half of its
  macro bits are unused.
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
