"""Frames at and below the shortest frame period"""

import copy
from dataclasses import dataclass, replace

import numpy as np

import cocotb

from angle_env import angle_profile, dense_chirps, grid_cfar, grid_targets, linear_array, random_calibration
from frame_env import FrameEnv, frame_profile, random_targets, scene_chirps
from mrs_model import angle as angle_model
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from period_env import (GRANT_AFTER_HEADER, NUM_SLOTS, PHASES, READ_SLOT_SLACK, PeriodMonitor,
                        interference_bound, post_period, range_period)
from sequence_env import check_sequence, range_regions
from top_env import ChirpStart, FrameStart, TopEnv, apply_events, report, seed_for

TARGETS = 2
SNR_DB = (22.0, 28.0)

# Frames of 16 chirps of 16 points on four lanes, K = 16, each about 2,400 cycles long at the shortest
PERIOD_PROFILE = frame_profile(lane_mask=0x0C03, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                               group_chirps=16, group_count=1)

# Four times the Doppler samples and the CFAR cells, 32 chirps of 32 points
LARGER_PROFILE = frame_profile(lane_mask=0x0C03, log_size=5, tx_slots=1, log_loops=5, bin_start=0, bin_count=32,
                               group_chirps=32, group_count=1)

# Eight lanes and two TX slots at 64 points, windowed, with CFAR windows of their own and slow memory
SLOW_PROFILE = frame_profile(lane_mask=0x00FF, log_size=6, tx_slots=2, log_loops=4, bin_start=8, bin_count=32,
                             group_chirps=4, group_count=8, range_out_shift=3, doppler_window_enable=True,
                             cfar=det.CfarSettings(doppler_window=det.Window(train=16, guard=4, rank=16),
                                                   range_window=det.Window(train=4, guard=1, rank=4)))
SLOW_MEMORY = (60, 100)

# Angle pass over a grid of targets, two waves of detection contexts
ANGLE_PROFILE = angle_profile(lane_mask=0x000F, log_size=5, tx_slots=2, log_loops=4, bin_start=0, bin_count=32,
                              group_chirps=8, group_count=4, range_out_shift=3, doppler_out_shift=2,
                              azimuth_log_size=3, azimuth_out_shift=3, elevation_out_shift=0, cfar=grid_cfar())
ANGLE_AMPLITUDE = 250.0
ANGLE_FRAMES = 3
ANGLE_SCENE_SEED = 11

# A calibration of zeros leaves every channel value 0, so no detection has an azimuth peak
FLAT_CALIBRATION = [angle_model.calibration_word(0, 0)] * angle_model.MAX_CHANNELS

# Noise frames with an ordered statistic of the smallest training cell and no offset, so that every
# local maximum of the map is a record. One group a frame and the gap between frames keep the next
# frame's range transforms out of the pass.
NOISE_WINDOW = det.Window(train=4, guard=1, rank=1, offset=0)
NOISE_PROFILE = frame_profile(lane_mask=0x0003, log_size=6, tx_slots=1, log_loops=5, bin_start=0, bin_count=64,
                              group_chirps=32, group_count=1,
                              cfar=det.CfarSettings(mode=det.MODE_ORDERED_STATISTIC, range_window=NOISE_WINDOW,
                                                    doppler_window=NOISE_WINDOW))
NOISE_FRAMES = 3
NOISE_GAP = 2000
NOISE_SLOW_MEMORY = (18, 18)

# Latencies at which the Doppler buffer's read slot saves no cycle in the noise frames, so that
# each pass takes its sum exactly: READ 16 and WRITE 13 with the memory's own cycles
NOISE_SLOT_MEMORY = (14, 11)

# Targets of each frame of the list length run, frames one at a time
LIST_TARGETS = (0, 1, 2, 3, 5, 8)

# The testbench memory adds its own cycles to the latency it is given
READ_CHANNEL_CYCLES = 2
WRITE_CHANNEL_CYCLES = 3

# Valids 8 cycles apart and a fixed gap before each chirp, so the period is exact
VALID_GAP = 8
FIRST_VALID_GAP = 2
CHIRP_GAP = 20

# Frames below both periods come as fast as their chirps allow
BELOW_PERIOD = 2400
BELOW_FRAMES = 10
DRAIN_CYCLES = 60_000

# Frames of each run at and below P_min
PERIOD_FRAMES = 5


@dataclass
class Case:
    """A profile with the memory latencies and list length that its period assumes."""

    label: str
    profile: object
    memory: tuple = (0, 0)
    detections: int = 0

    @property
    def read_latency(self):
        return self.memory[0] + READ_CHANNEL_CYCLES

    @property
    def write_latency(self):
        return self.memory[1] + WRITE_CHANNEL_CYCLES

    def shortest(self):
        return post_period(self.profile, self.read_latency, self.write_latency, interference_bound(self.profile),
                           self.detections)


SHORT_CASE = Case("16 points", PERIOD_PROFILE, detections=TARGETS)
LARGER_CASE = Case("32 points", LARGER_PROFILE, detections=TARGETS)
SLOW_CASE = Case("slow memory", SLOW_PROFILE, SLOW_MEMORY, detections=TARGETS)
ANGLE_CASE = Case("angle pass", ANGLE_PROFILE)
NOISE_CASE = Case("noise", NOISE_PROFILE)
NOISE_SLOW_CASE = Case("noise, slow memory", NOISE_PROFILE, NOISE_SLOW_MEMORY)
NOISE_SLOT_CASE = Case("noise, no read slot cycle", NOISE_PROFILE, NOISE_SLOT_MEMORY)


def chirp_cycles(profile):
    return profile.positions * (CHIRP_GAP + FIRST_VALID_GAP + (profile.points - 1) * VALID_GAP)


def period_frames(rng, profile, count, period, targets_each=None):
    """Return frames of scene chirps whose frame-starts are exactly period cycles apart, and their targets.

    targets_each gives the target count of each frame, TARGETS when None.
    """
    frames, scenes = [], []
    gap = period - chirp_cycles(profile)
    if gap < CHIRP_GAP:
        raise ValueError(f"a frame of {profile.positions} chirps needs more than {period} cycles")
    for number in range(count):
        targets = random_targets(rng, profile, TARGETS if targets_each is None else targets_each[number], SNR_DB)
        events = [FrameStart(gap)]
        for chirp in scene_chirps(rng, profile, targets):
            chirp.gaps[:] = VALID_GAP
            chirp.gaps[0] = FIRST_VALID_GAP
            events.append(ChirpStart(chirp, CHIRP_GAP))
        frames.append(events)
        scenes.append(targets)
    return frames, scenes


def angle_scene(profile):
    """Return the chirps of one frame of grid targets, drawn from a fixed seed, and the array map."""
    array_map = linear_array(profile.channels, 1 << profile.azimuth_log_size)
    chirps = dense_chirps(np.random.default_rng(ANGLE_SCENE_SEED), profile,
                          grid_targets(np.random.default_rng(ANGLE_SCENE_SEED), profile), ANGLE_AMPLITUDE,
                          array_map, gap=VALID_GAP, chirp_delay=CHIRP_GAP)
    return chirps, array_map


def angle_span(profile):
    chirps, _ = angle_scene(profile)
    return sum(int(event.chirp.gaps.sum()) + event.delay for event in chirps)


def angle_frames(profile, count, period):
    """Return count copies of one frame of grid targets, so every frame has the same list length."""
    chirps, array_map = angle_scene(profile)
    span = angle_span(profile)
    if period - span < CHIRP_GAP:
        raise ValueError(f"a frame of {span} cycles of chirps does not fit a period of {period}")
    return [[FrameStart(period - span)] + copy.deepcopy(chirps) for _ in range(count)], array_map


def find_header(env, number):
    for base, header, _, _ in env.lists:
        if fm.unpack_header(header)["frame"] == number:
            return base, header
    return None, None


def check_range_cubes(env, profiles):
    """Compare the range cube regions with the range tiles of every modelled frame, in frame order."""
    expected = TopEnv.expected_image(env)
    actual = env.memory.words()
    errors = []
    for low, high in range_regions(profiles):
        wrong = [index for index in range(low // 4, high // 4) if expected[index] != actual[index]]
        for index in wrong[:4]:
            errors.append(f"range cube word {index * 4:#x} ({env.locate(index * 4)}): expected "
                          f"{int(expected[index]):#010x}, seen {int(actual[index]):#010x}")
        if len(wrong) > 4:
            errors.append(f"{len(wrong)} range cube words differ from {low:#x}")
    return errors


async def wait_idle(env, cycles, label):
    """Wait until no slot is live, or fail after cycles."""
    start = env.cycles()
    while await env.read(rp.REG_STATUS) & 0xF:
        if env.cycles() - start > cycles:
            raise AssertionError(f"{label}: frames still live after {cycles} cycles")
        await env.clock_cycles(256)
    env.progress(f"{label}: every slot idle {env.cycles() - start} cycles after the last frame")


async def play(env, case, label, frames, tables=None):
    """Play the frames with the period monitor, wait until every slot is idle, and return the monitor."""
    monitor = PeriodMonitor(env.dut)
    task = cocotb.start_soon(monitor.run())
    env.reader.latency = (case.memory[0], case.memory[0])
    env.memory.latency = (case.memory[1], case.memory[1])
    env.memory.back_to_back = True
    calibration, array_map = tables or (None, None)
    await env.start_frames(case.profile, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN,
                           calibration=calibration, array_map=array_map)
    env.progress(f"{label}: {len(frames)} frames")
    await env.play_segment([event for events in frames for event in events])
    await wait_idle(env, DRAIN_CYCLES + 4 * case.shortest(), label)
    task.cancel()
    monitor.last_valids.append(int(env.dut.u_post_monitor.monitor_last_valid.value))
    return monitor


def check_starts(monitor, count):
    """Check that every frame-start was taken by the slot rule, none refused and no waiting frame aborted."""
    errors = []
    if [start["number"] for start in monitor.starts] != list(range(count)):
        errors.append(f"frame-starts seen for frames {[start['number'] for start in monitor.starts]}")
    for start in monitor.starts:
        expected = monitor.expected(start)
        if not start["taken"] or start["aborted"] or (start["taken"], start["slot"], start["aborted"]) != expected:
            errors.append(f"frame {start['number']}: taken {start['taken']} in slot {start['slot']}, aborted "
                          f"{start['aborted']}, the rule gives {expected}")
    return errors


def header_response(env, number, since):
    """Return the cycle of the write response of a frame's list header, the first write to its list base from since."""
    base = env.list_base_of(number)
    for index, (cycle, address) in enumerate(env.bus.aw):
        if cycle >= since and address == base:
            return env.bus.response_cycle(index)
    return None


def check_passes(env, case, monitor, count, detections):
    """Check each pass against the formula with the latencies seen, and return the pass times and shortfalls.

    A pass whose Doppler samples no range transform delayed must take exactly
    what the formula gives with the latencies seen, up to the formula's own
    slack (the read slot and the spread of write latencies). With the angle
    pass, a pass that no range transform entered must take at most what the
    formula gives with the list length seen. Every pass must fit the formula
    with the bound of its range term. A pass is timed from its grant to the
    cycle in which the next frame can be granted, which must be h + 5 with h
    the write response of its list header at the ports. The shortfall of a
    pass held to the exact sum is the sum less its time, and None for the
    other passes.
    """
    profile, errors, times, shortfalls = case.profile, [], [], []
    bound = interference_bound(profile)
    for number in range(count):
        figures = monitor.passes.get(number)
        if figures is None:
            errors.append(f"frame {number}: no complete pass, phases seen {monitor.phases.get(number)}")
            continue
        header = header_response(env, number, figures.grant)
        if header is None or figures.phases["idle"] != header + GRANT_AFTER_HEADER:
            errors.append(f"frame {number}: a grant could come in cycle {figures.phases['idle']}, its list header was "
                          f"answered in cycle {header}, h + {GRANT_AFTER_HEADER} expected")
        low, high = figures.write_latency
        interference = figures.interference(profile)
        if figures.read_latency > case.read_latency or high > case.write_latency:
            errors.append(f"frame {number}: read latency {figures.read_latency} and write latency {high} exceed "
                          f"the {case.read_latency} and {case.write_latency} cycles of the period")
        if interference > bound:
            errors.append(f"frame {number}: range term {interference} above its bound {bound}")
        quiet = post_period(profile, figures.read_latency, high, 0, detections[number])
        limit = post_period(profile, figures.read_latency, high, bound, detections[number])
        slack = READ_SLOT_SLACK + 3 * (high - low)
        env.progress(f"frame {number}: post-processing {figures.time} cycles (Doppler pass "
                     f"{figures.phases['detect'] - figures.grant - 1}), read latency {figures.read_latency}, write "
                     f"latency {low} to {high}, {detections[number]} records, range samples {figures.range_samples} "
                     f"in the pass, Doppler samples {interference} cycles late, the formula gives {quiet} without "
                     f"range transforms and {limit} with the bound of I")
        shortfall = None
        if figures.time > limit:
            errors.append(f"frame {number}: post-processing took {figures.time} cycles, above the formula's {limit}")
        elif profile.angle_enable and sum(figures.range_samples) == 0:
            if quiet < figures.time:
                errors.append(f"frame {number}: post-processing took {figures.time} cycles, above the formula's "
                              f"{quiet}")
        elif not profile.angle_enable and interference == 0:
            shortfall = quiet - figures.time
            if not 0 <= shortfall <= slack:
                errors.append(f"frame {number}: post-processing took {figures.time} cycles, the formula gives {quiet} "
                              f"with its own slack of {slack}")
        times.append(figures.time)
        shortfalls.append(shortfall)
    return errors, times, shortfalls


def check_range_tails(env, case, monitor, count):
    """Check the cycles from each frame's last valid to its range end against P_range."""
    errors = []
    profile = case.profile

    # Take W as the largest transform of the frame before, which may be in post-processing
    largest = profile.loops
    if profile.angle_enable:
        largest = max(largest, 1 << profile.azimuth_log_size, 1 << profile.elevation_log_size)
    bound = range_period(profile, case.write_latency, largest)

    tails = []
    for number in range(count):
        seen = monitor.phases.get(number, {})
        end = seen.get("wait", seen.get("idle"))
        if end is None or number + 1 >= len(monitor.last_valids):
            errors.append(f"frame {number}: range end or last valid not seen")
            continue
        tails.append(end - monitor.last_valids[number + 1])
    if tails:
        env.progress(f"range processing after the last valid: {min(tails)} to {max(tails)} cycles, P_range "
                     f"{bound} (margin {bound - max(tails)})")
        if max(tails) > bound:
            errors.append(f"range processing took {max(tails)} cycles after the last valid, above P_range {bound}")
    return errors


async def run_frames(env, case, label, period, count, angle=None, targets_each=None):
    """Play count frames period cycles apart and check them, returning the errors, the monitor and the lists."""
    profile = case.profile
    env.start_watchdog(count * period + DRAIN_CYCLES + 4 * case.shortest(), label)
    empty = ()
    if angle is None:
        frames, _ = period_frames(env.rng, profile, count, period, targets_each)
        if targets_each is not None:
            empty = [number for number, targets in enumerate(targets_each) if targets == 0]
        tables = None
    else:
        frames, array_map = angle_frames(profile, count, period)
        tables = (angle, array_map)
    monitor = await play(env, case, label, frames, tables)
    for events in frames:
        apply_events(env.model, events)
    monitor.place(env)
    errors = await check_sequence(env, [profile] * count, env.attribution(), empty)
    errors += check_starts(monitor, count)
    detections = [len(env.result(number).records) for number in range(count)]
    env.stop_watchdog()
    return errors, monitor, detections


# List lengths and pass times that a later test of the module takes from an earlier one
RECORDS = {}
PASS_TIMES = {}


async def run_at_period(dut, case, count=PERIOD_FRAMES):
    """Play frames at P_min of the case and check them, keeping their pass times for the run below."""
    label = case.label
    env = FrameEnv(dut, seed_for(f"frame_period {label}"))
    await env.reset()
    angle = random_calibration(env.rng) if case.profile.angle_enable else None
    if angle is not None:
        if label not in RECORDS:
            report([f"the list length of the scene was not counted before {label}"], label)
        case = replace(case, detections=RECORDS[label])
    period = case.shortest()
    profile = case.profile
    env.progress(f"{label}: V {profile.channels}, L {profile.loops}, K {profile.bin_count}, N {profile.points}, "
                 f"read latency {case.read_latency}, write latency {case.write_latency}, {case.detections} records, "
                 f"range term bound {interference_bound(profile)}, P_min {period} cycles")
    errors, monitor, detections = await run_frames(env, case, label, period, count, angle)
    more, times, _ = check_passes(env, case, monitor, count, detections)
    errors += more
    errors += check_range_tails(env, case, monitor, count)
    for number in range(count):
        seen = monitor.phases.get(number, {})
        if "wait" in seen and "Doppler" in seen and seen["Doppler"] - seen["wait"] > 1:
            errors.append(f"frame {number} waited {seen['Doppler'] - seen['wait']} cycles for post-processing")
    if len(times) != count:
        errors.append(f"{len(times)} of {count} passes seen")
    elif max(times) > period:
        errors.append(f"a pass took {max(times)} cycles, more than P_min {period}")
    else:
        env.progress(f"{label}: at P_min {period}, passes of {min(times)} to {max(times)} cycles, measured margin "
                     f"{period - max(times)} cycles")
        PASS_TIMES[label] = times
    report(errors, f"{label} at P_min")


async def run_below(dut, case, count=PERIOD_FRAMES):
    """Play frames one cycle faster than the passes that the run at P_min took, so that they queue."""
    label = case.label
    if not PASS_TIMES.get(label):
        report([f"no pass time was measured at P_min for {label}"], f"{label} below P_min")
    below_period = min(PASS_TIMES[label]) - 1
    env = FrameEnv(dut, seed_for(f"frame_period {label} below"))
    await env.reset()
    env.progress(f"{label}: frames {below_period} cycles apart, {case.shortest() - below_period} below P_min")
    errors, monitor, detections = await run_frames(env, case, f"{label} below", below_period, count)
    more, below_times, _ = check_passes(env, case, monitor, count, detections)
    errors += more
    waits = []
    for number in range(count):
        seen = monitor.phases.get(number, {})
        if "wait" not in seen or "Doppler" not in seen:
            continue
        waits.append(seen["Doppler"] - seen["wait"])
        previous = monitor.phases.get(number - 1, {})
        if number and "idle" in previous and seen["Doppler"] != previous["idle"] + 1:
            errors.append(f"frame {number}: Doppler pass at {seen['Doppler']}, frame {number - 1} left "
                          f"post-processing at {previous['idle']}")
    env.progress(f"{label} below: waits {waits} cycles, passes {below_times}")
    falling = any(later < earlier for earlier, later in zip(waits, waits[1:]))
    if len(waits) != count or falling or waits[-1] <= waits[0] or min(waits[1:]) <= 1:
        errors.append(f"waits {waits}: every frame after the first should wait for the one before, longer and longer")
    report(errors, f"{label} below P_min")


def peak_counts(env, count):
    """Return how many records of the frames report no, one and two azimuth peaks."""
    counts = [0, 0, 0]
    for number in range(count):
        for record in env.result(number).records:
            peaks = bool(record & angle_model.RECORD_FIRST_VALID) + bool(record & angle_model.RECORD_SECOND_VALID)
            counts[peaks] += 1
    return counts


async def run_apart(dut, case, period, count, targets_each=None, angle=None):
    """Play frames that no range transform of another frame enters, and check each pass against the sum exactly.

    Without the angle pass each pass must take the sum with its own list
    length, up to the formula's own slack, and with it at most that sum.
    Return the environment, the errors, the list lengths and the shortfalls
    of check_passes.
    """
    label = case.label
    env = FrameEnv(dut, seed_for(f"frame_period {label}"))
    await env.reset()
    env.progress(f"{label}: V {case.profile.channels}, L {case.profile.loops}, K {case.profile.bin_count}, "
                 f"N {case.profile.points}, memory latency {case.memory}, frames {period} cycles apart")
    errors, monitor, detections = await run_frames(env, case, label, period, count, angle, targets_each)
    more, times, shortfalls = check_passes(env, case, monitor, count, detections)
    errors += more

    # Check that the stimulus kept every pass apart, so the exact comparison above took place
    for number in range(count):
        figures = monitor.passes.get(number)
        seen = monitor.phases.get(number, {})
        if figures is not None and sum(figures.range_samples):
            errors.append(f"stimulus: {figures.range_samples} range samples entered the pass of frame {number}")
        if "wait" in seen and "Doppler" in seen and seen["Doppler"] - seen["wait"] > 1:
            errors.append(f"frame {number} waited {seen['Doppler'] - seen['wait']} cycles for post-processing")
    env.progress(f"{label}: records {detections}, passes {times} cycles from grant to the next possible grant, "
                 f"{shortfalls} below their sums")
    return env, errors, detections, shortfalls


async def count_records(dut, case):
    """Play one frame of the scene and keep its list length for the run at P_min."""
    label = case.label
    env = FrameEnv(dut, seed_for(f"frame_period {label}"))
    await env.reset()
    angle = random_calibration(env.rng)
    span = angle_span(case.profile)
    errors, _, detections = await run_frames(env, case, f"{label}, list length", span + CHIRP_GAP, 1, angle)
    env.progress(f"{label}: {detections[0]} records a frame, with no, one and two azimuth peaks "
                 f"{peak_counts(env, 1)}")
    RECORDS[label] = detections[0]
    report(errors, f"{label}, list length")


@cocotb.test()
async def test_period_keeps_up(dut):
    """N = 16 at P_min: every frame exact, none waits, each pass as the formula gives."""
    await run_at_period(dut, SHORT_CASE)


@cocotb.test()
async def test_period_queues(dut):
    """N = 16 one cycle faster than its passes: each frame after the first waits for the one before, none lost."""
    await run_below(dut, SHORT_CASE)


@cocotb.test()
async def test_period_keeps_up_larger(dut):
    """The same at 32 points, 32 loops and K = 32, four times the Doppler samples and CFAR cells."""
    await run_at_period(dut, LARGER_CASE)


@cocotb.test()
async def test_period_slow_memory(dut):
    """64 points on eight lanes, two TX slots, the Doppler window and 60 and 100 cycles of read and write latency."""
    await run_at_period(dut, SLOW_CASE)


@cocotb.test()
async def test_period_angle_records(dut):
    """One frame of the grid scene, to count the list length that the angle term of P_min takes."""
    await count_records(dut, ANGLE_CASE)


@cocotb.test()
async def test_period_angle(dut):
    """The angle pass with two waves of detections at P_min with its angle term: every frame exact, none waits."""
    await run_at_period(dut, ANGLE_CASE, count=ANGLE_FRAMES)


@cocotb.test()
async def test_period_list_lengths(dut):
    """N = 16 with 0 to 8 targets a frame, one frame at a time: each pass as the sum with its own list length."""
    case = Case("list lengths", PERIOD_PROFILE, detections=max(LIST_TARGETS))
    _, errors, detections, _ = await run_apart(dut, case, 2 * case.shortest(), len(LIST_TARGETS), LIST_TARGETS)
    if 0 not in detections or max(detections) <= 4:
        errors.append(f"stimulus: list lengths {detections} should include an empty list and one above 4")
    report(errors, case.label)


async def run_noise(dut, case):
    """Play the noise frames one at a time, check each pass against its sum and return the errors and shortfalls."""
    _, errors, detections, shortfalls = await run_apart(dut, case, chirp_cycles(NOISE_PROFILE) + NOISE_GAP,
                                                        NOISE_FRAMES, (0,) * NOISE_FRAMES)
    if min(detections) < 100:
        errors.append(f"stimulus: list lengths {detections}, the noise should give more than 100 records a frame")
    return errors, shortfalls


@cocotb.test()
async def test_period_long_lists(dut):
    """Noise frames of a few hundred records each, one at a time: each pass as the sum with its own list length."""
    errors, _ = await run_noise(dut, NOISE_CASE)
    report(errors, NOISE_CASE.label)


@cocotb.test()
async def test_period_long_lists_slow(dut):
    """The same noise frames with 20 cycles of read and write latency."""
    errors, _ = await run_noise(dut, NOISE_SLOW_CASE)
    report(errors, NOISE_SLOW_CASE.label)


@cocotb.test()
async def test_period_long_lists_exact(dut):
    """The same noise frames at READ 16 and WRITE 13, where the read slot saves no cycle: each pass its sum exactly."""
    errors, shortfalls = await run_noise(dut, NOISE_SLOT_CASE)
    if 0 not in shortfalls:
        errors.append(f"stimulus: the passes came {shortfalls} cycles below their sums, so none tells whether the "
                      f"sum is a cycle short")
    report(errors, NOISE_SLOT_CASE.label)


@cocotb.test()
async def test_period_angle_flat(dut):
    """One frame of the grid scene with a calibration of zeros: no azimuth peak, the pass within the sum."""
    case = replace(ANGLE_CASE, label="angle pass without azimuth peaks")
    env, errors, _, _ = await run_apart(dut, case, angle_span(case.profile) + CHIRP_GAP, 1, angle=FLAT_CALIBRATION)
    peaks = peak_counts(env, 1)
    env.progress(f"{case.label}: records with no, one and two azimuth peaks {peaks}")
    if peaks[0] != sum(peaks) or not peaks[0]:
        errors.append(f"stimulus: records with no, one and two azimuth peaks {peaks}, every record should have none")
    report(errors, case.label)


@cocotb.test()
async def test_period_below(dut):
    """Frames below the shortest period: waiting frames give way at a frame-start, the frame in post-processing completes."""
    env = FrameEnv(dut, seed_for("frame_period_below"))
    await env.reset()
    case = Case("below", PERIOD_PROFILE)
    env.start_watchdog(BELOW_FRAMES * BELOW_PERIOD + DRAIN_CYCLES, "period below")
    frames, _ = period_frames(env.rng, PERIOD_PROFILE, BELOW_FRAMES, BELOW_PERIOD)
    env.progress(f"P_min {case.shortest()}, P_range {range_period(PERIOD_PROFILE, case.write_latency)} cycles, "
                 f"frames {BELOW_PERIOD} cycles apart")
    monitor = await play(env, case, "period below", frames)

    # Check every frame-start against the rule, from the slots seen in its cycle
    errors = []
    starts = monitor.starts
    if [start["number"] for start in starts] != list(range(BELOW_FRAMES)):
        errors.append(f"frame-starts seen for frames {[start['number'] for start in starts]}")
    for start in starts:
        expected = monitor.expected(start)
        live = [(start["numbers"][slot], PHASES[start["phases"][slot]]) for slot in range(NUM_SLOTS)
                if start["phases"][slot]]
        env.progress(f"frame {start['number']} at cycle {start['cycle']}: live {live}, taken {start['taken']} in slot "
                     f"{start['slot']}, aborted {start['aborted']}")
        if (start["taken"], start["slot"], start["aborted"]) != expected:
            errors.append(f"frame {start['number']}: taken {start['taken']} in slot {start['slot']}, aborted "
                          f"{start['aborted']}, the rule gives {expected}")

    # Model the frames with the slots that the block gave them
    for start, events in zip(starts, frames):
        events[0].taken = start["taken"]
    for events in frames:
        apply_events(env.model, events)
    monitor.place(env)
    taken = [start["number"] for start in starts if start["taken"]]
    untaken = [start["number"] for start in starts if not start["taken"]]
    aborted = sorted(number for start in starts for number in start["aborted"])
    completed = [number for number in taken if number not in aborted]
    env.progress(f"completed {completed}, aborted while waiting {aborted}, not taken {untaken}")
    if not (completed and aborted):
        errors.append("stimulus: the frames should give completed frames and frames aborted while waiting")

    # Every frame whose Doppler pass started completes, and the others write no header
    posted = sorted(number for number, seen in monitor.phases.items() if "Doppler" in seen)
    if posted != completed:
        errors.append(f"frames {posted} started a Doppler pass, frames {completed} should complete")
    for number in completed:
        errors += env.check_captured(number)
        if not env.result(number).records:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
        if fm.unpack_header(env.result(number).header)["aborted"]:
            errors.append(f"frame {number}: the model header is aborted")
    for number in aborted + untaken:
        if find_header(env, number)[1] is not None:
            errors.append(f"frame {number} was aborted while waiting or not taken, but wrote a list header")
    errors += check_range_cubes(env, [PERIOD_PROFILE])
    errors += [f"slot: {message}" for message in env.slot_errors]

    # Check the counters and the interrupts
    seen = await env.read_counters()
    model = env.model.counters
    for name in ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps", "config_errors"):
        if seen[name] != model[name]:
            errors.append(f"{name}: expected {model[name]}, seen {seen[name]}")
    if seen["frames_done"] != len(completed):
        errors.append(f"FRAMES_DONE {seen['frames_done']}, expected {len(completed)}, one per completed frame")
    frames_aborted = await env.read(fm.REG_FRAMES_ABORTED)
    last_aborted = await env.read(fm.REG_ABORTED_FRAME)
    if frames_aborted != len(aborted):
        errors.append(f"FRAMES_ABORTED {frames_aborted}, expected {len(aborted)}")
    if aborted and last_aborted != aborted[-1]:
        errors.append(f"ABORTED_FRAME {last_aborted}, expected {aborted[-1]}")
    status = await env.read(rp.REG_IRQ_STATUS)
    wanted = rp.IRQ_FRAME_DONE | (rp.IRQ_FRAME_OVERRUN if aborted else 0) | (rp.IRQ_CHIRP_DROP if untaken else 0)
    if status & wanted != wanted:
        errors.append(f"IRQ_STATUS {status:#x} lacks {wanted:#x}")
    env.progress(f"FRAMES_DONE {seen['frames_done']}, FRAMES_ABORTED {frames_aborted}, ABORTED_FRAME {last_aborted}, "
                 f"CHIRPS_DROPPED {seen['chirps_dropped']}, DROP_CAUSE {seen['drop_cause']:#x}, IRQ_STATUS {status:#x}")
    env.stop_watchdog()
    report(errors, "period below")
