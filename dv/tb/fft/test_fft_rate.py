"""Throughput of back-to-back transforms"""

import numpy as np

import cocotb

from fft_env import FftEnv, random_desc, random_xform, run_stream
from mrs_model import reorder as model_reorder

MAX_IDLE_BETWEEN = 8
BUSY_MARGIN = 0.05


def report_rate(dut, run):
    """Print and check the input idle and busy figures of a run."""
    gaps = run.transform_gaps()
    span = run.input_span()
    busy = span / run.stream.samples
    out_span = run.accept_cycle[-1] - run.accept_cycle[0] + 1
    dut._log.info(
        "%s: %d samples in %d input cycles (busy %.4f), max idle between transforms %d, "
        "advance low %d cycles after the first input, output %d samples in %d cycles",
        run.label,
        run.stream.samples,
        span,
        busy,
        max(gaps) if gaps else 0,
        run.advance_low_after_start,
        len(run.words),
        out_span,
    )
    assert max(gaps, default=0) <= MAX_IDLE_BETWEEN, f"{max(gaps)} idle cycles between transforms"
    assert run.advance_low_while_driving_after_start == 0, "input saw ro_fft_advance low"
    assert busy <= 1 + BUSY_MARGIN, f"input busy for {span} cycles for {run.stream.samples} samples"


@cocotb.test()
async def test_back_to_back_mixed(dut):
    """Mixed sizes back to back, including 4,096 then 16s and 256 then 8s."""
    rng = np.random.default_rng(201)
    env = FftEnv(dut)
    await env.reset()
    sizes = [12, 4, 4, 4, 8, 3, 3, 10, 5, 11, 6, 3, 9, 7, 12, 3]
    xforms = [random_xform(rng, n) for n in sizes]
    run = await run_stream(env, xforms, label="mixed back to back")
    report_rate(dut, run)
    assert run.advance_low_after_start == 0, "ro_fft_advance dropped with a ready consumer"


@cocotb.test()
async def test_eight_point_stream(dut):
    """A long stream of 8-point transforms at full rate fills the descriptor FIFO."""
    rng = np.random.default_rng(202)
    env = FftEnv(dut)
    await env.reset()
    xforms = [random_xform(rng, 3) for _ in range(1500)]
    run = await run_stream(env, xforms, label="8-point stream")
    report_rate(dut, run)
    assert run.advance_low_after_start == 0, "ro_fft_advance dropped with a ready consumer"


@cocotb.test()
async def test_range_with_queued_doppler(dut):
    """Full-window 4,096-point range transforms interleaved with 256-point Doppler transforms."""
    rng = np.random.default_rng(203)
    env = FftEnv(dut)
    await env.reset()
    xforms = []
    for group in range(4):
        desc = random_desc(rng, 12, job=model_reorder.JOB_RANGE)
        desc.bin_start, desc.bin_count = 0, 4096
        xforms.append(random_xform(rng, 12, desc=desc))
        if group < 3:
            xforms += [random_xform(rng, 8, desc=random_desc(rng, 8, job=model_reorder.JOB_DOPPLER)) for _ in range(4)]
    run = await run_stream(env, xforms, label="range and Doppler")
    report_rate(dut, run)
    assert run.advance_low_after_start == 0, "ro_fft_advance dropped with a ready consumer"
