"""Bit-exact transforms at every size"""

import numpy as np

import cocotb

from fft_env import FftEnv, random_ready, random_xform, run_stream


def all_sizes(rng):
    """Draw a shuffled mix of every size, with few large transforms."""
    sizes = []
    for n in range(3, 13):
        sizes += [n] * (3 if n <= 9 else 2 if n <= 11 else 1)
    rng.shuffle(sizes)
    return [random_xform(rng, n, gap=int(rng.integers(0, 4)) * int(rng.random() < 0.3)) for n in sizes]


@cocotb.test()
async def test_exact_all_sizes(dut):
    """Random data, schedules and descriptors at every size, consumer always ready."""
    rng = np.random.default_rng(101)
    env = FftEnv(dut)
    await env.reset()
    run = await run_stream(env, all_sizes(rng), watch_fft=True, label="all sizes")
    run.check_fft()


@cocotb.test()
async def test_exact_all_sizes_backpressure(dut):
    """Random data at every size with a consumer that is ready 60 % of cycles."""
    rng = np.random.default_rng(102)
    env = FftEnv(dut)
    await env.reset()
    xforms = all_sizes(rng)
    ready = random_ready(rng, 200_000, 0.6)
    run = await run_stream(env, xforms, ready=ready, label="all sizes, backpressure")
    dut._log.info("input stalled for %d cycles", run.advance_low_while_driving)


def boundary_changes(rng):
    """Back-to-back transforms whose size and schedule change at every boundary."""
    sizes = [12, 3, 12, 4, 11, 4, 9, 10, 5, 6, 3, 3, 7, 8, 12]
    schedules = [
        [0, 0, 0, 0, 0, 1, 1],
        [2, 2, 2, 2, 2, 2, 2],
        [1, 0, 0, 0, 0, 0, 0],
        [0, 0, 0, 0, 1, 0, 2],
        [0, 1, 1, 1, 1, 1, 0],
        [3, 3, 3, 3, 3, 3, 3],
        [0, 0, 2, 0, 0, 0, 0],
        [0, 0, 1, 1, 0, 0, 1],
        [2, 2, 2, 2, 0, 0, 0],
        [0, 0, 0, 1, 1, 0, 0],
        [0, 0, 0, 0, 0, 0, 1],
        [0, 0, 0, 0, 0, 1, 0],
        [1, 1, 1, 0, 2, 2, 2],
        [0, 0, 3, 0, 1, 0, 0],
        [0, 0, 0, 0, 0, 0, 0],
    ]
    return [random_xform(rng, n, schedule=schedule) for n, schedule in zip(sizes, schedules)]


@cocotb.test()
async def test_size_change_at_boundary(dut):
    """A new size and schedule start in the advancing cycle after the previous last sample."""
    rng = np.random.default_rng(103)
    env = FftEnv(dut)
    await env.reset()
    run = await run_stream(env, boundary_changes(rng), watch_fft=True, label="boundaries, ready")
    run.check_fft()
    gaps = run.transform_gaps()
    dut._log.info("idle input cycles between transforms: max %d", max(gaps))

    # repeat with the consumer stalling at random
    await env.reset()
    ready = random_ready(rng, 200_000, 0.5)
    await run_stream(env, boundary_changes(rng), ready=ready, label="boundaries, backpressure")
