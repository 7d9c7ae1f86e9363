"""Reduced build of the flow proofs against the model"""

import numpy as np

import cocotb

from fft_env import (gapped_xforms, random_desc, random_ready, random_xform, run_held, run_stream, run_windows,
                     stalled_ready, start_build, windowed)
from mrs_model import reorder as model_reorder

LOG_MAX_SIZE = 4
RING_ENTRIES = 32
MIXED_TRANSFORMS = 240
STALL_START = 300
STALL_CYCLES = 900


async def start(dut):
    return await start_build(dut, LOG_MAX_SIZE, LOG_MAX_SIZE, RING_ENTRIES)


def mixed(rng, count):
    """Draw 8- and 16-point transforms with random jobs, windows and gaps."""
    return gapped_xforms(rng, rng.integers(3, LOG_MAX_SIZE + 1, count))


def window_stream(rng):
    """Range windows placed on the 32-entry ring from address 0 after reset."""
    return [
        # ring 0 to 7
        random_xform(rng, 3, desc=random_desc(rng, 3, job=model_reorder.JOB_DOPPLER)),
        # ring 8 to 23, window 14 to 17 straddles the halves
        windowed(rng, 4, 6, 4),
        # ring 24 to 7, window 30 to 1 straddles the ring end
        windowed(rng, 4, 6, 4),
        # ring 8 to 15, first bin only
        windowed(rng, 3, 0, 1),
        # ring 16 to 31, whole transform
        windowed(rng, 4, 0, 16),
        # ring 0 to 15, last bin only
        windowed(rng, 4, 15, 1),
        # ring 16 to 23, window 23 to 24 of the ring's second pass
        windowed(rng, 3, 7, 1),
        # ring 24 to 7, window 28 to 3 straddles the ring end again
        windowed(rng, 4, 4, 8),
        # ring 8 to 23, window 9 to 22 straddles the halves again
        windowed(rng, 4, 1, 14),
        windowed(rng, 3, 0, 8),
    ]


@cocotb.test()
async def test_reduced_exact(dut):
    """Mixed 8- and 16-point transforms, FFT and reorder output bit-exact, consumer always ready."""
    rng = np.random.default_rng(501)
    env = await start(dut)
    run = await run_stream(env, mixed(rng, MIXED_TRANSFORMS), watch_fft=True, label="reduced, ready")
    run.check_fft()


@cocotb.test()
async def test_reduced_backpressure(dut):
    """Mixed transforms with a consumer that is ready 40 % of cycles."""
    rng = np.random.default_rng(502)
    env = await start(dut)
    ready = random_ready(rng, 100_000, 0.4)
    await run_held(env, mixed(rng, MIXED_TRANSFORMS), ready, "reduced, backpressure", "consumer", watch_fft=True)


@cocotb.test()
async def test_reduced_windows(dut):
    """Windows across the ring halves and the ring end, over several passes of the ring."""
    rng = np.random.default_rng(503)
    env = await start(dut)
    await run_windows(env, rng, window_stream, "reduced windows", watch_fft=True)


@cocotb.test()
async def test_reduced_stall(dut):
    """A long consumer stall fills the ring and holds the FFT, then everything drains."""
    rng = np.random.default_rng(504)
    env = await start(dut)
    ready = stalled_ready(100_000, STALL_START, STALL_CYCLES)
    await run_held(env, mixed(rng, 60), ready, "reduced, stall", "stall")
