"""Short frames against the shortest frame period"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from frame_env import FrameEnv, frame_profile, random_targets, scene_chirps
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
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

# Pipeline latency of one post-processing pass, and the fixed cycles of the Doppler and CFAR passes
PASS_LATENCY = 4200
POST_FIXED = 250

# Valids 8 cycles apart and a fixed gap before each chirp, so the period is exact
VALID_GAP = 8
FIRST_VALID_GAP = 2
CHIRP_GAP = 20

# Frames below the shortest period come as fast as their chirps allow
BELOW_PERIOD = 2400
BELOW_FRAMES = 10
ABOVE_FRAMES = 6
DRAIN_CYCLES = 60_000

PHASES = ("idle", "range", "wait", "Doppler", "detect", "angle", "list")
MODEL_PHASES = {"range": fm.RANGE, "wait": fm.WAITING, "Doppler": fm.POST, "detect": fm.POST, "angle": fm.POST,
                "list": fm.POST}
PHASE_BITS = 3
NUMBER_BITS = 32
NUM_SLOTS = 3


def shortest_period(profile):
    """Return the shortest frame period at which post-processing keeps up, without the angle pass.

    One pass latency, the Doppler samples and the range samples of the next frame on two pipelines, the two
    CFAR scans of the map with the cyclic reach of the Doppler window on every row, one cycle per Doppler
    transform and the fixed cycles.
    """
    doppler = profile.bin_count * profile.channels * profile.loops
    range_samples = profile.channels * profile.loops * profile.points
    window = profile.cfar.doppler_window
    reach = det.doppler_training(window, profile.loops) + window.guard
    cfar = 2 * profile.bin_count * profile.loops + 2 * profile.bin_count * reach
    transforms = profile.bin_count * profile.channels
    return PASS_LATENCY + (doppler + range_samples) // 2 + cfar + transforms + POST_FIXED


def chirp_cycles(profile):
    return profile.positions * (CHIRP_GAP + FIRST_VALID_GAP + (profile.points - 1) * VALID_GAP)


def period_frames(rng, profile, count, period):
    """Return frames of scene chirps whose frame-starts are exactly period cycles apart, and their targets."""
    frames, scenes = [], []
    gap = period - chirp_cycles(profile)
    if gap < CHIRP_GAP:
        raise ValueError(f"a frame of {profile.positions} chirps needs more than {period} cycles")
    for _ in range(count):
        targets = random_targets(rng, profile, TARGETS, SNR_DB)
        events = [FrameStart(gap)]
        for chirp in scene_chirps(rng, profile, targets):
            chirp.gaps[:] = VALID_GAP
            chirp.gaps[0] = FIRST_VALID_GAP
            events.append(ChirpStart(chirp, CHIRP_GAP))
        frames.append(events)
        scenes.append(targets)
    return frames, scenes


def slot_fields(value, width):
    return [value >> (width * slot) & ((1 << width) - 1) for slot in range(NUM_SLOTS)]


class SlotMonitor:
    """Phase changes of the descriptor slots and the outcome of every frame-start."""

    def __init__(self, dut):
        self.dut = dut
        self.frames = dut.u_top.u_sequencer.u_frames
        self.phases = {}
        self.starts = []

    def state(self):
        frames = self.frames
        return (slot_fields(int(frames.phase_q.value), PHASE_BITS), slot_fields(int(frames.number_q.value), NUMBER_BITS))

    async def run(self):
        dut = self.dut
        previous = None
        start = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = int(dut.cycle_count.value)
            phases, numbers = self.state()

            # Read the outcome of the frame-start of the cycle before
            if start is not None:
                taken = [slot for slot in range(NUM_SLOTS) if numbers[slot] == start["number"]
                         and phases[slot] == PHASES.index("range")]
                start["slot"] = taken[0] if len(taken) == 1 else None
                start["taken"] = bool(taken)
                start["aborted"] = [start["numbers"][slot] for slot in taken
                                    if start["phases"][slot] != 0 and not start["free"] >> slot & 1]
                start["granted"] = [slot for slot in range(NUM_SLOTS) if start["phases"][slot] == PHASES.index("wait")
                                    and numbers[slot] == start["numbers"][slot]
                                    and phases[slot] == PHASES.index("Doppler")]
                self.starts.append(start)
                start = None
            if int(self.frames.start_s1.value):
                start = {"cycle": cycle, "number": int(self.frames.number_next_q.value),
                         "free": int(self.frames.free.value), "phases": phases, "numbers": numbers}

            # Note the cycle at which each frame enters each phase
            if previous is not None and (phases, numbers) != previous:
                for slot in range(NUM_SLOTS):
                    if phases[slot] != previous[0][slot] and phases[slot] != 0:
                        self.phases.setdefault(numbers[slot], {})[PHASES[phases[slot]]] = cycle
                    if phases[slot] == 0 and previous[0][slot] != 0:
                        self.phases.setdefault(previous[1][slot], {})["idle"] = cycle
            previous = (phases, numbers)

    def expected(self, start):
        """Apply the slot model to the slots seen at a frame-start: (taken, slot, aborted frame numbers).

        taken is None, with the reason in place of the aborted frames, when the
        slots seen break the rule before the decision.
        """
        live = [fm.SlotFrame(start["numbers"][slot], slot, True, MODEL_PHASES[PHASES[start["phases"][slot]]])
                for slot in range(NUM_SLOTS) if start["phases"][slot] and not start["free"] >> slot & 1]
        granted = [start["numbers"][slot] for slot in start["granted"]]
        try:
            decision = fm.FrameSlots.holding(live).decide(start["number"], granted)
        except fm.SlotRuleError as error:
            return None, None, str(error)
        return decision.taken, decision.slot, [] if decision.victim is None else [decision.victim]

    def place(self, env):
        """Give the model the slots that the frame-starts took and the waiting frames they aborted."""
        for start in self.starts:
            if start["taken"] and start["slot"] is not None:
                env.known_slots[start["number"]] = start["slot"]
            for number in start["aborted"]:
                env.waiting_aborts[number] = start["number"]


def post_times(monitor, number):
    """Return the cycles a frame spent waiting, in its Doppler pass and in its CFAR pass, or None."""
    seen = monitor.phases.get(number, {})
    if not all(name in seen for name in ("wait", "Doppler", "detect", "list")):
        return None
    return seen["Doppler"] - seen["wait"], seen["detect"] - seen["Doppler"], seen["list"] - seen["detect"]


async def play(env, label, frames, profile=PERIOD_PROFILE):
    """Play the frames with a monitor of the slots, and return the monitor."""
    monitor = SlotMonitor(env.dut)
    task = cocotb.start_soon(monitor.run())
    await env.start_frames(profile, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    env.progress(f"{label}: {len(frames)} frames of {sum(frames[0][1].chirp.gaps) + CHIRP_GAP} cycles a chirp")
    await env.play_segment([event for events in frames for event in events])
    return monitor, task


async def wait_idle(env, cycles, label):
    """Wait until no slot is live, or fail after cycles."""
    start = env.cycles()
    while await env.read(rp.REG_STATUS) & 0xF:
        if env.cycles() - start > cycles:
            raise AssertionError(f"{label}: frames still live after {cycles} cycles")
        await env.clock_cycles(256)
    env.progress(f"{label}: every slot idle {env.cycles() - start} cycles after the last frame")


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


async def run_at_period(dut, profile, label, seed_name):
    """Play frames at the shortest period of a profile: none aborted, every frame exact, none waits a period."""
    env = FrameEnv(dut, seed_for(seed_name))
    await env.reset()
    period = shortest_period(profile)
    env.start_watchdog(ABOVE_FRAMES * period + DRAIN_CYCLES, label)
    frames, _ = period_frames(env.rng, profile, ABOVE_FRAMES, period)
    profiles = [profile] * ABOVE_FRAMES
    env.progress(f"{label}: V {profile.channels}, L {profile.loops}, K {profile.bin_count}, N {profile.points}, "
                 f"shortest period {period} cycles, frames {period} cycles apart")
    monitor, task = await play(env, label, frames, profile)
    for events in frames:
        apply_events(env.model, events)
    await wait_idle(env, DRAIN_CYCLES, label)
    task.cancel()

    monitor.place(env)
    errors = await check_sequence(env, profiles, env.attribution())
    for start in monitor.starts:
        expected = monitor.expected(start)
        if not start["taken"] or start["aborted"] or (start["taken"], start["slot"], start["aborted"]) != expected:
            errors.append(f"frame {start['number']}: taken {start['taken']} in slot {start['slot']}, aborted "
                          f"{start['aborted']}, the rule gives {expected}")
    for number in range(ABOVE_FRAMES):
        times = post_times(monitor, number)
        if times is None:
            errors.append(f"frame {number}: phases seen {monitor.phases.get(number)}")
            continue
        wait, doppler, detect = times
        env.progress(f"frame {number}: waited {wait}, Doppler pass {doppler}, CFAR and peak pass {detect} cycles")
        if wait > period:
            errors.append(f"frame {number} waited {wait} cycles for post-processing, more than a period")
        if doppler + detect > period:
            errors.append(f"frame {number}: Doppler and CFAR passes took {doppler + detect} cycles, more than the "
                          f"period {period} that the formula gives")
        if number == 0:
            range_term = profile.channels * profile.loops * profile.points // 2
            env.progress(f"{label}: the passes took {doppler + detect} cycles, the formula gives "
                         f"{period - range_term} without the range input of the next frame")
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_period_keeps_up(dut):
    """Frames at the shortest period: none aborted, every frame exact, no frame waits a period."""
    await run_at_period(dut, PERIOD_PROFILE, "at the period", "frame_period_above")


@cocotb.test()
async def test_period_keeps_up_larger(dut):
    """The same at 32 points, 32 loops and K = 32, four times the Doppler samples and CFAR cells."""
    await run_at_period(dut, LARGER_PROFILE, "at the period, larger frames", "frame_period_larger")


@cocotb.test()
async def test_period_below(dut):
    """Frames below the shortest period: waiting frames give way at a frame-start, the frame in post-processing completes."""
    env = FrameEnv(dut, seed_for("frame_period_below"))
    await env.reset()
    env.start_watchdog(BELOW_FRAMES * BELOW_PERIOD + DRAIN_CYCLES, "period below")
    frames, _ = period_frames(env.rng, PERIOD_PROFILE, BELOW_FRAMES, BELOW_PERIOD)
    env.progress(f"shortest period {shortest_period(PERIOD_PROFILE)} cycles, frames {BELOW_PERIOD} cycles apart")
    monitor, task = await play(env, "period below", frames)
    await wait_idle(env, DRAIN_CYCLES, "period below")
    task.cancel()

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
