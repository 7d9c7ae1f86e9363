"""Pipeline sharing figures"""

from dataclasses import dataclass, fields

import cocotb
from cocotb.triggers import RisingEdge, Timer

from top_env import CLOCK_PERIOD_PS, log

NUM_PIPELINES = 2
COUNT_BITS = 32
KIND_BITS = 6
SIZE_BITS = 4
JOB_NAMES = ("range", "Doppler", "azimuth", "elevation")

# Targets of pipeline sharing
MAX_IDLE_CYCLES = 8
BUSY_MARGIN = 0.05
MAX_FFT_SIZE = 4096

# A ready range transform waits at most one 4,096-point transform and the input path
RANGE_INPUT_PATH = 16
RANGE_WAIT_LIMIT = MAX_FFT_SIZE + RANGE_INPUT_PATH


def describe_kind(kind):
    return f"{JOB_NAMES[kind >> SIZE_BITS]} {1 << (kind & (1 << SIZE_BITS) - 1)}"


@dataclass
class LoadSnapshot:
    """Cumulative figures of the load monitor at one cycle."""

    cycle: int
    post_offered: int
    abut_range_doppler: int
    abut_doppler_range: int
    abut_range_change: int
    samples: tuple
    range_samples: tuple
    queued_idle: tuple
    queued_hold: tuple
    transitions: tuple
    max_gap: tuple
    max_gap_cycle: tuple
    max_gap_from: tuple
    max_gap_to: tuple
    max_gap_range_ready: tuple
    fresh_starts: tuple
    max_fresh: tuple
    range_jobs: int
    range_starts: int
    max_range_wait: int
    max_range_wait_cycle: int
    max_shared_wait: int
    aborts: int
    abort_cycle: int

    def busy(self, pipe):
        return self.samples[pipe] + self.queued_idle[pipe] + self.queued_hold[pipe]


def split(value, count, bits):
    return tuple(value >> (bits * index) & ((1 << bits) - 1) for index in range(count))


def snapshot(dut) -> LoadSnapshot:
    """Read every figure of the monitor in one simulation step."""
    monitor = dut.u_load_monitor
    values = {}
    for item in fields(LoadSnapshot):
        raw = int(getattr(monitor, f"monitor_{item.name}").value)
        if item.type == "tuple" or item.type is tuple:
            bits = {"max_gap_from": KIND_BITS, "max_gap_to": KIND_BITS, "max_gap_range_ready": 1}.get(item.name,
                                                                                                   COUNT_BITS)
            values[item.name] = split(raw, NUM_PIPELINES, bits)
        else:
            values[item.name] = raw
    return LoadSnapshot(**values)


@dataclass
class Window:
    """Figures between two snapshots."""

    label: str
    cycles: int
    samples: tuple
    range_samples: tuple
    busy: tuple
    idle: tuple
    hold: tuple
    post_offered: int

    @property
    def ratio(self):
        total = sum(self.samples)
        return sum(self.busy) / total if total else 1.0

    def pipe_ratio(self, pipe):
        return self.busy[pipe] / self.samples[pipe] if self.samples[pipe] else None


def window(label, first: LoadSnapshot, last: LoadSnapshot) -> Window:
    pipes = range(NUM_PIPELINES)
    return Window(
        label=label,
        cycles=last.cycle - first.cycle,
        samples=tuple(last.samples[p] - first.samples[p] for p in pipes),
        range_samples=tuple(last.range_samples[p] - first.range_samples[p] for p in pipes),
        busy=tuple(last.busy(p) - first.busy(p) for p in pipes),
        idle=tuple(last.queued_idle[p] - first.queued_idle[p] for p in pipes),
        hold=tuple(last.queued_hold[p] - first.queued_hold[p] for p in pipes),
        post_offered=last.post_offered - first.post_offered,
    )


def check_window(part: Window, checked=True):
    """Print a window's busy cycles against its sample count and check each pipeline's margin."""
    samples = sum(part.samples)
    post = samples - sum(part.range_samples)
    figures = []
    for pipe in range(NUM_PIPELINES):
        ratio = part.pipe_ratio(pipe)
        over = "no samples" if ratio is None else f"{100 * (ratio - 1):+.2f} %"
        figures.append(f"pipeline {pipe} {part.busy[pipe]} busy for {part.samples[pipe]} samples ({over})")
    log(f"{part.label}: {part.cycles} cycles, {samples} samples ({sum(part.range_samples)} range, {post} other), "
        f"{', '.join(figures)}, idle while queued {part.idle[0]} and {part.idle[1]}, held {part.hold[0]} and "
        f"{part.hold[1]}, both pipelines {100 * (part.ratio - 1):+.2f} % over the ideal, "
        f"load {100 * samples / (NUM_PIPELINES * part.cycles) if part.cycles else 0:.1f} %, "
        f"post-processing offered in {100 * part.post_offered / part.cycles if part.cycles else 0:.1f} % of cycles"
        + ("" if checked else " (printed only)"))
    if not checked:
        return []

    # Check every pipeline that took samples on its own
    errors = []
    for pipe in range(NUM_PIPELINES):
        ratio = part.pipe_ratio(pipe)
        if ratio is not None and ratio > 1 + BUSY_MARGIN:
            errors.append(f"{part.label}: pipeline {pipe} busy cycles {part.busy[pipe]} are "
                          f"{100 * (ratio - 1):.2f} % above its {part.samples[pipe]} samples, at most "
                          f"{100 * BUSY_MARGIN:.0f} % allowed")
    return errors


def check_gaps(last: LoadSnapshot, label):
    """Print and check the longest idle stretch between two transforms while work was queued."""
    errors = []
    for pipe in range(NUM_PIPELINES):
        if last.transitions[pipe] == 0:
            log(f"{label}: pipeline {pipe} ran no two transforms in a row")
            continue
        log(f"{label}: pipeline {pipe} longest idle gap while work was queued {last.max_gap[pipe]} cycles, "
            f"{describe_kind(last.max_gap_from[pipe])} to {describe_kind(last.max_gap_to[pipe])} at cycle "
            f"{last.max_gap_cycle[pipe]} (a range transform {'was' if last.max_gap_range_ready[pipe] else 'was not'} "
            f"ready as the first one ended), over {last.transitions[pipe]} transitions; {last.fresh_starts[pipe]} "
            f"transforms arrived while it was idle and waited at most {last.max_fresh[pipe]} cycles for the input "
            "path (printed only)")
        if last.max_gap[pipe] > MAX_IDLE_CYCLES:
            errors.append(f"{label}: pipeline {pipe} idled {last.max_gap[pipe]} cycles with work queued between "
                          f"{describe_kind(last.max_gap_from[pipe])} and {describe_kind(last.max_gap_to[pipe])} "
                          f"at cycle {last.max_gap_cycle[pipe]}, at most {MAX_IDLE_CYCLES} allowed")
    return errors


def check_range_wait(last: LoadSnapshot, label):
    """Print and check the longest wait of the range job at the head of the queue."""
    log(f"{label}: {last.range_jobs} range jobs handed over, {last.range_starts} started, longest head wait "
        f"{last.max_range_wait} cycles at cycle {last.max_range_wait_cycle} (limit {RANGE_WAIT_LIMIT}), "
        f"longest wait while a pipeline was free of range work {last.max_shared_wait} cycles")
    errors = []
    if last.max_range_wait > RANGE_WAIT_LIMIT:
        errors.append(f"{label}: a ready range job waited {last.max_range_wait} cycles (cycle "
                      f"{last.max_range_wait_cycle}), at most {RANGE_WAIT_LIMIT} allowed")
    if last.range_jobs != last.range_starts:
        errors.append(f"{label}: {last.range_jobs} range jobs handed over but {last.range_starts} started")
    return errors


async def snapshots_at(dut, cycles, taken):
    """Take a snapshot at each of the given cycles, in order."""
    for cycle in cycles:
        now = int(dut.cycle_count.value)
        if cycle > now:
            await Timer((cycle - now) * CLOCK_PERIOD_PS, unit="ps")
            await RisingEdge(dut.clk)
        taken.append(snapshot(dut))


def start_snapshots(dut, cycles):
    """Run snapshots_at in the background and return the list it fills."""
    taken = []
    task = cocotb.start_soon(snapshots_at(dut, cycles, taken))
    return taken, task


# Idle-gap findings of the tests run so far, by label, checked by a test of their own
kept_gaps = {}


def keep_gaps(last: LoadSnapshot, label):
    """Print the idle gaps and keep their errors for a later test."""
    kept_gaps[label] = check_gaps(last, label)


def check_kept_gaps(labels):
    """Return the kept idle-gap errors of the given labels, and an error for each label never measured."""
    errors = []
    for label in labels:
        if label not in kept_gaps:
            errors.append(f"{label}: idle gaps never measured, its test did not get that far")
        else:
            errors += kept_gaps[label]
    return errors
