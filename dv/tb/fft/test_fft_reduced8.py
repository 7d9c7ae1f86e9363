"""Reduced reorder build of the flow proof against the model"""

import numpy as np

import cocotb

from fft_env import gapped_xforms, random_ready, run_held, run_stream, run_windows, stalled_ready, start_build, windowed

LOG_MAX_SIZE = 4
RING_LOG_MAX_SIZE = 3
RING_ENTRIES = 16
TRANSFORMS = 240
STALL_START = 200
STALL_CYCLES = 600
WRAP_REPORT = 5


async def start(dut):
    return await start_build(dut, LOG_MAX_SIZE, RING_LOG_MAX_SIZE, RING_ENTRIES)


def eight_point(rng, count):
    """Draw 8-point transforms with random jobs, windows and gaps."""
    return gapped_xforms(rng, [3] * count)


def window_stream(rng):
    """Range windows at the first, middle and last bins, over several passes of the ring."""
    windows = [(3, 2), (0, 1), (7, 1), (0, 8), (2, 5), (4, 4), (1, 3), (6, 2)]
    return [windowed(rng, 3, start, count) for start, count in windows * 3]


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
    await run_held(env, eight_point(rng, TRANSFORMS), ready, "8-point, backpressure", "consumer")


@cocotb.test()
async def test_reduced8_windows(dut):
    """Windows across the transform halves and at both ends, ready and stalling."""
    rng = np.random.default_rng(603)
    env = await start(dut)
    await run_windows(env, rng, window_stream, "8-point windows")


@cocotb.test()
async def test_reduced8_stall(dut):
    """A long consumer stall fills the ring and holds the FFT, then everything drains."""
    rng = np.random.default_rng(604)
    env = await start(dut)
    ready = stalled_ready(100_000, STALL_START, STALL_CYCLES)
    await run_held(env, eight_point(rng, 60), ready, "8-point, stall", "stall")
