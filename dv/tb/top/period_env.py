"""Frame period formulas and monitors"""

import math
from dataclasses import dataclass, field

from cocotb.triggers import First, ReadOnly, RisingEdge

from mrs_model import detection as det
from mrs_model import frame as fm

# Pipeline latency in advancing cycles (mrs_pkg::FftLatency)
FFT_LATENCY = 4150

# Cycles from the grant to the first Doppler sample, besides the read latency and 2 L
DOPPLER_START_FIXED = 15

# Fixed cycles of the post-processing and range sums
POST_FIXED = 196
ANGLE_POST_FIXED = 191
RANGE_FIXED = 87
DETECTION_FIXED = 74
ELEVATION_HANDOVER = 4
SWITCH_IDLE = 8
CONTEXTS = 64
ANGLE_PEAKS = 2

# Without the angle pass the records leave 4 in every 5 cycles, and a list
# without records ends its detection phase WRITE + 12 cycles sooner than one
# with a single record
RECORD_GROUP = 4
RECORD_GROUP_CYCLES = 5
EMPTY_LIST_FIXED = 12

# The Doppler buffer takes reads only in every other cycle, so the first
# sample comes one cycle later in half of all passes
READ_SLOT_SLACK = 1

# The next frame can be granted in cycle h + 5, h the write response of the
# list header
GRANT_AFTER_HEADER = 5

# Largest post-processing transform that a range transform can wait behind
MAX_POST_POINTS = 512

PHASES = ("idle", "range", "wait", "Doppler", "detect", "angle", "list")
MODEL_PHASES = {"range": fm.RANGE, "wait": fm.WAITING, "Doppler": fm.POST, "detect": fm.POST, "angle": fm.POST,
                "list": fm.POST}
PHASE_BITS = 3
NUMBER_BITS = 32
NUM_SLOTS = 3


# ---------------------------------------------------------------------------
# Formulas


def interference_bound(next_profile):
    """Return the bound of the range term I for frames of next_profile arriving during a pass.

    Half of a frame's range samples, one range transform for an uneven split
    and one for the reorder read behind a range region, and two idle spells a
    group. With the angle pass the records leave in order, so the range
    samples of both pipelines count.
    """
    samples = next_profile.channels * next_profile.loops * next_profile.points
    share = samples if next_profile.angle_enable else samples // 2
    return share + 2 * next_profile.points + 2 * SWITCH_IDLE * next_profile.group_count


def cfar_cycles(profile):
    """Return the cycles of the two CFAR scans and the peak grouping's replay that depend on the profile.

    The Doppler scan reads TD training cells a side, the cyclic window's cut
    count, which is below TRAIN when GUARD + TRAIN exceeds floor((L - 1) / 2).
    """
    doppler, rng = profile.cfar.doppler_window, profile.cfar.range_window
    bins, loops = profile.bin_count, profile.loops
    train = det.doppler_training(doppler, loops)
    if train < 1:
        raise ValueError(f"Doppler GUARD {doppler.guard} leaves no training cell at L = {loops}")
    return 2 * bins * (loops + train + doppler.guard) + 2 * bins + doppler.guard + rng.guard


def record_cycles(detections, write_latency):
    """Return the cycles that a list of D records adds to the sum with one record, without the angle pass."""
    if detections == 0:
        return -(write_latency + EMPTY_LIST_FIXED)
    return RECORD_GROUP_CYCLES * (detections - 1) // RECORD_GROUP


def angle_cycles(profile, detections, rows, read_latency):
    """Return the angle term: waves of 64 detections, each one context turnaround, then the spacing of the last wave."""
    if detections == 0:
        return 0
    azimuth = 1 << profile.azimuth_log_size
    elevation = 1 << profile.elevation_log_size
    channels = profile.channels
    turnaround = (2 * FFT_LATENCY + read_latency + channels + (rows + 1) * azimuth + elevation
                  + ANGLE_PEAKS * (2 * elevation + ELEVATION_HANDOVER) + DETECTION_FIXED)
    spacing = max(channels, ANGLE_PEAKS * (2 * elevation + ELEVATION_HANDOVER) / 2,
                  (rows * azimuth + ANGLE_PEAKS * elevation) / 2)
    waves = math.ceil(detections / CONTEXTS)
    last_wave = detections - CONTEXTS * (waves - 1)
    return waves * turnaround + math.ceil((last_wave - 1) * spacing)


def post_period(profile, read_latency, write_latency, interference, detections=0, rows=1):
    """Return the post-processing time from its steps, the shortest frame period P_min when I is at its bound."""
    cycles = (FFT_LATENCY + read_latency + 3 * write_latency + 3 * profile.loops
              + profile.bin_count * profile.channels * profile.loops // 2 + interference + cfar_cycles(profile))
    if profile.angle_enable and detections:
        return cycles + ANGLE_POST_FIXED + angle_cycles(profile, detections, rows, read_latency)
    return cycles + POST_FIXED + record_cycles(detections, write_latency)


def range_period(profile, write_latency, post_points=MAX_POST_POINTS):
    """Return P_range: the last group's transforms on two pipelines, the pipeline and reorder, the write response."""
    transforms = math.ceil(profile.group_chirps * profile.lanes / 2)
    return FFT_LATENCY + transforms * profile.points + profile.points + write_latency + RANGE_FIXED + post_points


# ---------------------------------------------------------------------------
# Monitors


def slot_fields(value, width):
    return [value >> (width * slot) & ((1 << width) - 1) for slot in range(NUM_SLOTS)]


@dataclass
class Pass:
    """Figures of one post-processing pass from the pass monitor, read when the frame leaves post-processing."""

    grant: int
    first_read: int
    first_data: int
    doppler_first: list
    doppler_last: list
    doppler_samples: list
    write_latency: tuple
    phases: dict = field(default_factory=dict)
    range_samples: list = field(default_factory=list)

    @property
    def read_latency(self):
        return self.first_data - self.first_read

    @property
    def time(self):
        """Cycles from the Doppler grant to the cycle in which the next grant can come."""
        return self.phases["idle"] - self.grant

    def interference(self, profile):
        """Cycles by which the last Doppler sample came after the earliest cycle that the formula gives for it."""
        earliest = (self.grant + self.read_latency + 2 * profile.loops + DOPPLER_START_FIXED
                    + profile.bin_count * profile.channels * profile.loops // 2 - 1)
        return max(0, max(self.doppler_last) - earliest)


class PeriodMonitor:
    """Slot phases, frame-start outcomes and pass figures, woken only when the slots change."""

    def __init__(self, dut):
        self.dut = dut
        self.frames = dut.u_top.u_sequencer.u_frames
        self.post = dut.u_post_monitor
        self.load = dut.u_load_monitor
        self.range_start = [0, 0]
        self.phases = {}
        self.starts = []
        self.passes = {}
        self.last_valids = []

    def state(self):
        frames = self.frames
        return (slot_fields(int(frames.phase_q.value), PHASE_BITS),
                slot_fields(int(frames.number_q.value), NUMBER_BITS))

    def range_samples(self):
        """Return the range samples that have entered each pipeline."""
        return slot_fields(int(self.load.monitor_range_samples.value), 32)[:2]

    def read_pass(self):
        post = self.post
        words = [int(getattr(post, name).value) for name in ("monitor_doppler_first", "monitor_doppler_last",
                                                              "monitor_doppler_samples")]
        pipes = [slot_fields(word, 32)[:2] for word in words]
        return Pass(int(post.monitor_grant.value), int(post.monitor_first_read.value),
                    int(post.monitor_first_data.value), pipes[0], pipes[1], pipes[2],
                    (int(post.monitor_write_latency_min.value), int(post.monitor_write_latency_max.value)))

    def note(self, cycle, previous, current):
        """Note the cycle at which each frame enters each phase, and read the pass of a frame that leaves."""
        for slot in range(NUM_SLOTS):
            phase, number = current[0][slot], current[1][slot]
            before, old = previous[0][slot], previous[1][slot]
            if phase != before and phase != 0:
                self.phases.setdefault(number, {})[PHASES[phase]] = cycle
                if PHASES[phase] == "Doppler":
                    self.range_start = self.range_samples()
            if phase == 0 and before != 0:
                self.phases.setdefault(old, {})["idle"] = cycle
                if PHASES[before] == "list":
                    figures = self.read_pass()
                    figures.phases = self.phases[old]
                    figures.range_samples = [now - then for now, then in zip(self.range_samples(), self.range_start)]
                    self.passes[old] = figures

    async def run(self):
        dut = self.dut
        frames = self.frames
        previous = self.state()
        while True:
            await First(frames.phase_q.value_change, frames.start_s1.value_change)
            await ReadOnly()
            current = self.state()
            self.note(int(dut.cycle_count.value), previous, current)
            previous = current
            if not int(frames.start_s1.value):
                continue

            # Read the slots of the decision, then its outcome a cycle later
            phases, numbers = current
            start = {"cycle": int(dut.cycle_count.value), "number": int(frames.number_next_q.value),
                     "free": int(frames.free.value), "phases": phases, "numbers": numbers}
            self.last_valids.append(int(self.post.monitor_last_valid.value))
            await RisingEdge(dut.clk)
            await ReadOnly()
            current = self.state()
            self.note(int(dut.cycle_count.value), previous, current)
            previous = current
            phases, numbers = current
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
