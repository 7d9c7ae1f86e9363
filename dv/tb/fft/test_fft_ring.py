"""Reorder ring, backpressure, reset and ECC"""

import numpy as np

import cocotb

from fft_env import FftEnv, Run, random_desc, random_ready, random_xform, run_held, run_stream, stalled_ready, windowed
from mrs_model import reorder as model_reorder

STALL_START = 6000
STALL_CYCLES = 12000
RESET_AFTER = 10000
INJECT_SINGLE = 1
INJECT_DOUBLE = 2


def window_stream(rng):
    """Range windows placed on the ring from address 0 after reset."""
    return [
        # ring 0 to 2,047
        random_xform(rng, 11, desc=random_desc(rng, 11, job=model_reorder.JOB_DOPPLER)),
        # ring 2,048 to 6,143, window 4,088 to 4,187 straddles the halves
        windowed(rng, 12, 2040, 100),
        # ring 6,144 to 2,047, window 8,144 to 51 straddles the ring end
        windowed(rng, 12, 2000, 100),
        # ring 2,048 to 3,071, window at the first bins
        windowed(rng, 10, 0, 17),
        # ring 3,072 to 3,583, window at the last bins
        windowed(rng, 9, 512 - 33, 33),
        windowed(rng, 3, 0, 8),
        windowed(rng, 12, 0, 1),
        # ring 7,688 to 3,591, last bin only, just past the ring end
        windowed(rng, 12, 4095, 1),
        windowed(rng, 12, 0, 4096),
        windowed(rng, 5, 31, 1),
    ]


@cocotb.test()
async def test_range_windows(dut):
    """Windows across the halves, across the ring end, and at the first and last bins."""
    rng = np.random.default_rng(401)
    env = FftEnv(dut)
    await env.reset()
    await run_stream(env, window_stream(rng), label="windows, ready")

    # repeat with the consumer stalling at random
    await env.reset()
    await run_stream(env, window_stream(rng), ready=random_ready(rng, 200_000, 0.5), label="windows, backpressure")


@cocotb.test()
async def test_backpressure_hold(dut):
    """A long consumer stall fills the ring and holds the FFT, then everything drains."""
    rng = np.random.default_rng(402)
    env = FftEnv(dut)
    await env.reset()
    sizes = [11, 12, 10, 12, 8, 8, 9, 12, 3, 4, 12, 6]
    xforms = [random_xform(rng, n) for n in sizes]
    await run_held(env, xforms, stalled_ready(200_000, STALL_START, STALL_CYCLES), "stall", "stall")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during traffic drops everything, and a stream started right after it is exact."""
    rng = np.random.default_rng(403)
    env = FftEnv(dut)
    await env.reset()
    xforms = [random_xform(rng, n) for n in [12, 9, 11, 3, 12, 10]]
    interrupted = Run(env, xforms, ready=random_ready(rng, 200_000, 0.7), label="interrupted")
    interrupted.start()
    await env.idle(RESET_AFTER)
    dut._log.info("asserting reset after %d cycles, %d outputs seen", RESET_AFTER, len(interrupted.words))
    assert interrupted.words, "no output before the reset"

    # discard the interrupted stream and check the outputs stay low in reset
    await env.assert_reset_now()
    interrupted.stop()
    await env.reset(cycles=6)
    fresh = [random_xform(rng, n) for n in [8, 12, 3, 10, 4]]
    await run_stream(env, fresh, label="after reset")


@cocotb.test()
async def test_ecc_inject(dut):
    """A single-bit error is corrected and counted, a double-bit error is flagged and counted."""
    rng = np.random.default_rng(404)
    env = FftEnv(dut)
    await env.reset()

    def doppler(n):
        return random_xform(rng, n, desc=random_desc(rng, n, job=model_reorder.JOB_DOPPLER))

    # the ring is idle, so the next write is stream position 0, which is bin 0
    await run_stream(env, [doppler(8)], label="before injection")
    await env.pulse_inject(INJECT_SINGLE)
    await run_stream(env, [doppler(9), doppler(4)], label="single error", ecc_single=1)

    await env.pulse_inject(INJECT_DOUBLE)
    flagged = doppler(9)
    flagged.double_error_bins = {0}
    await run_stream(env, [flagged, doppler(3)], label="double error", ecc_double=1)

    await env.pulse_inject(INJECT_SINGLE | INJECT_DOUBLE)
    flagged = doppler(6)
    flagged.double_error_bins = {0}
    await run_stream(env, [flagged], label="both requested", ecc_double=1)

    await run_stream(env, [doppler(7)], label="after injection")
