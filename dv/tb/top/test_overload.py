"""Frames faster than post-processing"""

import statistics
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from angle_env import angle_profile, dense_chirps, grid_cfar, grid_targets, linear_array, random_calibration
from frame_env import virtual_channels
from mrs_model import range_path as rp
from overload_env import OverloadEnv, at_period, chirp_span, post_period, range_period
from test_frame_period import PERIOD_PROFILE, period_frames
from test_range_reset import first_cycle_read
from top_env import RESET_VALUES, FrameStart, report, seed_for

# Four lanes, two TX slots, 32 points, 16 loops and 32 kept bins, A = 8, groups of 8 chirps
DENSE = angle_profile(lane_mask=0x000F, log_size=5, tx_slots=2, log_loops=4, bin_start=0, bin_count=32,
                      group_chirps=8, group_count=4, range_out_shift=3, doppler_out_shift=2, azimuth_log_size=3,
                      azimuth_out_shift=3, elevation_out_shift=0, cfar=grid_cfar())
RANGE_ONLY = replace(DENSE, post_enable=False, angle_enable=False)
AMPLITUDE = 250.0
VALID_GAP = 8
CHIRP_DELAY = 12

# Frame periods: back to back, and one between that and the shortest post-processing period
BACK_TO_BACK = 64
MIDDLE_PERIOD = 12_000
WRITE_LATENCY = (0, 64)
READ_LATENCY = (0, 64)
DRAIN_CYCLES = 80_000
FRAMES = 5

# Frames below the shortest period, as fast as their chirps allow
BELOW_PERIOD = 2400
BELOW_FRAMES = 10

# Reset after the third frame of a run below the shortest period
RESET_FRAMES = 6
RESET_AT_FRAME = 3
RESET_LOW_CYCLES = 3


def dense_frames(env, profile, count, array_map):
    """Return frames of grid targets, each with its own noise and phases."""
    frames = []
    for _ in range(count):
        targets = grid_targets(env.rng, profile)
        frames.append([FrameStart(64)] + dense_chirps(env.rng, profile, targets, AMPLITUDE, array_map,
                                                      gap=VALID_GAP, chirp_delay=CHIRP_DELAY))
    return frames


def periods(frames, profile):
    span = chirp_span(frames[0])
    return {"back to back": span + BACK_TO_BACK, "middle": MIDDLE_PERIOD}, span


async def wait_idle(env, cycles, label):
    """Wait until STATUS shows no live frame, or fail after cycles."""
    start = env.cycles()
    while await env.read(rp.REG_STATUS) & 0xF:
        if env.cycles() - start > cycles:
            raise AssertionError(f"{label}: frames still live after {cycles} cycles")
        await env.clock_cycles(512)
    env.progress(f"{label}: no live frame {env.cycles() - start} cycles after the last chirp")


def post_rate(env, timeline, label):
    """Print the completed count and check it against the post-processing times that fit in the run."""
    times = [timeline.header_responses[number] - timeline.first_reads[number] for number in timeline.slots.completed]
    if len(times) < 2:
        return [f"{label}: only {len(times)} frames completed"]
    typical = statistics.median(times)
    first = min(cycle for cycle in timeline.first_reads.values() if cycle is not None)
    run = max(timeline.header_responses[number] for number in timeline.slots.completed) - first
    fit = int(run // typical)
    env.progress(f"{label}: {len(times)} frames completed in {run} cycles of post-processing, each took {min(times)} "
                 f"to {max(times)} cycles (median {typical}), {fit} whole post-processing times fit")
    if len(times) < fit - 1:
        return [f"{label}: {len(times)} frames completed, {fit} post-processing times fit in the run"]
    return []


async def run_dense(dut, period_name, label, count=FRAMES, profile=DENSE, build=dense_frames, records=None):
    """Frames with the angle pass and long lists at a period between the minimum range and post-processing periods.

    build(env, profile, count, array_map) returns the frames, and records is
    the list length that the post-processing period is estimated with, a
    record for each grid target when None.
    """
    env = OverloadEnv(dut, seed_for(label))
    await env.reset()
    env.memory.latency = WRITE_LATENCY
    env.reader.latency = READ_LATENCY
    channels = virtual_channels(profile)
    array_map = linear_array(channels, 1 << profile.azimuth_log_size)
    frames = build(env, profile, count, array_map)
    choices, span = periods(frames, profile)
    period = choices[period_name]
    at_period(frames, period)
    minimum = range_period(profile, WRITE_LATENCY[1])
    records = len(grid_targets(env.rng, profile)) if records is None else records
    estimate = post_period(profile, records, READ_LATENCY[1], WRITE_LATENCY[1])
    env.progress(f"{label}: frames {period} cycles apart ({span} of chirps), minimum range period {minimum}, "
                 f"post-processing period {estimate} with a record for each target")
    errors = []
    if not minimum < period < estimate:
        errors.append(f"stimulus: period {period} is not between {minimum} and {estimate}")
    env.start_watchdog(count * period + DRAIN_CYCLES, label)
    await env.start_frames(profile, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN,
                           calibration=random_calibration(env.rng), array_map=array_map)
    await env.play_segment([event for events in frames for event in events])
    await wait_idle(env, DRAIN_CYCLES, label)

    # Decide every frame-start from the bus, then check every frame against its outcome
    timeline = env.resolve(frames, profile)
    slots = timeline.slots
    errors += env.check_outcomes(timeline)
    errors += env.check_memory_by_slot(timeline)
    errors += await env.check_counters_by_slot(timeline)
    errors += env.check_reads(slots.completed)
    for number in slots.completed:
        env.progress(f"frame {number}: slot {slots.frames[number].slot}, {len(env.result(number).records)} records, "
                     f"list base {env.list_base_of(number):#x}")
    dropped = await env.read(rp.REG_CHIRPS_DROPPED)
    cause = await env.read(rp.REG_DROP_CAUSE)
    if dropped or cause:
        errors.append(f"CHIRPS_DROPPED {dropped} and DROP_CAUSE {cause:#x}, no chirp may be dropped")
    if slots.refused:
        errors.append(f"frames {slots.refused} not taken, none may be refused above the minimum range period")
    if not slots.aborted:
        errors.append("stimulus: no frame was aborted, so the run never overloaded post-processing")
    errors += post_rate(env, timeline, label)
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_overload_back_to_back(dut):
    """Angle pass and long lists, frames back to back: no drop, completed frames exact, aborts as the rule says."""
    await run_dense(dut, "back to back", "overload back to back")


@cocotb.test()
async def test_overload_middle(dut):
    """The same with frames 12,000 cycles apart."""
    await run_dense(dut, "middle", "overload middle")


@cocotb.test()
async def test_overload_range_only(dut):
    """Range-only frames at both periods: every frame done, no header, no abort."""
    label = "overload range-only"
    env = OverloadEnv(dut, seed_for(label))
    await env.reset()
    env.memory.latency = WRITE_LATENCY
    array_map = linear_array(DENSE.channels, 1 << DENSE.azimuth_log_size)
    frames = dense_frames(env, RANGE_ONLY, FRAMES, array_map)
    choices, span = periods(frames, RANGE_ONLY)
    half = FRAMES // 2
    at_period(frames[:half + 1], choices["back to back"])
    at_period(frames[half:], choices["middle"])
    env.progress(f"{label}: {half} frames {choices['back to back']} cycles apart, then {FRAMES - half} frames "
                 f"{choices['middle']} apart, minimum range period {range_period(RANGE_ONLY, WRITE_LATENCY[1])}")
    env.start_watchdog(FRAMES * choices["middle"] + DRAIN_CYCLES, label)
    await env.start_frames(RANGE_ONLY, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.play_segment([event for events in frames for event in events])
    await wait_idle(env, DRAIN_CYCLES, label)

    timeline = env.resolve(frames, RANGE_ONLY)
    slots = timeline.slots
    errors = env.check_outcomes(timeline)
    errors += env.check_memory_by_slot(timeline)
    errors += await env.check_counters_by_slot(timeline)
    done = await env.read(rp.REG_FRAMES_DONE)
    if done != FRAMES or slots.completed != list(range(FRAMES)):
        errors.append(f"FRAMES_DONE {done}, model completes {slots.completed}, every one of {FRAMES} frames expected")
    if slots.aborted or slots.refused:
        errors.append(f"frames aborted {slots.aborted} and not taken {slots.refused}, none expected")
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_overload_below(dut):
    """Frames below the minimum range period: each frame-start taken, aborting a waiting frame, or refused."""
    label = "overload below"
    env = OverloadEnv(dut, seed_for(label))
    await env.reset()
    frames, _ = period_frames(env.rng, PERIOD_PROFILE, BELOW_FRAMES, BELOW_PERIOD)
    minimum = range_period(PERIOD_PROFILE)
    env.progress(f"{label}: frames {BELOW_PERIOD} cycles apart, minimum range period {minimum}")
    errors = [] if BELOW_PERIOD < minimum else [f"stimulus: period {BELOW_PERIOD} is not below {minimum}"]
    env.start_watchdog(BELOW_FRAMES * BELOW_PERIOD + DRAIN_CYCLES, label)
    await env.start_frames(PERIOD_PROFILE, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.play_segment([event for events in frames for event in events])
    await wait_idle(env, DRAIN_CYCLES, label)

    timeline = env.resolve(frames, PERIOD_PROFILE)
    slots = timeline.slots
    errors += env.check_outcomes(timeline)
    errors += env.check_memory_by_slot(timeline)
    errors += await env.check_counters_by_slot(timeline)
    if not (slots.completed and slots.aborted and slots.refused):
        errors.append(f"stimulus: completed {slots.completed}, aborted {slots.aborted} and not taken {slots.refused}, "
                      "each should occur")
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_overload_reset(dut):
    """Reset in an overloaded run, an APB read in the first cycle after it, then a clean frame as the model."""
    label = "overload reset"
    env = OverloadEnv(dut, seed_for(label))
    await env.reset()
    frames, _ = period_frames(env.rng, PERIOD_PROFILE, RESET_FRAMES, BELOW_PERIOD)
    env.start_watchdog(RESET_FRAMES * BELOW_PERIOD + DRAIN_CYCLES, label)
    await env.start_frames(PERIOD_PROFILE, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    player = cocotb.start_soon(env.play_segment([event for events in frames for event in events]))

    # Reset while frames wait, range runs and a Doppler pass reads
    while len(env.frame_starts) <= RESET_AT_FRAME:
        await env.clock_cycles(64)
    await env.clock_cycles(BELOW_PERIOD // 2)
    status = await env.read(rp.REG_STATUS)
    env.progress(f"reset at cycle {env.cycles()}, STATUS {status:#x}, {len(env.bus.ar_log)} read bursts so far")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    player.cancel()
    for _ in range(RESET_LOW_CYCLES):
        await FallingEdge(dut.clk)
    value, errors = await first_cycle_read(env, rp.REG_ID)
    if value != RESET_VALUES[rp.REG_ID]:
        errors.append(f"first-cycle read of ID returned {value}")
    for address in (rp.REG_FRAME_NUMBER, rp.REG_STATUS, 0x240, 0x028):
        seen, slave_error = await env.access(address)
        if slave_error or seen != RESET_VALUES.get(address, 0):
            errors.append(f"{address:#05x} reads {seen:#x} (PSLVERR {slave_error}) after reset")

    # Run one clean frame on fresh memory
    env.bus.start()
    env.model.reset()
    env.memory.fill(env.rng)
    env.fill = env.memory.words().copy()
    clean, _ = period_frames(env.rng, PERIOD_PROFILE, 1, BELOW_PERIOD)
    await env.start_frames(PERIOD_PROFILE, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.play_segment(clean[0])
    await wait_idle(env, DRAIN_CYCLES, label)
    timeline = env.resolve(clean, PERIOD_PROFILE)
    errors += env.check_outcomes(timeline)
    errors += env.check_memory_by_slot(timeline)
    errors += await env.check_counters_by_slot(timeline)
    placed = timeline.slots.frames.get(0)
    if timeline.slots.completed != [0] or placed.slot != 0 or placed.list_index != 0:
        errors.append(f"clean frame: completed {timeline.slots.completed}, slot and list index "
                      f"{placed and (placed.slot, placed.list_index)}, expected frame 0 in slot 0 and list base 0")
    env.stop_watchdog()
    report(errors, label)
