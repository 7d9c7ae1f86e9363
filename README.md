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
  dropped chirp counted with its cause.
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
- Shadowed per-frame profiles with a commit bit and a limit check, banked
  tables, counters and interrupts on an APB4 port.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit, file lists `rtl/*.f`, bound checkers in `rtl/checkers` |
| `dv/` | reference model (`dv/model`), testbenches (`dv/tb`), mutation table (`dv/mutants`) |
| `doc/` | specification in reStructuredText, starting at `doc/index.rst` |
| `include/` | register header `mrs_regs.h` |
| `scripts/` | lint, elaboration, twiddle table generator and mutation scripts |
| `syn/` | synthesis and layout set-up |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with
the packages in `dv/requirements.txt` (cocotb 2.1, cocotbext-axi,
cocotbext-apb, NumPy, pytest).

| Command | Runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | model tests, unit tests and testbenches |
| `make mutants` | planted faults of the mutation table against their tests |
| `bash .ci/run` | installs the Python packages and runs the four targets above |
| `make acceptance` | the long top-level groups (4,096-point range frame, 200-scene runs, full-length load, mode-change and frame-sequence runs, list overflow), outside CI |
| `make synth BLOCK=<top>` | ORFS synthesis and slow-corner timing of one block, outside CI |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| FFT SQNR at the 24-bit output, 512 points, default schedule | at least 90 dB | 92.12 dB | `make test` (`test_sqnr_default_schedule`) |
| FFT SQNR at the 24-bit output, 4,096 points, default schedule | at least 84 dB | 90.23 dB | `make test` (`test_sqnr_default_schedule`) |
| Mean rounding error over 102,400 outputs, default schedule | below 0.02 LSB | 4.4e-14 LSB (exactly 0 up to float error, see known issues) | `make test` (`test_sqnr_default_schedule`) |
| Mean rounding error with one shift in S5 and S6, 512 and 4,096 points | below 0.02 LSB | 0.0011 and 0.0006 LSB | `make test` (`test_mean_error_late_shift`) |
| Idle input cycles between transforms of any sizes | at most 8 | 0 | `make test` (`test_fft_rate`) |
| Pipeline busy cycles against the sample count, back-to-back sizes | within 5 % | 100.0 % busy | `make test` (`test_fft_rate`) |
| 8-point transforms at full rate | no hold | no hold, 1,500 transforms | `make test` (`test_fft_rate`) |
| 4,096-point range transforms with queued 256-point transforms | no idle input cycle | 0 idle, advance never low | `make test` (`test_fft_rate`) |
| FFT post-synthesis setup slack at 400 MHz, slow corner | at least 0 | 707.5 ps (157,494 cells, 47 macros) | `make synth BLOCK=mrs_fft` |
| Reorder post-synthesis setup slack at 400 MHz, slow corner | at least 0 | 1,399.5 ps (23,065 cells, 16 macros) | `make synth BLOCK=mrs_reorder` |

| Ingest, host port, cube writer post-synthesis setup slack, slow corner | at least 0 | 976.6, 1,061.0 and 1,225.5 ps | `make synth BLOCK=mrs_ingest` (and `mrs_host`, `mrs_cube_writer`) |
| Range frame, 4 RX x 3 TX x 16 loops at 256 points, backpressure, 1 us latency, write errors | every kept bin bit-exact | 49,152 and 79,872 words exact | `make test` (`test_range_accept`) |
| The same at 4,096 points | every kept bin bit-exact | 786,432 words exact, 372 s | `make acceptance` |
| Chirps dropped at 60 % load with a short last group and no frame gap | none | none, 36,864 tiles exact | `make test` (`test_review_cases`) |
| Full frames to the detection list, range cube, range-Doppler cube, list and header | bit-exact | 0 words differ, 2 frames with 1 us read latency and long write backpressure | `make test` (`test_frame_exact`) |
| Point targets at 18 dB post-integration SNR reported within one bin in range and Doppler, 200 scenes | at least 95 % | 406 of 406 (100 %), no false record | `make acceptance` (`test_frame_scenes_long`, 1,634 s) |
| Doppler input span with both pipelines ending each block together | within 10 % of the ideal | 4,348 to 4,356 cycles for 8,192 samples, 6.2 % over | `make test` (`test_frame_abort`) |
| Peak grouping post-synthesis setup slack, slow corner | at least 0 | 446.6 ps | `make synth BLOCK=mrs_peak` |
| Whole block post-synthesis setup slack, slow corner, data pins | at least 0 | 205.4 ps (591,168 cells, 604 macros, 371,393 um2) | `make synth BLOCK=mrs_top` |
| CI run on a clean clone (lint, elab, test, mutants) | about 10 minutes | 822 s on this 8-core machine | `bash .ci/run` |
| Mutation table, 28 deliberate test bugs | every one killed, at most 2 waived | 26 killed, 2 waived | `make mutants` |

The synthesis figures come from the ORFS synthesis step with no wire load and
no placement. The fakeram macros have a single typical-corner timing model.

## Known issues

Features not built yet:

- Angle processing: detection records carry 0 in their peak fields, and
  `ANGLE_CTRL`, the calibration and array-map tables and `PHASE_STEP` have no
  effect. The limit check of populated array rows times the azimuth size is
  not built either.
- Interference blanking: `BLANK_ENABLE` has no effect.

Not run or partly run:

- No SymbiYosys proofs of the three invariants, no coverage run, no layout
  (`make pnr`) and no gate-level simulation. The invariants are asserted in
  simulation only.
- Range load at 85 % (R = 16, 15 and 13 with post-processing queued), the
  long-frame and short-frame sequence at 40 Msps, and the mode changes with
  the other tables rewritten every frame are not built.
- The list-header bits for a write error, a list overflow, a double-bit ECC
  error and an FFT overflow are not exercised by a full-frame test.
- ECC injection into the reorder ring is tested only with the ring idle, and
  not through `ERR_INJECT` at the top level.
- The RAM delay line of the FFT was checked against a shift register by a
  bounded proof of 16 steps at length 6 only, outside the repository.

Weaknesses:

- The mean rounding error with no FFT shift is zero by construction (the sum of
  the output errors over all bins of a transform is exactly zero), so that
  figure cannot show a bias. It is also measured with shifts in S5 and S6.
- An APB table read can wait without limit while a unit reads the same bank
  in every cycle.
- The hold of profile writes after a frame-start is a combinational path from
  `fe_frame_start` to `apb_pready`.
- The detection map is 16 bits wide and sits in 32-bit macros, so half of its
  macro bits are unused.
- A pipeline idles for one cycle between two Doppler transforms from the
  Doppler reader.
- After a frame is aborted in its Doppler pass, the Doppler reader still
  reads the rest of that frame's range cube and drops the data.
- A few pieces of logic are repeated where a shared module would serve, for
  example the final round-and-clamp stage of the complex multiplier and of the
  W8 rotator, and the address pipelines of the cube writer's tiles and beats.
- The per-sample overflow flag at the FFT output is not specified, only its
  OR over a transform.
- Two mutants of the sequencer's choice between two free pipelines survive and
  are waived, because that choice is free in the specification.
