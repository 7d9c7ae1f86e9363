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

The synthesis figures come from the ORFS synthesis step with no wire load and
no placement. The fakeram macros have a single typical-corner timing model.

## Known issues
