"""Interference blanking at the top level"""

from dataclasses import replace

import cocotb
import numpy as np

from frame_env import (POST_CYCLES, FrameEnv, check_frames, frame_profile, miss_report, post_budget,
                       random_targets, scene_chirps)
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import (CUBE_BASES, ChirpStart, FrameStart, TopEnv, frame_budget, radar_chirp, report, seed_for,
                     start_range)

BURST_LEVEL = 24000
RAW_LIMIT = 32767
THRESHOLD = 8000
QUIET_SCALE = 0.3
SNR_DB = (20.0, 26.0)
TARGETS = 3

# Range-only frames, four lanes in two TX slots
RANGE = rp.Profile(lane_mask=0x0C03, log_size=6, tx_slots=2, log_loops=4, bin_start=0, bin_count=64,
                   group_chirps=32, group_count=1, range_out_shift=2, range_window_enable=True,
                   range_window_bank=1, blank_enable=True, blank_threshold=THRESHOLD, post_enable=False,
                   range_cube_bases=CUBE_BASES)
POST = frame_profile(blank_enable=True, blank_threshold=THRESHOLD)


def add_burst(chirp, lanes, start, length, part="i", level=BURST_LEVEL, sign=1):
    """Add a burst of the given length to some lanes of a chirp."""
    stop = min(start + length, chirp.valids)
    for lane in lanes:
        for name in ("i", "q") if part == "both" else (part,):
            values = getattr(chirp, name)
            values[lane, start:stop] = np.clip(values[lane, start:stop] + sign * level, -RAW_LIMIT, RAW_LIMIT)


def burst_plan(rng, profile, chirps):
    """Give each chirp its burst case, in turn, and return a description of each."""
    points = profile.points
    ranks = ingest.lane_ranks(profile.lane_mask)
    every_lane = list(range(ingest.NUM_LANES))
    cases = []
    for index, chirp in enumerate(chirps):
        lane = ranks[index % len(ranks)]
        case = index % 8
        if case == 0:
            cases.append("none")
        elif case == 1:
            length = (1, 2, 5, 12)[index // 8 % 4]
            start = int(rng.integers(8, points - 8 - length))
            add_burst(chirp, [lane], start, length)
            cases.append(f"lane {lane}, {length} samples at {start}")
        elif case == 2:
            length = (1, 3, 7)[index // 8 % 3]
            add_burst(chirp, every_lane, 20, length, part="both", sign=-1)
            cases.append(f"every lane, {length} samples at 20")
        elif case == 3:
            length = 1 + index // 8 % 4
            add_burst(chirp, [lane], 0, length)
            cases.append(f"lane {lane}, {length} samples at the chirp start")
        elif case == 4:
            length = 1 + index // 8 % 4
            add_burst(chirp, [lane], points - length, length, part="q")
            cases.append(f"lane {lane}, {length} samples in Q at the chirp end")
        elif case == 5:
            gap = 2 + index // 8 % 6
            add_burst(chirp, [lane], 30, 2)
            add_burst(chirp, [lane], 32 + gap, 1)
            cases.append(f"lane {lane}, two bursts {gap + 2} samples apart")
        elif case == 6:
            add_burst(chirp, every_lane, 0, 3)
            add_burst(chirp, every_lane, points - 3, 3, sign=-1)
            cases.append("every lane, at both ends")
        else:
            # One part exactly at the threshold, then one just above it, from the previous chirp's mean
            mean = ingest.chirp_mean(chirps[index - 1].i[:, :points], profile.log_size)[lane]
            chirp.i[lane, 40] = mean + profile.blank_threshold
            chirp.i[lane, 50] = mean - profile.blank_threshold - 1
            cases.append(f"lane {lane}, a part at the threshold and one just above it")
    return cases


def range_frame(rng, profile, short=None):
    """Return a frame of quiet chirps with a burst case on each, and the cases.

    short gives (position, valids, burst start) of a chirp cut off by the next chirp-start.
    """
    events = [FrameStart()]
    chirps = []
    for position in range(profile.positions):
        valids = short[1] if short and position == short[0] else profile.points
        chirp = radar_chirp(rng, position % profile.tx_slots, profile.points, valids=valids, tone_scale=QUIET_SCALE,
                            lane_dc=rng.integers(-1000, 1000, (2, ingest.NUM_LANES)))
        chirps.append(chirp)
        events.append(ChirpStart(chirp, int(rng.integers(20, 60))))
    cases = burst_plan(rng, profile, chirps)
    if short:
        position, valids, start = short
        add_burst(chirps[position], ingest.lane_ranks(profile.lane_mask)[:1], start, 2)
        cases[position] = f"short chirp of {valids} valids, burst at {start}"
    return events, cases


async def check_blanked(env, errors, label):
    seen, slave_error = await env.access(rp.REG_BLANKED_SAMPLES)
    if slave_error:
        errors.append(f"{label}: BLANKED_SAMPLES read returned PSLVERR")
    expected = env.model.counters["blanked_samples"]
    env.progress(f"{label}: BLANKED_SAMPLES {seen}, model {expected}")
    if seen != expected:
        errors.append(f"{label}: BLANKED_SAMPLES {seen}, expected {expected}")
    if expected == 0:
        errors.append(f"{label}: the stimulus blanked no sample")


@cocotb.test()
async def test_blank_bursts(dut):
    """Bursts of several lengths in one lane and in all lanes, at the ends, overlapping: range cube exact."""
    env = TopEnv(dut, seed_for("blank_bursts"))
    await env.reset()
    env.start_watchdog(frame_budget(RANGE, 2), "blank bursts")
    await start_range(env, RANGE)
    errors = []
    for number, short in enumerate((None, (9, 40, 33))):
        events, cases = range_frame(env.rng, RANGE, short)
        env.progress(f"frame {number}: " + "; ".join(cases[:8]))
        await env.run(events)
        await env.wait_irq(rp.IRQ_FRAME_DONE, 60_000, f"frame {number}")
        await env.write(rp.REG_IRQ_STATUS, rp.IRQ_FRAME_DONE)
    errors += env.check_memory()
    errors += await env.check_counters()
    short = env.model.frames[1].fates[9]
    env.progress(f"short chirp with a burst before the cut: causes {short.causes}, {short.blanked} samples counted")
    if short.causes != {ingest.CAUSE_SHORT} or short.blanked:
        errors.append("the short chirp is not dropped as SHORT alone with no blanked sample counted in the model")
    await check_blanked(env, errors, "two frames")
    env.stop_watchdog()
    report(errors, "blank bursts")


@cocotb.test()
async def test_blank_threshold_shadow(dut):
    """Threshold changed between frames by commit; an uncommitted change is not taken."""
    env = TopEnv(dut, seed_for("blank_threshold_shadow"))
    await env.reset()
    env.start_watchdog(frame_budget(RANGE, 3), "blank threshold")
    await start_range(env, RANGE)
    errors = []
    lower = replace(RANGE, blank_threshold=THRESHOLD // 3)
    plans = ((None, RANGE, "first threshold"), (lower, lower, "lower threshold, committed"),
             (replace(RANGE, blank_threshold=0xFFFF), lower, "no-burst threshold written without a commit"))
    for number, (written, in_effect, label) in enumerate(plans):
        if written is not None:
            await env.set_profile(written, commit=written is lower)
        before = env.model.counters["blanked_samples"]
        events, _ = range_frame(env.rng, in_effect)
        await env.run(events)
        await env.wait_irq(rp.IRQ_FRAME_DONE, 60_000, f"frame {number}")
        await env.write(rp.REG_IRQ_STATUS, rp.IRQ_FRAME_DONE)
        env.progress(f"frame {number}, {label}: threshold {env.model.frames[number].profile.blank_threshold}, "
                     f"{env.model.counters['blanked_samples'] - before} samples blanked")
    if env.model.frames[2].profile.blank_threshold != lower.blank_threshold:
        errors.append("model took the uncommitted threshold")
    errors += env.check_memory()
    errors += await env.check_counters()
    await check_blanked(env, errors, "three frames")
    env.stop_watchdog()
    report(errors, "blank threshold")


@cocotb.test()
async def test_blank_header(dut):
    """Header bit 55 and bits 159:128, with a spacing drop and a TX slot drop whose bursts are not counted."""
    env = FrameEnv(dut, seed_for("blank_header"))
    await env.reset()
    env.start_watchdog(post_budget(POST, 2), "blank header")
    await env.start_frames(POST)
    targets = random_targets(env.rng, POST, TARGETS, SNR_DB)
    chirps = scene_chirps(env.rng, POST, targets)
    ranks = ingest.lane_ranks(POST.lane_mask)
    for index in range(0, len(chirps), 3):
        add_burst(chirps[index], [ranks[index % len(ranks)]], 10 + index, 1 + index % 6)

    # Valid 30 too soon after a burst at 20; a burst on a chirp of a bad TX slot
    add_burst(chirps[7], ranks, 20, 4)
    chirps[7].gaps[30] = 3
    add_burst(chirps[11], ranks, 5, 4)
    chirps[11].tx_slot = POST.tx_slots
    events = [FrameStart()] + [ChirpStart(chirp, int(env.rng.integers(20, 60))) for chirp in chirps]

    # Frame 1 without bursts has bit 55 clear
    quiet = [FrameStart(40)] + [ChirpStart(chirp, int(env.rng.integers(20, 60)))
                                for chirp in scene_chirps(env.rng, POST, targets)]
    await env.run(events + quiet)
    await env.wait_frames_done(2, 2 * POST_CYCLES, "frames 0 and 1")
    errors = await check_frames(env, [0, 1], 0, irq_numbers=[0])
    first, second = (fm.unpack_header(env.result(number).header) for number in (0, 1))
    env.progress(f"model header counts: frame 0 {first['blanked_count']}, frame 1 {second['blanked_count']}")
    fates = env.model.frames[0].fates
    if (not (first["blanked"] and first["blanked_count"]) or second["blanked"] or fates[7].stored
            or fates[7].blanked or fates[11].stored or fates[11].blanked):
        errors.append(f"stimulus does not give the intended counts: {first}, {second}, drops "
                      f"{fates[7].blanked}, {fates[11].blanked}")
    await check_blanked(env, errors, "frames 0 and 1")
    env.stop_watchdog()
    report(errors, "blank header")


@cocotb.test()
async def test_blank_scene(dut):
    """Point targets with strong bursts in a third of the chirps are still found, list exact."""
    env = FrameEnv(dut, seed_for("blank_scene"))
    await env.reset()
    env.start_watchdog(post_budget(POST, 1), "blank scene")
    await env.start_frames(POST)
    targets = random_targets(env.rng, POST, TARGETS, SNR_DB)
    chirps = scene_chirps(env.rng, POST, targets)
    lanes = ingest.lane_ranks(POST.lane_mask)
    for chirp in chirps:
        if env.rng.random() < 1 / 3:
            count = int(env.rng.integers(1, len(lanes) + 1))
            chosen = [int(lane) for lane in env.rng.choice(lanes, count, replace=False)]
            add_burst(chirp, chosen, int(env.rng.integers(0, POST.points - 4)), int(env.rng.integers(1, 8)),
                      part="both", level=int(env.rng.integers(12000, 26000)))
    await env.run([FrameStart()] + [ChirpStart(chirp, int(env.rng.integers(20, 60))) for chirp in chirps])
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")
    errors = env.check_captured(0) + env.check_cube(0)
    _, missed, _ = env.report_targets(0, targets)
    if missed:
        errors.append(f"{len(missed)} of {len(targets)} targets missed with bursts blanked")
    miss_report(len(targets), [(0, target) for target in missed])
    await check_blanked(env, errors, "scene")
    env.stop_watchdog()
    report(errors, "blank scene")
