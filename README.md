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

- 16 lanes of 16-bit I and Q, 12 TX slots, 192 virtual channels.
- Two FFT pipelines of 8 to 4,096 points, size chosen per transform, every size
  with the same latency so transforms of any sizes follow back to back.
- 24-bit datapath, 18-bit twiddles from quarter-wave tables, per-stage shifts of
  0 to 2 bits with round-half-even and saturation, sticky overflow per
  transform.
- Reorder rings of 8,192 entries per pipeline with a run-time range-bin window,
  16-bit output scaling and SECDED.
- Ping-pong chirp buffer with SECDED, DC removal, interference blanking with a
  tapered ramp and a symmetric range window, two lanes per cycle, and every
  dropped chirp counted with every cause that applies.
- Range cube in 64-byte tiles, range-Doppler cube, and a detection list of up
  to 4,096 records per frame, all written over AXI4 with up to 128 write and
  32 read bursts outstanding.
- Doppler pass with a banked Doppler window and zeros for missing chirps,
  non-coherent integration into a Q8.8 log2 map, CFAR in cell-averaging and
  ordered-statistic (rank-insertion window) modes in both directions, and 3x3
  peak grouping.
- Angle pass per detection: gathers of the virtual channels, TDM-MIMO Doppler
  phase compensation and channel calibration, a run-time virtual-array map,
  zero-filled azimuth transforms per array row and elevation transforms for
  the two strongest azimuth peaks, all on the shared pipelines.
- Range processing that never loses a frame to a post-processing backlog:
  each of three descriptor slots owns its range cube, and a frame-start that
  finds no free slot aborts the frame waiting for post-processing, never the
  one in it. A host command aborts the frame in post-processing.
- Shadowed per-frame profiles with a commit bit and a limit check, banked
  tables, counters and interrupts on an APB4 port.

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
yices and abc, Python 3.11 with
the packages in `dv/requirements.txt` (cocotb 2.1, cocotbext-axi,
cocotbext-apb, NumPy, pytest).

| Command | Runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the three invariants at reduced sizes (`reorder_sample`, which does not close, runs only by name) |
| `make test` | model tests, unit tests and testbenches |
| `make coverage` | the jobs of `make test` on coverage builds, then line, branch and cover-property figures |
| `make mutants` | planted faults of the mutation table against their tests |
| `bash .ci/run` | installs the Python packages and runs lint, elab, formal, coverage (in place of test) and mutants |
| `make acceptance` | the long top-level groups (4,096-point range frame, 200-scene runs, full-length load, mode-change and frame-sequence runs, list overflow), outside CI |
| `make synth BLOCK=<top>` | ORFS synthesis and slow-corner timing of one block, outside CI |
| `make pnr BLOCK=<unit>` | stock ORFS layout of one unit of at most 40,000 cells at `PNR_CORES` threads (2 unless given), larger units at the reduced size set in `syn/config.mk`, with a routing and two-corner timing verdict, outside CI |
| `make gate BLOCK=<unit>` | Icarus simulation of a unit's netlist from X through reset, routed if the run has one and synthesized otherwise, outside CI |
| `make gate-top` | reduced-size synthesis of `mrs_top` and the 256-point range acceptance frame on its netlist in Verilator, outside CI |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| FFT SQNR at the 24-bit output, 512 points, default schedule | at least 90 dB | 92.12 dB | `make test` (`test_sqnr_default_schedule`) |
| FFT SQNR at the 24-bit output, 4,096 points, default schedule | at least 84 dB | 90.23 dB | `make test` (`test_sqnr_default_schedule`) |
| Mean rounding error over 102,400 outputs, default schedule | below 0.02 LSB | 4.4e-14 LSB (exactly 0 up to float error, see known issues) | `make test` (`test_sqnr_default_schedule`) |
| Mean rounding error with one shift in S5 and S6, 512 and 4,096 points | below 0.02 LSB | 0.0011 and 0.0006 LSB | `make test` (`test_mean_error_late_shift`) |
| Idle input cycles between transforms of any sizes, one pipeline | at most 8 | 0 | `make test` (`test_fft_rate`) |
| Pipeline busy cycles against the sample count, back-to-back sizes | within 5 % | 100.0 % busy | `make test` (`test_fft_rate`) |
| 8-point transforms at full rate | no hold | no hold, 1,500 transforms | `make test` (`test_fft_rate`) |
| 4,096-point range transforms with queued 256-point transforms | no idle input cycle | 0 idle, advance never low | `make test` (`test_fft_rate`) |
| Range frame, 4 RX x 3 TX x 16 loops at 256 points, backpressure, 1 us latency, write errors | every kept bin bit-exact | 49,152 and 79,872 words exact | `make test` (`test_range_accept`) |
| The same at 4,096 points | every kept bin bit-exact | exact, 636 s | `make acceptance` (`test_range_accept4k`) |
| Range-only frames at every size from 16 to 4,096 points, 4 RX, range window on, AW, W and B backpressure, 3 failing tiles at 4,096 points | every kept bin bit-exact | exact at all 9 sizes, 3 write errors counted, first address captured | `make test` (`test_range_sizes`) |
| Chirps dropped at 80 to 85 % range load (R = 16, 15 and 13 at 1,024 points, 84.7 to 85.0 % with R = 16 and valids 9, 9, 10, 9 and 10 cycles apart) with the previous frame's Doppler and angle passes queued | none | none, every kept bin, list, header and angle record exact (185 to 564 detections per frame) | `make test` (`test_range_load`, `_85`, `_84`, `_83`, `_81`), `make acceptance` (`test_range_load_long`) |
| Idle cycles between transforms with work queued, at the top, in those cases | at most 8 | 1 to 6 in CI, 1 to 7 in the full-length runs | `make test` (`*_idle_gaps`), `make acceptance` (`test_range_load_long_idle_gaps`, `_r13_81_idle_gaps`) |
| Idle cycles when a range transform becomes ready just after an azimuth or elevation transform, or while a pipeline idles | at most 8 | 8 and 7 (10 before the range job hand-over change) | `make test` (`test_range_start_gap`) |
| Busy cycles against the ideal sample count over a frame, at the top | within 5 % | +0.24 to +0.45 % per frame in the load cases, +0.11 % in the Doppler lockstep frame | `make test` (`test_range_load*`, `test_doppler_lockstep`) |
| Doppler pass with both pipelines ending each block together | within 5 % of the ideal | 4,100 cycles for an ideal 4,096, +0.10 % | `make test` (`test_doppler_rate`) |
| Frame of 512 loops with 1 us reads | every word bit-exact, 32 read bursts in flight | 0 words differ, 32 in flight | `make test` (`test_frame_loops`) |
| CFAR scans at TRAIN 32, GUARD 8, both modes | one cell per cycle | no cycle without a cell in the range scan, Doppler scan one read per cycle after a fixed 127 cycles | `make test` (detection chain testbench, `test_one_cell_per_cycle`) |
| Longest wait of a ready range job, advancing cycles | at most 4,112 (one 4,096-point transform plus the input path) | 1,023 at 1,024 points, 4,095 at 4,096 points | `make test` (sequencer checker, 4,096 points in `test_range_sizes`), `make acceptance` (`test_range_accept4k`) |
| Chirps dropped at 60 % load with a short last group and no frame gap | none | none, 18,432 tiles exact at L = 16, 36,864 at L = 32 | `make test` (`test_review_cases`), `make acceptance` (`test_review_cases_long`) |
| Full frames to the detection list, range cube, range-Doppler cube, list and header | bit-exact | 0 words differ, 2 frames with 1 us read latency and long write backpressure | `make test` (`test_frame_exact`) |
| Full frames with the angle pass, every record field | bit-exact | 0 words differ, 2 frames and an empty list | `make test` (`test_angle_exact`) |
| Consecutive frames with other N, K and L, range-Doppler cubes of 12, 8, 4 and 12 KiB in overlapping regions, 5, 1, 2 and 4 records | every frame bit-exact, every write given to one frame by address | 0 words differ, each of 1,744 write bursts given to one frame | `make test` (`test_frame_sizes`) |
| Ordered statistic at RANK 64 with TRAIN 32, in the map and at truncated range edges, and RANK above 2 x TRAIN or 0 refused | bit-exact, refused sets counted | exact, both refused | `make test` (`test_frame_rank`) |
| A chirp that is short, has a TX slot at or above T and comes too soon, in a taken frame and in a frame without a chirp-buffer slot | every cause that applies recorded, the chirp counted once, no blanked sample counted | all causes recorded, counted once, blanked count 0 | `make test` (`test_drop_causes`) |
| Frames at and below the shortest frame period | every frame exact at the period, the slot rule at each frame-start below it | exact at 6,370-cycle (N = L = K = 16) and 11,362-cycle (32) periods; at 2,400 cycles 4 of 10 frames complete, 4 aborted while waiting, 2 not taken, each as the rule says | `make test` (`test_frame_period`) |
| Frames faster than post-processing, angle pass with about 124 records a frame, periods of 8,512 and 12,000 cycles | no chirp dropped, every cube exact, each completed list exact in alternate bases, completions at least the whole post-processing times less one | no chirp dropped, all exact, 3 and 4 frames completed (2 and 4 whole post-processing times), 2 and 1 waiting frames aborted with no header | `make test` (`test_overload`) |
| Range-only frames at the same periods | every frame done | all 5 done, no header, no abort | `make test` (`test_overload_range_only`) |
| Frames 2,400 cycles apart, below the minimum range period of 4,712 cycles | each frame-start as the rule says | 4 completed, 4 aborted while waiting, 2 refused with every chirp a NO_BUFFER drop, each refusal with two frames in range processing | `make test` (`test_overload_below`) |
| Frame-start swept over a frame's last valid and over a Doppler grant | every tile in its own frame's cube, no frame aborted once its reads are issued, no refusal with one frame in range processing | as required at every offset run | `make test` (`test_end_sweep`, `test_grant_sweep`, `test_end_same_cycle`) |
| Frame-start in the cycle of, and one cycle after, the B handshake that ends a frame's list header or its range processing | the slot rule of the interface chapter, a response seen from the next cycle | as required at both offsets in all three cases; D = 1 measured at -4 to +4 | `make test` (`test_overload_header`) |
| Reset in the middle of an overload run, APB read in the first cycle after it | read completed, next frame exact | completed after 3 wait cycles, next frame exact in slot 0 and list base 0 | `make test` (`test_overload_reset`) |
| `ABORT_POST` in the Doppler, CFAR and peak and angle passes, during the header, with no frame in post-processing and in range processing | aborted header, counted, `ABORTED_FRAME`, FRAME_OVERRUN before FRAME_DONE, next frame exact; no effect in the last three | as required | `make test` (`test_abort_command`) |
| Valid gaps of 7, 8 and 9 cycles across a chirp boundary, after an extra valid and after a valid of no chirp | SPACING exactly when the gap is below 8 | as the model, every kept tile exact | `make test` (`test_valid_spacing`) |
| TRAIN 0, 33 and 63 and GUARD 9 and 15 in both CFAR directions | refused, counted, previous profile kept | all 10 refused, frames exact with the old profile | `make test` (`test_cfar_refusals`) |
| Cube writer at its limit of outstanding write bursts, B latency 1,400 to 1,600 cycles | at most 128, cube exact | 128 for 6,941 cycles, never more, cube exact | `make test` (`test_write_limit`) |
| Doppler transform whose first sample waits when its frame is aborted by `ABORT_POST` | at most one dropped per pipeline, no busy cycle for it | one per pipeline, busy cycles as the model | `make test` (`test_abort_offer`) |
| Angle pass with a long list while the next frame runs range at 80 % load | no chirp dropped, records exact, no lasting hold | 246 detections, hold 0 cycles; 1,257 detections, hold 0 cycles | `make test` (`test_angle_load`), `make acceptance` (`test_angle_load_long`) |
| Angle pass throughput, V = 16, A = 16, E = 8, one row, 1 us read latency | stated, no target | 2.63 detections per microsecond alone, 1.57 to 1.83 under 80 % range load | `make test` (`test_angle_rate`, `test_angle_load`) |
| Angle unit throughput at V = 12, A = 16, 4 rows and V = 192, A = 64, 3 rows | stated, no target | 2.72 and 1.40 detections per microsecond | `make test` (angle unit testbench, `test_throughput_*`) |
| Point targets at 18 dB post-integration SNR within one bin in range and Doppler, 200 scenes | at least 95 % | 406 of 406 (100 %), no false record | `make acceptance` (`test_frame_scenes_long`, 1,921 s) |
| The same with the angle pass, also within one azimuth bin | at least 95 % | 406 of 406 (100 %), no false record | `make acceptance` (`test_angle_scenes_long`, 1,983 s) |
| APB table read wait while a unit reads the same bank in every cycle | at most 1 cycle | 1 cycle | `make test` (`test_host`, `test_table_read_wait`) |
| Post-synthesis setup slack of every unit, slow corner | at least 0 | met in every unit, worst +205.4 ps in the NCI (Synthesis table below) | `make synth BLOCK=<unit>` |
| Post-synthesis setup slack of the whole block, slow corner, data pins | at least 0 | +205.4 ps (900,620 cells, 717 macros, 452,643 um2, 56 minutes) on an earlier RTL, not run on this one | `make synth BLOCK=mrs_top` |
| SymbiYosys proofs of the three invariants at reduced sizes | every proof passes | 6 of 6 run by `make formal`: `fft_flow` (abc pdr) and `fft_flow_desc` (k-induction, depth 10) unbounded, `ingest_half_writes` and `ingest_half_reads` unbounded at every legal profile, `sequencer_range_wait` unbounded at range slots of 8 to 32 points with the slot rule, `reorder_flow_bmc34` bounded at 34 (first transform only); `reorder_sample` undecided at 600 s (see known issues) | `make formal`, `make formal FORMAL_PROOFS=reorder_sample` |
| Line and branch coverage of `rtl/`, test-plan cover properties | at least 90 %, every one hit | 99.0 % of lines, 99.2 % of branches, 36 of 36 required hit (78 of all 78 cover properties), in a run in which the new `sizes` group did not start (fixed after it) | `make coverage` |
| Layout of every unit, routed, no DRC violation, no negative setup or hold slack at WC and BC | every unit | not met. Met by `mrs_sequencer`, the FFT stages `mrs_fft_bf` and `mrs_fft_cmul`, four ingest submodules and four angle submodules (Layout table below). The reorder, peak grouping and host port did not finish detailed routing, and the other units were not laid out (see known issues) | `make pnr BLOCK=<unit>` |
| Gate-level reset of every unit, synthesized netlist of this RTL, and of every module laid out here, routed netlist | every control output known from the asynchronous reset and for 256 cycles after it | passed in all 11 units and all 8 routed modules (Gate-level reset table below) | `make gate BLOCK=<unit>` after `make synth` or `make pnr` |
| Range frame of `test_range_accept` on the RTL at the `make gate-top` sizes (256-point pipelines, 8-point azimuth, 4 ingest lanes) | every kept bin bit-exact | exact, 2 frames, 399 s with the build, on an earlier RTL | `make -f dv/tb/top/Makefile accept FFT_LOG_MAX_SIZE=8 ANGLE_LOG_MAX_AZIMUTH=3 INGEST_NUM_LANES=4` |
| Range frame at 256 points on the reduced-size `mrs_top` netlist (256-point pipelines, 8-point azimuth, 4 ingest lanes), backpressure, 1 us latency, write errors | every kept bin bit-exact | exact, 2 frames (49,152 and 79,872 words), on the netlist of this RTL (628,324 cells, 621 macros, synthesized in 1,391 s, flattened in 308 s at 6.7 GB, built and run in 2,883 s at 8.0 GB) | `make gate-top` |
| CI run on a clean clone (lint, elab, formal, coverage, mutants) | about half an hour | lint, elab, formal (6 of 6 proofs, 163 s) and coverage ran in 1,520 s on a clean clone with an empty HOME, beside the netlist top-level test. One coverage group, `sizes`, failed to start because the testbench Makefile named the wrong test module. After the fix that group passed on its own and `make mutants` passed in 977 s. The whole `.ci/run` was not run again in one pass | `bash .ci/run` |
| Mutation table, 68 deliberate test bugs | every one killed, at most 2 waived | 66 killed, 2 waived (977 s) | `make mutants` |

### Synthesis

Each unit was synthesized at full size on the RTL of this release with
`make synth BLOCK=<unit>` at one thread. The slack is the worst setup slack at
the slow corner after synthesis, with no wire load.

| Unit | Cells | Macros | Area (um2) | Worst setup slack (ps) | Wall time (s) |
| --- | --- | --- | --- | --- | --- |
| `mrs_fft` | 157,467 | 47 | 37,047.1 | +744.8 | 989 |
| `mrs_reorder` | 23,065 | 16 | 20,854.4 | +1,399.5 | 99 |
| `mrs_ingest` | 86,548 | 32 | 70,067.2 | +1,092.8 | 369 |
| `mrs_host` | 33,272 | 28 | 14,039.8 | +926.4 | 365 |
| `mrs_sequencer` | 20,794 | 0 | 3,150.2 | +1,012.4 | 137 |
| `mrs_doppler_reader` | 52,308 | 69 | 30,895.6 | +763.1 | 199 |
| `mrs_cube_writer` | 48,857 | 1 | 7,429.2 | +1,016.7 | 241 |
| `mrs_nci` | 24,665 | 260 | 104,190.3 | +205.4 | 122 |
| `mrs_cfar` | 49,328 | 8 | 9,091.8 | +1,010.7 | 349 |
| `mrs_peak` | 11,852 | 80 | 29,277.0 | +478.1 | 83 |
| `mrs_angle` | 243,031 | 113 | 73,020.7 | +406.4 | 988 |

### Gate-level reset

`make gate` simulates a netlist in Icarus from unknown flop values through
reset with every data input at zero (design chapter, section Gate-level
reset). The units were run on their full-size netlists of the Synthesis
table, and the laid-out modules on their routed netlists.

| Module | Netlist | Control outputs checked | Data outputs left out | Result |
| --- | --- | --- | --- | --- |
| `mrs_fft` | synthesized at full size | 1 | 2 | passed |
| `mrs_reorder` | synthesized at full size | 5 | 2 | passed |
| `mrs_ingest` | synthesized at full size | 18 | 7 | passed |
| `mrs_host` | synthesized at full size | 11 | 6 | passed |
| `mrs_sequencer` | synthesized at full size | 28 | 21 | passed |
| `mrs_doppler_reader` | synthesized at full size | 10 | 21 | passed |
| `mrs_cube_writer` | synthesized at full size | 11 | 14 | passed |
| `mrs_nci` | synthesized at full size | 3 | 1 | passed |
| `mrs_cfar` | synthesized at full size | 3 | 3 | passed |
| `mrs_peak` | synthesized at full size | 3 | 4 | passed |
| `mrs_angle` | synthesized at full size | 9 | 13 | passed |
| `mrs_ingest_front` | routed at 4 lanes | 41 | 2 | passed |
| `mrs_ingest_blank` | routed at 4 lanes | 3 | 11 | passed |
| `mrs_ingest_read` | routed | 6 | 9 | passed |
| `mrs_ingest_jobs` | routed | 2 | 3 | passed |
| `mrs_angle_request` | routed | 4 | 3 | passed |
| `mrs_angle_pick` | routed | 3 | 3 | passed |
| `mrs_angle_spectra` | routed at 16-point azimuth | 5 | 9 | passed |
| `mrs_angle_tables` | routed | 8 | 8 | passed |

### Layout

The runs below use the stock OpenROAD flow on ASAP7 at 400 MHz, and each is
judged by the report step of `make pnr` (design chapter, section Layout). WC
and BC slacks are read with routed parasitics, and the setup slack after
global routing is the flow's own WC figure. Every run took the RTL of this
release except the sequencer's and the host port's, which took the RTL of
commit f48223c, and the butterfly's, whose stages up to global routing come
from a run on the same butterfly RTL (commit f36a24b).

| Module | Make target | Size | Cells, macros | Routed nets | DRC violations | WC setup, hold (ps) | BC setup, hold (ps) | WC setup after global routing (ps) | Cell and macro area, core use, die | Wall time | Verdict |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `mrs_sequencer` | `make pnr BLOCK=mrs_sequencer PNR_CORES=4` | full, RTL of commit f48223c | 24,118, none | 25,093, none unrouted | 0 | +698.2, +4.3 | +1,122.3, +8.0 | +639.7 | 3,487.5 um2, 27.7 % of 12,579.4 um2, 114.29 x 114.29 um | 7,689 s, 4,933 s of it in detailed routing | passed |
| `mrs_fft_bf`, first attempt | `make pnr BLOCK=mrs_fft_bf`, detailed routing resumed at 4 threads | entry butterfly of the 4,096-point pipeline with its 2,048-sample RAM delay line | 5,392, 20 | 5,985, none unrouted | 0 | +1,205.9, +45.4 | +1,621.9, -1.6 | from an earlier release | 700.6 and 7,022.4 um2, 25.4 % of 30,460 um2, 176.72 um square | 4,993 s of detailed routing, earlier stages in an earlier release | failed, BC hold |
| `mrs_fft_bf`, second attempt | `make pnr BLOCK=mrs_fft_bf` with hold repaired to 20 ps, CTS and global routing again, detailed routing at 6 threads | the same | 5,543, 20 | 6,136, none unrouted | 0 | +1,226.7, +43.1 | +1,645.6, +16.4 | from an earlier release | 712.5 and 7,022.4 um2, 25.4 % of 30,460 um2, 176.72 um square | 133 s of CTS and global routing and 1,288 s of detailed routing, earlier stages in an earlier release | passed |
| `mrs_fft_cmul` | `make pnr BLOCK=mrs_fft_cmul PNR_CORES=2` | entry multiplier of the 4,096-point pipeline with its twiddle ROM, full | 22,343, none | 22,386, none unrouted | 0 | +663.3, +40.3 | +1,325.7, +28.8 | +687.3 | 2,585.8 um2, 24.7 % of 10,488.0 um2, 104.54 x 104.54 um | 7,074 s | passed |
| `mrs_host` | `make pnr BLOCK=mrs_host`, 3 threads up to global routing, detailed routing at 5 | full, RTL of commit f48223c | 34,147 and 28 after synthesis | not routed, first detailed-routing pass stopped at 30 % with 1,704 violations | not reached | not reached | not reached | +420.8 | not reached | 5,818 s from synthesis to the end of global routing (7 minutes of it waiting for memory), then 18 minutes of detailed routing | not reached |
| `mrs_reorder` | `make pnr BLOCK=mrs_reorder PNR_CORES=2`, first attempt | full | 23,065, 16 after synthesis | stopped by the kernel for memory at 9.7 GB, first detailed-routing pass 10 % done with 0 violations | not reached | not reached | not reached | +1,066.2 | not reached | 979 s to the end of CTS, then global routing and 22 minutes of detailed routing | not routed |
| `mrs_reorder` | detailed routing of the first attempt run again from its global route at 2 threads | full | the same | stopped by the kernel for memory at 13.3 GB, first pass 50 % done with 1,363 violations | not reached | not reached | not reached | +1,066.2 | not reached | 35 minutes of detailed routing | not routed |
| `mrs_peak` | `make pnr BLOCK=mrs_peak PNR_CORES=2` | full | 11,852, 80 after synthesis | stopped at 7.3 GB in the first pass, when the machine had 0.6 GB left | not reached | not reached | not reached | +299.3 | not reached | 1,064 s to the end of CTS, then global routing and 9 minutes of detailed routing | not routed |
| `mrs_ingest_front` | `make pnr BLOCK=mrs_ingest_front PNR_CORES=1`, first attempt | 4 lanes | 1,795 after synthesis | stopped with 2 violations (M5 spacing between the clock net and two data pins on the die edge), unchanged through 11 repair iterations | not reached | not reached | not reached | +532.3 | not reached | 24 minutes of detailed routing | failed, DRC |
| `mrs_ingest_front` | `make pnr BLOCK=mrs_ingest_front PNR_CORES=1`, second attempt, 8 % core use and pins two tracks apart | 4 lanes | 2,329, none | 2,477, none unrouted | 0 | +480.5, +30.0 | +1,051.6, +29.7 | +424.3 | 285.5 um2, 9.3 % of 3,075.6 um2, 57.61 x 57.61 um | 1,464 s | passed |
| `mrs_ingest_blank` | `make pnr BLOCK=mrs_ingest_blank PNR_CORES=1` | 4 lanes | 5,253, none | 5,410, none unrouted | 0 | +1,262.6, +33.4 | +1,625.6, +22.6 | +1,226.8 | 714.0 um2, 26.2 % of 2,729.5 um2, 54.46 x 54.46 um | 2,702 s | passed |
| `mrs_ingest_read` | `make pnr BLOCK=mrs_ingest_read PNR_CORES=1` | full (no size parameter) | 3,938, none | 4,009, none unrouted | 0 | +1,081.2, +30.6 | +1,449.4, +23.8 | +1,051.9 | 560.3 um2, 26.2 % of 2,141.6 um2, 48.43 x 48.43 um | 2,044 s | passed |
| `mrs_ingest_jobs` | `make pnr BLOCK=mrs_ingest_jobs PNR_CORES=1` | full (no size parameter) | 3,088, 16 | 3,526, none unrouted | 0 | +1,412.4, +49.8 | +1,702.5, +17.2 | +1,341.9 | 375.7 um2 and 5,617.9 um2, 25.3 % of 23,710.1 um2, 156.12 x 156.12 um | 4,323 s | passed |
| `mrs_angle_request` | `make pnr BLOCK=mrs_angle_request PNR_CORES=1` | full (no size parameter) | 2,867, none | 2,990, none unrouted | 0 | +955.8, +25.6 | +1,342.8, +19.9 | +901.4 | 373.9 um2, 26.1 % of 1,435.0 um2, 40.03 x 40.03 um | 1,559 s | passed |
| `mrs_angle_pick` | `make pnr BLOCK=mrs_angle_pick PNR_CORES=1` | full (no size parameter) | 3,245, none | 3,276, none unrouted | 0 | +995.9, +21.3 | +1,527.9, +16.6 | +934.9 | 442.9 um2, 25.3 % of 1,753.7 um2, 43.97 x 43.97 um | 2,106 s | passed |
| `mrs_angle_spectra` | `make pnr BLOCK=mrs_angle_spectra PNR_CORES=2` | 16-point azimuth | 13,551, none | 14,130, none unrouted | 0 | +937.1, +35.6 | +1,542.8, +25.7 | +888.5 | 1,804.3 um2, 25.9 % of 6,978.6 um2, 85.68 x 85.68 um | 3,298 s | passed |
| `mrs_angle_tables` | `make pnr BLOCK=mrs_angle_tables PNR_CORES=1`, detailed routing run again from its global route at 3 threads | full (no size parameter) | 14,186, none | 14,108, none unrouted | 0 | +1,149.3, +32.5 | +1,439.9, +20.2 | +1,119.7 | 2,273.7 um2, 25.6 % of 8,889.5 um2, 96.40 x 96.40 um | 5,669 s, including a first detailed routing at one thread stopped for memory at 50 % of its first pass | passed |

Laid out and passing are the sequencer, the FFT's entry butterfly with its
RAM delay line and entry multiplier with its 4,096-point twiddle ROM, the
ingest submodules `mrs_ingest_front`, `mrs_ingest_blank`, `mrs_ingest_read`
and `mrs_ingest_jobs`, and the angle submodules `mrs_angle_request`,
`mrs_angle_pick`, `mrs_angle_spectra` and `mrs_angle_tables`. The units and submodules not
routed are listed under known issues, and the glue logic of `mrs_ingest`,
`mrs_angle` and `mrs_angle_lane` outside the laid-out submodules has no
layout target of its own.

The ingest front end failed its first attempt on two M5 spacing violations
where the clock net met data pins on the die edge. Its 2,009 pins filled
three quarters of the 2,668 pin slots of a 33.5 um die. `syn/config.mk` now
gives it 8 % core use and pins two tracks apart, and its second attempt
passed. The butterfly failed its first attempt on BC hold (-1.6 ps, a flop to
a fakeram write-data pin), and its second, with hold repaired to 20 ps
(`HOLD_SLACK_MARGIN`), passed. The sequencer and host port runs predate that
margin and repaired hold to 0 ps.

### Where the figures come from

The synthesis figures come from the ORFS synthesis step with no wire load and
no placement. The fakeram macros have a single typical-corner timing model,
which the layout report uses at both corners. The figures marked as from an
earlier RTL were not measured again on this one: the synthesis of `mrs_top`,
the layout of the sequencer and the host port (commit f48223c), the
butterfly's layout stages up to global routing, and the figures of
`make acceptance` (the 4,096-point range frame, the 200-scene runs, the
full-length load, angle-load, mode-change, frame-sequence, 60 % and
list-overflow runs and the grant sweep of `test_overload_long`). Every other
figure was measured on the RTL of this release.

## Known issues

Not run or partly run:

- The layout requirement (every net routed, no router DRC violation, no
  negative setup or hold slack at WC and BC) is met by the modules that the
  Layout table shows as passed. Each of the following is a miss of the
  requirement in this release, with its best figure:
  - `mrs_reorder`: two attempts, both stopped by the kernel for memory in
    the first detailed-routing pass (at 9.7 GB with 10 % done and at 13.3 GB
    with 50 % done and 1,363 violations). WC setup +1,066.2 ps after global
    routing.
  - `mrs_peak`: stopped at 7.3 GB in its first detailed-routing pass, when
    the machine had 0.6 GB left. WC setup +299.3 ps after global routing.
  - `mrs_host`: not routed, on the RTL of commit f48223c. WC setup +420.8 ps
    after global routing. Its router held 15.2 GB at 30 % of the first pass
    with 1,704 violations, so the routing cause named for its earlier layout
    (design chapter, section Layout) is neither confirmed nor refuted.
  - `mrs_nci` (260 macros), `mrs_cfar`, `mrs_cube_writer`,
    `mrs_doppler_reader` and `mrs_fft` at 16 points: not laid out in this
    release. Of these only the 16-point FFT has a figure, +638.6 ps after
    global routing on an earlier RTL.
  - `mrs_ingest_buffer`: stopped in the first repair iteration of detailed
    routing, at 30 % with 840 violations and 9.3 GB at one thread, to free
    memory for the netlist top-level test. WC setup +954.4 ps after global
    routing.
  - `mrs_ingest_lanes`, `mrs_angle_intake` and `mrs_angle_issue`: not laid
    out.
  - the glue logic of `mrs_ingest`, `mrs_angle` and `mrs_angle_lane` outside
    the laid-out submodules, which has no layout target of its own
  In the units with many fakeram macros the detailed router's memory grew
  with its progress to 10 to 15 GB and more (reorder, host port, peak), so on
  this 8-core, 24 GB machine such a unit needs the machine to itself for
  several hours. The cause of that growth was not found.
- `make gate` was run on the routed netlist of every module laid out here
  except the FFT stages, and on the synthesized full-size netlist of every
  unit on the RTL of this release (Gate-level reset table). The sequencer's
  routed netlist (RTL of commit f48223c) passed in an earlier release with
  an older rule.
- `make gate` does not apply to the FFT stages laid out on their own
  (`mrs_fft_bf`, `mrs_fft_cmul`). Their sample and tag outputs, `valid`
  included, come from the stage's unreset delay line by design, so a run on
  the routed butterfly netlist reported `out_re`, `out_im` and `out_tag`
  unknown. The reset is checked on `mrs_fft`, whose output stage gates
  `valid` by a fill count and resets its tag register.
- The gate-level rule picks data outputs by name, so it also leaves out
  `host_seq_profile` and `seq_ing_frame_slot`, whose `_valid` partners are a
  check result and a level rather than strobes. Both are known after reset.
  Its rules for request, done and start strobes, error event pairs and
  chirp-buffer half descriptors were added for the interfaces between the
  ingest and angle submodules, and they also leave out more outputs of the
  units (the sequencer now has 28 outputs checked, against 33 under the
  older rule).
- The gate-level runs have no SDF delays. Flop outputs in the copied cell
  models are delayed by 10 ps so that a clock tree of zero-delay buffers does
  not race, so hold and clock skew are not simulated.
- `make gate-top` runs the 256-point range frame on `mrs_top` at reduced
  sizes (256-point pipelines, 8-point azimuth, 4 ingest lanes), the smallest
  the frame allows. The netlist still has 628,324 cells and 621 macros, about
  70 % of the full size, because the test needs the two 256-point FFTs and the
  angle unit's contexts, the chirp buffer and the other units have no size
  parameter. The full-size netlist is not simulated. The netlist run checks
  the range path only, with no Doppler, detection or angle pass, and it has
  no timing (no SDF).
- The synthesis front end (slang 11.0.0 behind Yosys `read_slang`) types a
  bit- or part-select of a variable of a signed named type as signed, where
  the standard makes every select unsigned, so a widened select is
  sign-extended in the netlist. On the reduced `mrs_top` netlist this rounded
  three chirp means of the range acceptance frame down instead of up, and 34
  range words came out 1 LSB off. The round-half-even bits of the ingest and
  the Doppler reader now pass through `$unsigned`, and `mrs_ingest_lanes`
  matches its `read_slang` netlist over 200,000 random cycles. The range
  frame is then exact on the netlist of the corrected RTL. The remaining
  selects of this kind (output clamp of the reorder, saturation of the ingest
  and the Doppler reader) are as wide as their targets or only compared, so
  both tools read them alike. `make lint` now fails on every bit- or
  part-select that slang types signed where the netlist could read it
  differently from Verilator (widened, in arithmetic, in an ordering compare
  or an arithmetic right shift, or as an index), but it reads only the
  full-size `mrs_top` build, so the reduced synthesis sizes are not checked.
- The reduced layout builds (CFAR at 16 training cells, cube writer at one
  packer entry, Doppler reader at one read burst, FFT at 16 points) are
  linted and synthesized. Only the 16-point FFT is simulated in a make target.
  A one-off run of the Doppler reader testbench at one burst failed its three
  rate tests, which need more than one burst in flight. The reduced Doppler
  reader is 248 cells under the 40,000-cell limit.
- `reorder_flow_bmc34` does not reach two ring wraps or a window across the
  ring halves. At depth 34 it checks the first outputs of the first
  transform of an 8-point build. The second attempt, `reorder_sample`, does
  not close either (see below). The reduced reorder builds run bit-exact
  against the model in the FFT testbench (`reduced`, `reduced8`).
- `fft_flow_desc` is unbounded only together with `fft_flow`, whose
  descriptor push, pop and spacing properties it assumes. It gives the
  followed transform an all-ones descriptor and zeros elsewhere, which
  stands for all values only because the FFT does not read descriptors
  (argued, not proved).
- The range-wait proof covers range slots of 8 to 32 points and Doppler and
  angle transforms of up to 32 samples, with the engine on port 0 of the
  chirp buffer. Larger slots are checked by the range-wait checker in
  simulation only. The read-ownership proof replaces the front end with free
  acquire, record and close strobes that keep its rules and takes its writes
  from the unbounded write proof.
- The unbounded ingest and range-wait proofs rest on helper invariants
  written for the present read port, bank arbitration, job emitter and
  blanking flush, and the FFT flow checker reads internal state of
  `mrs_fifo_ram`, `mrs_fifo` and `mrs_ram_sp` through its bind file, so a
  correct change there can fail `make formal` until the helpers are updated.
- The cover statements of the ingest and sequencer harnesses were not run
  again after those proofs became unbounded. A cover run for a long range
  wait was stopped undecided at step 25.
- The RAM delay line of the FFT was checked against a shift register by a
  bounded proof of 16 steps at length 6 only, outside the repository.
- The shared round-and-clamp stage of the FFT multiplier was proved equal to
  the old one with Yosys at one resolution. The same proof for the W8 rotator
  was undecided after 900 s. Both pass every FFT test bit-exact.
- A CFAR cell held by the peak grouping is reached only in the detection
  chain testbench (`test_peak_holds_cfar`), which holds the peak grouping
  from its record output. From the top it is not reached, because the next
  frame's CFAR pass starts after the peak grouping's done. The top-level test
  `test_cfar_hold` fails on that and runs by name only
  (`make -C dv/tb/top cfar_hold`).
- Counter saturation at 2^32 - 1 is tested at a reduced width (8 bits) in a
  unit test of the counter only.
- `make acceptance` was not run on the RTL of this release, whose last
  changes are the drop of a TX slot repeated within a loop and the unsigned
  tie bits of the ingest and Doppler reader rounding. Its figures (the
  4,096-point range frame, both 200-scene runs, the full-length load,
  mode-change, frame-sequence, angle-load, 60 %, list-overflow and grant
  sweep runs) come from earlier RTL, most of them from before the slot rule.
- `mrs_top` was not synthesized on the RTL of this release, only every unit
  on its own (Synthesis table). The whole-block figure (+205.4 ps, 900,620
  cells) is from an earlier RTL.
- TRAIN 0 also breaks the RANK rule, so its refusal cannot be told apart
  from a RANK refusal at the ports.
- The shortest-frame-period formula was measured at two profiles only
  (R = 4, T = 1, N = L = K = 16 and 32, no angle pass), and its K x V and C
  terms were fitted to them, so elsewhere it is an estimate. The angle-pass
  term is not tested, and the minimum range period (Prange) is
  read from the RTL and not measured.
- `reorder_sample` (the reorder alone at 8 points, 16-entry ring, free
  inputs, k-induction of depth 6 with about 100 helper invariants) does not
  close: the base case holds and the induction step is undecided at the
  600 s limit. It runs only by name (`make formal FORMAL_PROOFS=reorder_sample`).
  Hand-planted faults in a copy of the reorder broke its helpers in four of
  four cases, two of which `reorder_flow_bmc34` misses. A window across the
  ring halves needs a 32-entry ring with mixed sizes, which no proof covers.
- `make gate BLOCK=mrs_fft` passes with every input held at zero, as the
  gate-level rule asks (design chapter, section Gate-level reset). The FFT
  output tag is reset, but its fields other than `valid` are passed on from
  delay lines that are not reset. When `ro_fft_advance` rises as reset is
  released, those fields are unknown for 33 cycles at 16 points, until the
  pipeline has filled, and `valid` stays known and 0. A one-off run of the
  synthesized netlist showed this, and its testbench is not kept. Sending a
  zero tag until the fill count is done would keep those fields known, but
  it made `fft_flow` take 437 and 603 s against 170 and 175 s with the reset
  alone on this loaded machine, the second over the 600 s limit of `make
  formal`. Clearing the tag of every invalid sample is not an option,
  because the FFT flow checker follows the tag of invalid samples too.

Weaknesses:

- The mean rounding error with no FFT shift is zero by construction (the sum of
  the output errors over all bins of a transform is exactly zero), so that
  figure cannot show a bias. It is also measured with shifts in S5 and S6.
- The angle unit is large (about 243,000 cells after synthesis, against
  157,000 for one FFT pipeline). Its 32 detection contexts per pipeline, its
  elevation buffers and its power lines are flop arrays, and its grid map is
  held once per pipeline.
- The angle pass throughput falls to about 0.2 detections per microsecond
  when populated rows times the azimuth size is near 4,096, because a
  pipeline's spectra pool then holds only two detections.
- Below the minimum range period a frame-start can find two frames in range
  processing and the third slot in post-processing, and the new frame is
  refused with all its chirps. At 2,400 cycles 2 of 10 frames were refused.
- The ingest counts the missing positions of a frame cut in its first cycles
  from the sequencer's answer, which it reads at a fixed cycle after the
  frame-start, the same kind of fixed alignment as its descriptor latch. The
  ingest checker asserts that a new answer comes only in that cycle, but it
  cannot see a late answer that repeats the one before, which changes
  nothing in the ingest. The ingest's `ing_seq_missing` output still reads 0
  for such a frame. The sequencer does not use it, because the header counts
  from stored chirps.
- The frame-start decision is a long combinational chain (the Doppler start
  feeds the choice of the waiting frame, which feeds the load enables of the
  descriptor slots). The sequencer routed with +698.2 ps of WC setup slack
  on the RTL of commit f48223c, and its final RTL synthesized with
  +1,012.4 ps, but the final RTL has no routed timing.
- The routed sequencer holds only +4.3 ps of hold slack at WC and +8.0 ps at
  BC, because its run repaired hold to 0 ps before the 20 ps margin was set.
  The butterfly's first attempt, repaired to 0 ps, ended at -1.6 ps at BC
  with the routed parasitics, and the fakeram macros are timed at both
  corners with their one typical model.
- `ABORT_POST` during a CFAR and peak pass without the angle pass does not
  shorten that pass, whose records are still written, so it recovers a frame
  only once memory answers again.
- The top-level testbench feeds its one model of the slot rule from the bus
  in two ways. The overload tests follow each frame's range end, first read
  and header, and the other tests only the end of each frame, with a margin of
  16 cycles around a frame-start. Each way finds the header response in its
  own code.
- Some testbench timelines bound the start of a Doppler pass by at most 64
  cycles before its first read, a testbench assumption.
- The detection map is 16 bits wide and sits in 32-bit macros, so half of its
  macro bits are unused.
- The per-sample overflow flag at the FFT output is not specified, only its
  OR over a transform.
- Profile writes take one wait state each.
- Some logic is still repeated where a shared module could serve: the element
  counters of the cube writer's tiles and beats, and the first-found loops over
  frame slots in the sequencer. In the verification code the FFT and reorder
  flow checkers each hold their own sample-picking LFSR, every ingest and
  sequencer proof harness holds its own one-cycle reset and the two that run
  the pipeline input engine each connect their own instance of it, the
  Doppler reader and host port testbenches keep their own reset sequences
  (they start the clock and release the reset at other edges), the slow AXI
  read model is written once for the Doppler reader testbench and once, with
  burst checks, for the top level, and the slot rule is modelled twice
  (above).
- The unit testbench Makefiles add their Verilator arguments to
  `COMPILE_ARGS` and `EXTRA_ARGS`. Further arguments must be given in the
  environment (`COMPILE_ARGS=... make -C dv/tb/host`), because on the make
  command line they replace the coverage and build-size arguments.
- Two mutants of the sequencer's choice between two free pipelines survive and
  are waived, because that choice is free in the specification.
- The case of a range job becoming ready on the cycle after an angle
  transform ends is hit only once or twice per run of `test_range_start_gap`,
  and when both pipelines are idle as a group closes, the second starts
  exactly 8 cycles after the offer, with no margin.
- A 24-bit clamp in an azimuth transform is reached only with A = 256 and
  V = 192, and only 0.03 % over the limit. Elevation transforms of at most 32
  points cannot clamp at 24 bits, so only their 16-bit output clamp is tested.
- Under 80 to 85 % range load the angle pass moves only 1.06 to 1.65
  detections per microsecond, so the load cases in which post-processing
  fits keep 48 and 64 range bins. Their spare margin is printed, not checked.
  In the full-length 83 and 84 % runs the loaded frame after the first sees
  only Doppler work, the angle work of that frame arrives in the next. The
  load cases use linear arrays only.
- A range-Doppler or list write belongs to a frame from its first Doppler
  read up to its list header. For a frame without the angle pass, the
  specification does not order its last range-Doppler writes before the next
  frame's first Doppler read, so such a write would fail a test as owned by
  two frames. None was seen in the top-level groups.
- Writes without an owner are reported only by tests that check the memory
  or the write bursts. The list-order, angle-throughput and header-timing
  checks still pick write handshakes by list base and cycle window, not by
  owner. They measure timing and compare no data.
- The host's shadow-write and commit covers at frame-start are hit only in the
  host unit testbench.
- An 8-point range profile (`RANGE_LOG_SIZE` 3, inside that field's range)
  can never be committed, because the smallest `BIN_COUNT` is 16 and
  `BIN_START` + K may not exceed N. Range frames therefore run at 16 to 4,096
  points, and only azimuth and elevation transforms use 8 points.
  `test_commit_rules` checks the refusal and `test_range_sizes` runs every
  range size from 16 points up.
- The row of the interface chapter, section Requests that meet, for a table
  write meeting a change of `BANK_BUSY` is not tested at the cycle of the
  change. Its statement that a frame-start makes no free bank busy was read
  from the RTL.
- Events of two sources on one counter in the same cycle (single-bit errors
  of the chirp buffer and both reorder rings in `ECC_SINGLE`) are added
  together only in the counter unit test. No top-level test makes them meet
  in one cycle.
- The 85 % load case and `test_range_sizes` reach the requirement's figures
  (85 % and 4,096 points) only in shortened frames: one loaded frame at 85 %,
  and two chirps per frame from 128 points on. The full-length runs at those
  figures are `test_range_load_long` (up to 84 %) and `test_range_accept4k`,
  both outside CI.
- Some statements of the interface chapter were read from the RTL and no test
  checks them: that `apb_pready` and `apb_pslverr` are the only outputs with a
  combinational path from inputs, that every event of a frame, an error
  response to its list header included, is recorded before its FRAME_DONE, the
  rows of section Requests that meet for `END_FRAME` meeting other front-end
  inputs, for a write to a `FIRST_*_ERROR_ADDR` word meeting a failing
  response, for a table access meeting a unit read of the same bank, for two
  AXI accesses to one address, for `END_FRAME` and `ABORT_POST` in one write
  and for a frame-start meeting `ABORT_POST`, that no burst crosses a 512-byte
  boundary, and the legal ranges of the parameters (no build at a value
  outside them was tried). The same holds for the cycles at which
  `FRAME_NUMBER`, `COMMIT`, `CONFIG_ERRORS`, `ABORTED_FRAME`, `FRAMES_ABORTED`
  and FRAME_OVERRUN follow a frame-start or `ABORT_POST`, the cycles of the
  frame-start decision and of a Doppler pass start (the grant sweep checks
  only the outcome of a frame-start near that start), a chirp-start in the
  cycle of a frame-start, a frame-start ignored with `ENABLE` at 0 holding a
  profile write, the banks of a committed set being busy from the cycle after
  the `COMMIT` write, an APB access held through a reset, and `LIST_OVERFLOWS`
  of a frame aborted after its CFAR and peak pass.
- `test_angle_abort` shows an abort cutting the record writes of a frame,
  not its gathers: the frame still issues all 8 of its gathers, and unlike
  `test_abort_command` the test does not check that gathers were cut.
- In `make test` the grant sweep (`test_grant_sweep`) tries only three
  offsets from the first Doppler read (-40, -2 and +12 cycles). Only
  `test_grant_sweep_long` in `make acceptance` sweeps every cycle.
- The findings after the plan review (design review chapter) were found by
  tests and by reading the design against its rules. They had no separate
  review, although one of them, the range cube owned by each descriptor
  slot, changed the architecture.
- In the coverage run of this release only 11 of the 61 lines of `mrs_pkg`
  counted as covered, most of the others being the reset-profile function.
  The cause was not examined. The other units are at 97.4 % of lines or
  more (coverage chapter).
- The FFT model test `test_pipeline_model_order_and_speed` asserts a
  wall-clock limit of 10 s and failed once at 13 s on a machine loaded with
  layout runs.
