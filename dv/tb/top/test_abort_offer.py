"""Abort while a Doppler transform is offered"""

import cocotb
from cocotb.triggers import FallingEdge

from abort_env import abort_post
from frame_env import FrameEnv, expected_irq, post_budget, random_targets, scene_events
from mrs_model import frame as fm
from mrs_model import range_path as rp
from test_frame_abort import (HELD_READS, LONG, REG_FRAMES_ABORTED, SHORT, check_abort_memory,
                              check_abort_reads, check_aborted_header, check_doppler_writes, check_reads_after_abort,
                              hold_reads)
from top_env import report, seed_for

SNR_DB = (20.0, 28.0)
TARGETS = 3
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
    errors = []
    seen = await env.read_counters()
    model = env.model.counters
    for name in ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps",
                 "config_errors"):
        if seen[name] != model[name]:
            errors.append(f"{name}: expected {model[name]}, seen {seen[name]}")
    if seen["frames_done"] != 1 + len(numbers):
        errors.append(f"frames_done: expected {1 + len(numbers)}, seen {seen['frames_done']}")

    # A dropped transform never enters its pipeline, so it adds no busy cycle
    results = [env.result(number) for number in numbers]
    busy = model["busy_cycles"] + sum(found.profile.bin_count * found.profile.channels * found.profile.loops
                                      for found in results) + kept_transforms * LONG.loops
    if seen["busy_cycles"] != busy:
        errors.append(f"busy_cycles: expected {busy} with {kept_transforms} transforms of frame 0 kept, "
                      f"seen {seen['busy_cycles']}")
    aborts = await env.read(REG_FRAMES_ABORTED)
    if aborts != 1:
        errors.append(f"FRAMES_ABORTED {aborts}, expected 1")
    env.progress("counters " + ", ".join(f"{name} {value}" for name, value in seen.items())
                 + f", frames_aborted {aborts}")
    return errors


@cocotb.test()
async def test_abort_at_offer(dut):
    """ABORT_POST while frame 0's Doppler transforms wait behind range work: they start, are dropped, frames 1 and 2 exact."""
    label = "abort at offer"
    env = FrameEnv(dut, seed_for("abort_offer"))
    await env.reset()
    env.start_watchdog(post_budget(LONG, 4) + SETTLE_CYCLES, label)
    watch = OfferWatch(dut)
    await env.start_frames(LONG, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)

    # Hold AR once frame 0 has issued a few Doppler reads
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, HELD_READS, state))
    targets = random_targets(env.rng, LONG, TARGETS, SNR_DB)
    env.progress(f"frame 0: V {LONG.channels}, reads held after {HELD_READS} bursts, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, LONG, targets))

    # Play frames 1 and 2, each one group that closes with its last chirp
    await env.set_profile(SHORT)
    events = []
    for number in (1, 2):
        targets = random_targets(env.rng, SHORT, TARGETS, SNR_DB)
        events += scene_events(env.rng, SHORT, targets)
        env.progress(f"frame {number}: V {SHORT.channels}, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(events)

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
    aborts = await env.read(REG_FRAMES_ABORTED)
    env.progress(f"after {SETTLE_CYCLES} more cycles: FRAMES_DONE {done}, FRAMES_ABORTED {aborts}, "
                 f"{len(env.lists)} list headers written")
    errors = []
    if len(env.lists) != 3:
        errors.append(f"{len(env.lists)} list headers written, expected 3 (frames 0 to 2)")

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
    overflow_possible = bool(env.result(0).overflow.any())
    errors += check_aborted_header(env, overflow_possible)
    doppler_errors, partial = check_doppler_writes(env, numbers)
    errors += doppler_errors
    errors += check_abort_memory(env, partial, numbers)
    errors += check_abort_reads(env, numbers)
    errors += check_reads_after_abort(env, abort_cycle)
    for number in numbers:
        errors += env.check_captured(number)
        if not env.result(number).records:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
    errors += await check_counters(env, numbers, sum(watch.started_before))

    # Check the interrupts, FFT_OVERFLOW left open when frame 0's partial pass may have clamped
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = expected_irq(env, numbers) | rp.IRQ_FRAME_OVERRUN
    mask = ~rp.IRQ_FFT_OVERFLOW if overflow_possible else ~0
    if status & mask != expected & mask:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    env.progress(f"IRQ_STATUS {status:#x}")
    env.stop_watchdog()
    report(errors, label)
