"""Reduced reorder build of the flow proof against the model"""

import numpy as np

import cocotb

from fft_env import FftEnv, random_desc, random_ready, random_xform, run_stream
from mrs_model import reorder as model_reorder

LOG_MAX_SIZE = 4
RING_LOG_MAX_SIZE = 3
RING_ENTRIES = 16
TRANSFORMS = 240
STALL_START = 200
STALL_CYCLES = 600
WRAP_REPORT = 5


async def start(dut):
    """Reset and check that the simulator holds the build of the reorder proof."""
    env = FftEnv(dut)
    await env.reset()
    assert env.log_max_size == LOG_MAX_SIZE, f"build of {1 << env.log_max_size} points"
    assert env.ring_log_max_size == RING_LOG_MAX_SIZE, f"reorder of {1 << env.ring_log_max_size} points"
    assert env.ring_entries == RING_ENTRIES, f"build with {env.ring_entries} ring entries"
    return env


def eight_point(rng, count):
    """Draw 8-point transforms with random jobs, windows and gaps."""
    return [random_xform(rng, 3, gap=int(rng.integers(0, 4)) * int(rng.random() < 0.2)) for _ in range(count)]


def windowed(rng, bin_start, bin_count):
    desc = random_desc(rng, 3, job=model_reorder.JOB_RANGE)
    desc.bin_start, desc.bin_count = bin_start, bin_count
    return random_xform(rng, 3, desc=desc)


def window_stream(rng):
    """Range windows at the first, middle and last bins, over several passes of the ring."""
    windows = [(3, 2), (0, 1), (7, 1), (0, 8), (2, 5), (4, 4), (1, 3), (6, 2)]
    return [windowed(rng, start, count) for start, count in windows * 3]


@cocotb.test()
async def test_reduced8_exact(dut):
    """8-point transforms, FFT and reorder output bit-exact, consumer always ready."""
    rng = np.random.default_rng(601)
    env = await start(dut)
    run = await run_stream(env, eight_point(rng, TRANSFORMS), watch_fft=True, label="8-point, ready")
    run.check_fft()

    # report when the first transforms start to leave, the ring wraps with the third
    origin = run.taken_cycle[run.stream.first_slot[0]]
    for number in range(WRAP_REPORT):
        taken = run.taken_cycle[run.stream.first_slot[number]] - origin
        sent = run.accept_cycle[int(np.flatnonzero(run.expected.owner == number)[0])] - origin
        dut._log.info("transform %d: first sample taken at cycle %d, first output at cycle %d", number, taken, sent)


@cocotb.test()
async def test_reduced8_backpressure(dut):
    """8-point transforms with a consumer that is ready 40 % of cycles."""
    rng = np.random.default_rng(602)
    env = await start(dut)
    ready = random_ready(rng, 100_000, 0.4)
    run = await run_stream(env, eight_point(rng, TRANSFORMS), ready=ready, label="8-point, backpressure")
    assert run.advance_low_while_driving_after_start > 0, "the consumer never held the FFT"


@cocotb.test()
async def test_reduced8_windows(dut):
    """Windows across the transform halves and at both ends, ready and stalling."""
    rng = np.random.default_rng(603)
    env = await start(dut)
    await run_stream(env, window_stream(rng), label="8-point windows, ready")
    await env.reset()
    ready = random_ready(rng, 100_000, 0.5)
    await run_stream(env, window_stream(rng), ready=ready, label="8-point windows, backpressure")


@cocotb.test()
async def test_reduced8_stall(dut):
    """A long consumer stall fills the ring and holds the FFT, then everything drains."""
    rng = np.random.default_rng(604)
    env = await start(dut)
    ready = np.ones(100_000, dtype=np.int64)
    ready[STALL_START : STALL_START + STALL_CYCLES] = 0
    run = await run_stream(env, eight_point(rng, 60), ready=ready, label="8-point, stall")
    assert run.advance_low_while_driving_after_start > 0, "the stall never held the FFT"
