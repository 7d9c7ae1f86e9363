"""Reduced build of the flow proofs against the model"""

import numpy as np

import cocotb

from fft_env import FftEnv, random_desc, random_ready, random_xform, run_stream
from mrs_model import reorder as model_reorder

LOG_MAX_SIZE = 4
RING_ENTRIES = 32
MIXED_TRANSFORMS = 240
STALL_START = 300
STALL_CYCLES = 900


async def start(dut):
    """Reset and check that the simulator holds the build of the proofs."""
    env = FftEnv(dut)
    await env.reset()
    assert env.log_max_size == LOG_MAX_SIZE, f"build of {1 << env.log_max_size} points"
    assert env.ring_log_max_size == LOG_MAX_SIZE, f"reorder of {1 << env.ring_log_max_size} points"
    assert env.ring_entries == RING_ENTRIES, f"build with {env.ring_entries} ring entries"
    return env


def mixed(rng, count):
    """Draw 8- and 16-point transforms with random jobs, windows and gaps."""
    sizes = rng.integers(3, LOG_MAX_SIZE + 1, count)
    return [random_xform(rng, int(n), gap=int(rng.integers(0, 4)) * int(rng.random() < 0.2)) for n in sizes]


def windowed(rng, n, bin_start, bin_count):
    desc = random_desc(rng, n, job=model_reorder.JOB_RANGE)
    desc.bin_start, desc.bin_count = bin_start, bin_count
    return random_xform(rng, n, desc=desc)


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
    run = await run_stream(env, mixed(rng, MIXED_TRANSFORMS), ready=ready, watch_fft=True,
                           label="reduced, backpressure")
    run.check_fft()
    dut._log.info("input stalled for %d cycles", run.advance_low_while_driving)
    assert run.advance_low_while_driving_after_start > 0, "the consumer never held the FFT"


@cocotb.test()
async def test_reduced_windows(dut):
    """Windows across the ring halves and the ring end, over several passes of the ring."""
    rng = np.random.default_rng(503)
    env = await start(dut)
    run = await run_stream(env, window_stream(rng), watch_fft=True, label="reduced windows, ready")
    run.check_fft()

    # repeat with the consumer stalling at random
    await env.reset()
    ready = random_ready(rng, 100_000, 0.5)
    await run_stream(env, window_stream(rng), ready=ready, label="reduced windows, backpressure")


@cocotb.test()
async def test_reduced_stall(dut):
    """A long consumer stall fills the ring and holds the FFT, then everything drains."""
    rng = np.random.default_rng(504)
    env = await start(dut)
    ready = np.ones(100_000, dtype=np.int64)
    ready[STALL_START : STALL_START + STALL_CYCLES] = 0
    run = await run_stream(env, mixed(rng, 60), ready=ready, label="reduced, stall")
    dut._log.info(
        "ro_fft_advance low for %d cycles while input was pending", run.advance_low_while_driving_after_start
    )
    assert run.advance_low_while_driving_after_start > 0, "the stall never held the FFT"
