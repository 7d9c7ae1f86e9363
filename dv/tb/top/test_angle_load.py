"""Long angle pass under range load"""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import First, Timer

from angle_env import (READ_LATENCY_CYCLES, AngleBusMonitor, HoldMonitor, angle_profile, dense_chirps, grid_cfar,
                       grid_targets, linear_array, log_angle, random_calibration, range_load)
from frame_env import FrameEnv, check_frames, expected_irq, random_targets
from mrs_model import range_path as rp
from top_env import CLOCK_PERIOD_PS, FrameStart, report, seed_for

LOAD = 0.80
CHIRP_DELAY = 6
VALID_GAP = 10
FIRST_GAP = 4
AMPLITUDE = 250.0
NEXT_AMPLITUDE = 200.0
NEXT_TARGETS = 3
NEXT_SNR_DB = (25.0, 30.0)

# The pipelines are never held: only a full reorder ring holds one, and
# neither the cube writer nor the angle unit stalls while AW and W never do.
HOLD_BOUND_CYCLES = 0

DENSE_CFAR = grid_cfar()


@dataclass
class LoadCase:
    """A dense frame and the next frame that runs its range transforms during the angle pass."""

    dense: object
    following: object
    minimum_records: int


def load_case(log_size, log_loops, bin_count, next_log_loops, minimum_records):
    lanes = 0xFFFF
    chirps = 1 << log_loops
    group = min(chirps, (1 << 14) // (16 << log_size))
    dense = angle_profile(lane_mask=lanes, log_size=log_size, tx_slots=1, log_loops=log_loops, bin_start=0,
                          bin_count=bin_count, group_chirps=group, group_count=chirps // group,
                          range_out_shift=log_size - 2, doppler_out_shift=2, azimuth_log_size=4,
                          azimuth_out_shift=4 if log_size > 6 else 3, elevation_out_shift=0, cfar=DENSE_CFAR)
    chirps = 1 << next_log_loops
    following = angle_profile(lane_mask=lanes, log_size=log_size, tx_slots=1, log_loops=next_log_loops,
                              bin_start=8, bin_count=16, group_chirps=group, group_count=chirps // group,
                              range_out_shift=log_size - 2, doppler_out_shift=2, azimuth_log_size=4,
                              azimuth_out_shift=3, elevation_out_shift=0)
    return LoadCase(dense, following, minimum_records)


SHORT = load_case(log_size=6, log_loops=5, bin_count=32, next_log_loops=6, minimum_records=200)
FULL = load_case(log_size=7, log_loops=6, bin_count=80, next_log_loops=7, minimum_records=1000)


def cycle_budget(case):
    dense, following = case.dense, case.following
    chirp = CHIRP_DELAY + FIRST_GAP + VALID_GAP * (dense.points - 1)
    doppler = dense.bin_count * dense.channels * dense.loops // 2
    records = len(range(2, dense.bin_count - 1, 2)) * dense.loops // 2
    return (dense.positions + following.positions) * chirp + 2 * doppler + 400 * records + 200_000


async def start_dense(dut, case, name, label, budget):
    """Reset with 1 us reads and up to 400 cycles of write latency, start the dense profile and return the set-up."""
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(budget, label)
    angle_bus = AngleBusMonitor(dut, case.dense.cube_bytes())
    env.memory.latency = (0, 400)
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    array_map = linear_array(case.dense.channels, 1 << case.dense.azimuth_log_size)
    await env.start_frames(case.dense, calibration=random_calibration(env.rng), array_map=array_map)
    return env, angle_bus, array_map


async def play_dense(env, case, angle_bus, array_map, gap, errors):
    """Play the dense frame 0, commit the next profile and wait for frame 0's first gather.

    Return the cycle of the gather and frame 0's record count.
    """
    targets = grid_targets(env.rng, case.dense)
    env.progress(f"frame 0: {len(targets)} targets, K {case.dense.bin_count}, L {case.dense.loops}, "
                 f"V {case.dense.channels}, A {1 << case.dense.azimuth_log_size}")
    await env.run([FrameStart(64)] + dense_chirps(env.rng, case.dense, targets, AMPLITUDE, array_map, gap=gap,
                                                  chirp_delay=CHIRP_DELAY))
    records = len(env.result(0).records)
    env.progress(f"frame 0: the model lists {records} records")
    if records < case.minimum_records:
        errors.append(f"stimulus: frame 0 lists {records} records, at least {case.minimum_records} wanted")

    # Commit frame 1, which starts during the angle pass
    await env.set_profile(case.following)
    limit = case.dense.bin_count * case.dense.channels * case.dense.loops + 40_000
    await First(angle_bus.first_gather.wait(), Timer(limit * CLOCK_PERIOD_PS, unit="ps"))
    if not angle_bus.first_gather.is_set():
        raise AssertionError(f"no angle gather within {limit} cycles of frame 0's last chirp")
    return env.cycles(), records


async def play_following(env, case, array_map, gap):
    """Play frame 1 of the case, and return the cycle at which its last chirp was played."""
    targets = random_targets(env.rng, case.following, NEXT_TARGETS, NEXT_SNR_DB, offset=0.0)
    await env.run([FrameStart(32)] + dense_chirps(env.rng, case.following, targets, NEXT_AMPLITUDE, array_map,
                                                  gap=gap, chirp_delay=CHIRP_DELAY))
    return env.cycles()


async def run_load(dut, case, label):
    env, angle_bus, array_map = await start_dense(dut, case, label, label, cycle_budget(case))
    holds = HoldMonitor(dut)
    holds.start()
    load = range_load(case.following, VALID_GAP, CHIRP_DELAY, FIRST_GAP)
    errors = []

    # Frame 0: a target every other bin in range and Doppler, then frame 1 at 80 % of the pipelines
    angle_start, records = await play_dense(env, case, angle_bus, array_map, VALID_GAP, errors)
    env.progress(f"angle pass of frame 0 started at cycle {angle_start}; frame 1 now runs range at "
                 f"{100 * load:.1f} % load (16 lanes, a valid every {VALID_GAP} cycles)")
    range_end = await play_following(env, case, array_map, VALID_GAP)
    await env.wait_frames_done(2, cycle_budget(case), label)

    # Check both frames bit-exact, then the drops, holds and overlap
    errors += await check_frames(env, [0, 1], 0, irq_numbers=[0])
    log_angle(env, 0)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0, 1]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0, 1]):#x}")
    dropped = await env.read(rp.REG_CHIRPS_DROPPED)
    if dropped:
        errors.append(f"CHIRPS_DROPPED {dropped}, expected 0")
    holds.stop()
    for pipe in range(2):
        env.progress(f"pipeline {pipe}: longest hold {holds.longest[pipe]} cycles (ending at cycle "
                     f"{holds.longest_end[pipe]}), {holds.held[pipe]} held cycles in all, bound {HOLD_BOUND_CYCLES}")
        if holds.longest[pipe] > HOLD_BOUND_CYCLES:
            errors.append(f"pipeline {pipe} held for {holds.longest[pipe]} cycles in a row, bound "
                          f"{HOLD_BOUND_CYCLES}")

    # Measure the angle pass of frame 0
    rate, span = angle_bus.throughput(angle_start, records)
    if rate is None:
        errors.append(f"angle pass not measured: {len(angle_bus.records)} record writes seen")
    else:
        overlap = min(range_end, angle_start + span) - angle_start
        env.progress(f"angle pass: {records} detections in {span} cycles, {rate:.2f} detections per microsecond "
                     f"at V {case.dense.channels}, A {1 << case.dense.azimuth_log_size}, one row, read latency "
                     f"{READ_LATENCY_CYCLES} cycles; frame 1's range ran for {100 * overlap / span:.0f} % of it")
    angle_bus.stop()
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_angle_load(dut):
    """About 240 detections in the angle pass while the next frame runs range at 80 % load."""
    await run_load(dut, SHORT, "angle_load")


@cocotb.test()
async def test_angle_rate(dut):
    """The same dense frame alone: angle pass throughput with no range load."""
    case = SHORT
    env = FrameEnv(dut, seed_for("angle_rate"))
    await env.reset()
    env.start_watchdog(cycle_budget(case), "angle rate")
    angle_bus = AngleBusMonitor(dut, case.dense.cube_bytes())
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    array_map = linear_array(case.dense.channels, 1 << case.dense.azimuth_log_size)
    await env.start_frames(case.dense, calibration=random_calibration(env.rng), array_map=array_map)
    targets = grid_targets(env.rng, case.dense)
    events = [FrameStart(64)] + dense_chirps(env.rng, case.dense, targets, AMPLITUDE, array_map, gap=VALID_GAP,
                                             chirp_delay=CHIRP_DELAY)
    await env.run(events)
    records = len(env.result(0).records)
    env.progress(f"frame 0: {len(targets)} targets, the model lists {records} records")
    await env.wait_frames_done(1, cycle_budget(case), "angle rate")
    errors = await check_frames(env, [0], 0)

    # Measure from the first gather to the last record
    rate, span = angle_bus.throughput(0, records)
    if rate is None:
        errors.append(f"angle pass not measured: {len(angle_bus.records)} record writes seen")
    else:
        env.progress(f"angle pass alone: {records} detections in {span} cycles, {rate:.2f} detections per "
                     f"microsecond at V {case.dense.channels}, A {1 << case.dense.azimuth_log_size}, one row, read "
                     f"latency {READ_LATENCY_CYCLES} cycles")
    angle_bus.stop()
    env.stop_watchdog()
    report(errors, "angle rate")
