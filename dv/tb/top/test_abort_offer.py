"""Abort while a Doppler transform is offered"""

import cocotb
from cocotb.triggers import FallingEdge

from abort_env import abort_post, abort_registers, exact_counter_errors
from frame_env import FrameEnv, post_budget
from mrs_model import frame as fm
from test_frame_abort import LONG, check_doppler_abort, doppler_abort_irq_errors, play_held_frames
from top_env import report, seed_for

PIPELINES = 2

# ABORT_POST comes while the range transforms of frame 2's only group (about 2,000 cycles of work) still go
# ahead of frame 0's Doppler transforms, which the reads released at the end of frame 2 keep offering
ABORT_DELAY = 900

# Cycles after the last frame is done in which nothing more may be written
SETTLE_CYCLES = 10_000


class OfferWatch:
    """Frame 0's Doppler transforms started before and after the abort and waiting at it, per pipeline.

    The aborted pass ends at the next pass start, frame 1's.
    """

    def __init__(self, dut):
        self.dut = dut
        self.abort_cycle = None
        self.waiting_at_abort = [False] * PIPELINES
        self.started_before = [0] * PIPELINES
        self.started_after = [0] * PIPELINES
        self.first_start_after = None
        self.next_pass_cycle = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        top = self.dut.u_top
        lanes = [(top.dr_seq0_valid, top.dr_seq0_ready, top.dr_seq0_first),
                 (top.dr_seq1_valid, top.dr_seq1_ready, top.dr_seq1_first)]
        while True:
            await FallingEdge(self.dut.clk)
            cycle = int(self.dut.cycle_count.value)
            if self.abort_cycle is not None and int(top.seq_dr_start.value):
                self.next_pass_cycle = cycle
                return
            if self.abort_cycle is None and int(top.seq_dr_abort.value):
                self.abort_cycle = cycle
                for pipe, (valid, ready, first) in enumerate(lanes):
                    self.waiting_at_abort[pipe] = bool(int(valid.value) and int(first.value) and not int(ready.value))
            for pipe, (valid, ready, first) in enumerate(lanes):
                if not (int(valid.value) and int(ready.value) and int(first.value)):
                    continue
                if self.abort_cycle is None:
                    self.started_before[pipe] += 1
                    continue
                self.started_after[pipe] += 1
                if self.first_start_after is None:
                    self.first_start_after = cycle


async def check_counters(env, numbers, kept_transforms):
    """Counters exact from the model, frame 0 adding only the Doppler transforms it started before the abort."""
    seen = await env.read_counters()
    errors = exact_counter_errors(env, seen, 0, numbers)
    model = env.model.counters

    # A dropped transform never enters its pipeline, so it adds no busy cycle
    results = [env.result(number) for number in numbers]
    busy = model["busy_cycles"] + sum(found.profile.bin_count * found.profile.channels * found.profile.loops
                                      for found in results) + kept_transforms * LONG.loops
    if seen["busy_cycles"] != busy:
        errors.append(f"busy_cycles: expected {busy} with {kept_transforms} transforms of frame 0 kept, "
                      f"seen {seen['busy_cycles']}")
    env.progress("counters " + ", ".join(f"{name} {value}" for name, value in seen.items()))
    return errors + await abort_registers(env, 1, 0)


@cocotb.test()
async def test_abort_at_offer(dut):
    """ABORT_POST while frame 0's Doppler transforms wait behind range work: they start, are dropped, frames 1 and 2 exact."""
    label = "abort at offer"
    env = FrameEnv(dut, seed_for("abort_offer"))
    await env.reset()
    env.start_watchdog(post_budget(LONG, 4) + SETTLE_CYCLES, label)
    watch = OfferWatch(dut)

    # Hold AR once frame 0 has issued a few Doppler reads, and play frames 1 and 2 behind it
    state = await play_held_frames(env)

    # Release the reads as frame 2's range transforms start, then abort frame 0
    state["hold"] = False
    env.progress(f"reads released after {len(env.reader.bursts)} bursts, ABORT_POST in {ABORT_DELAY} cycles")
    await env.clock_cycles(ABORT_DELAY)
    await abort_post(env)
    numbers = [1, 2]
    await env.wait_frames_done(3, 3 * 60_000, "frames 0 to 2")

    # Wait for anything more that the block might still write
    await env.clock_cycles(SETTLE_CYCLES)
    watch.task.cancel()
    done = await env.read(fm.REG_FRAMES_DONE)
    aborts = await env.read(fm.REG_FRAMES_ABORTED)
    env.progress(f"after {SETTLE_CYCLES} more cycles: FRAMES_DONE {done}, FRAMES_ABORTED {aborts}, "
                 f"{len(env.lists)} list headers written")
    errors = []

    # Check that a Doppler transform waited at the abort and started after it
    env.progress(f"abort seen by the Doppler reader at cycle {watch.abort_cycle}, Doppler transforms started "
                 f"before it {watch.started_before}, first sample waiting on pipelines {watch.waiting_at_abort}, "
                 f"Doppler transforms started after it {watch.started_after} "
                 f"(first at cycle {watch.first_start_after}), frame 1's pass started at cycle {watch.next_pass_cycle}")
    if watch.abort_cycle is None or watch.next_pass_cycle is None:
        errors.append("the Doppler reader never saw the abort or frame 1's pass never started")
    if not any(watch.waiting_at_abort):
        errors.append("stimulus: no Doppler transform was offered and waiting when the abort came")
    if sum(watch.started_after) == 0:
        errors.append("no Doppler transform started after the abort")
    for pipe in range(PIPELINES):
        if watch.started_after[pipe] > 1:
            errors.append(f"pipeline {pipe}: {watch.started_after[pipe]} Doppler transforms of frame 0 started after "
                          "the abort, at most the one already offered may")

    # Check frame 0's header and everything written after the abort
    abort_cycle = env.bus.irq_rises[0] if env.bus.irq_rises else env.cycles()
    abort_errors, overflow_possible = check_doppler_abort(env, numbers, abort_cycle)
    errors += abort_errors
    errors += await check_counters(env, numbers, sum(watch.started_before))
    errors += await doppler_abort_irq_errors(env, numbers, overflow_possible)
    env.stop_watchdog()
    report(errors, label)
