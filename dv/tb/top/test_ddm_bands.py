"""DDM band tables, rotations and folded cells"""

from dataclasses import replace

import numpy as np

import cocotb

from angle_env import READ_LATENCY_CYCLES, random_calibration
from ddm_env import (bands, crossing_bins, ddm_profile, describe_setting, folded_bins, log_records, record_cell,
                     rotation_errors, split_gathers, virtual_array, with_ddm)
from frame_env import (SPACING, FrameEnv, Target, check_frames, expected_irq, match_targets, post_budget,
                       random_targets, run_refusals, scene_events)
from mrs_model import ddm
from mrs_model import detection as det
from mrs_model import ingest
from mrs_model import range_path as rp
from test_axi_rules import AxiRules
from top_env import ChirpStart, FrameStart, report, seed_for

TARGETS = 3
SNR_DB = (20.0, 28.0)
ANGLE_CYCLES = 30_000

# Two lanes, 32 points and 32 chirps, Ld = 8 at M = 4
SMALL = ddm_profile(bands(3, 2, (0, 1, 2)), lane_mask=0x0003, log_size=5, log_loops=5, bin_start=0, bin_count=16)

# Four lanes, 64 points and 64 chirps, Ld = 16 at M = 4
MEDIUM = ddm_profile(bands(3, 2, (0, 1, 2)), lane_mask=0x000F, log_size=6, log_loops=6, bin_start=4, bin_count=32)


async def start(dut, name, profile, frames, **start_args):
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(post_budget(profile, frames) + frames * ANGLE_CYCLES, name)
    await env.start_frames(profile, **start_args)
    return env


async def frame_errors(env, number, since, label):
    """Check a frame bit-exact, with its IRQ_STATUS, and clear the interrupts."""
    log_records(env, number)
    errors = await check_frames(env, [number], since)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [number]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    return [f"{label}: {line}" for line in errors]


# ---------------------------------------------------------------------------
# Rotation tie


def even_chirp_events(rng, profile, k, amplitude=200.0):
    """Return a frame whose even chirps carry one range tone and whose odd chirps are zero.

    The Doppler spectrum of every channel then holds two equal bins, 0 and
    L / 2, so bands 0 and M / 2 of folded bin 0 get exactly the same total.
    """
    points, lanes = profile.points, ingest.NUM_LANES
    n = np.arange(points)
    phase = 2 * np.pi * (profile.bin_start + k) * n / points
    tone_i = np.rint(amplitude * np.cos(phase)).astype(np.int64)
    tone_q = np.rint(amplitude * np.sin(phase)).astype(np.int64)
    events = [FrameStart(64)]
    for loop in range(profile.loops):
        scale = 1 - loop % 2
        i = np.tile(tone_i * scale, (lanes, 1))
        q = np.tile(tone_q * scale, (lanes, 1))
        gaps = np.concatenate([[4], np.full(points - 1, SPACING, dtype=np.int64)])
        events.append(ChirpStart(ingest.Chirp(tx_slot=0, i=i, q=q, gaps=gaps), int(rng.integers(20, 60))))
    return events


def tie_errors(env, number, k, expected_rotation):
    """Check that the model's scores of folded cell (k, 0) tie and that the lower rotation is taken."""
    found = env.result(number)
    setting = found.profile.ddm
    folded = folded_bins(found.profile)
    _, rotation, scores = ddm.fold_cell(found.totals[k, 0::folded], setting)
    least = min(scores)
    tied = [s for s, score in enumerate(scores) if score == least]
    env.progress(f"frame {number}: cell ({k}, 0) scores {scores}, tied rotations {tied}, model s* {rotation}")
    errors = []
    if len(tied) < 2:
        errors.append(f"stimulus: frame {number} cell ({k}, 0) has no tie, scores {scores}")
    if rotation != expected_rotation:
        errors.append(f"frame {number}: the model picks rotation {rotation} of {tied}, expected {expected_rotation}")
    reported = [cell for cell in map(record_cell, found.records) if cell[0] == found.profile.bin_start + k]
    if (found.profile.bin_start + k, expected_rotation * folded, expected_rotation) not in reported:
        errors.append(f"frame {number}: the model lists {reported} at range bin {k}, expected resolved bin "
                      f"{expected_rotation * folded} with rotation {expected_rotation}")
    return errors


# Bands 1 to 3 leave band s empty at rotation s, so equal totals in bands 0 and 2 tie rotations 1 and 3.
# Bands 0 to 2 leave band s + 3 empty, so the same totals tie rotations 0 and 2.
TIE_PROFILES = (
    (with_ddm(SMALL, bands(3, 2, (1, 2, 3)), dc_enable=False), 1),
    (with_ddm(SMALL, bands(3, 2, (0, 1, 2)), dc_enable=False), 0),
)
TIE_BIN = 6


@cocotb.test()
async def test_ddm_rotation_tie(dut):
    """Equal totals in two bands tie two rotations: the lower one is taken, in both frames bit-exact."""
    env = await start(dut, "ddm_rotation_tie", TIE_PROFILES[0][0], len(TIE_PROFILES))
    errors = []
    since = 0
    for number, (profile, rotation) in enumerate(TIE_PROFILES):
        if number:
            await env.set_profile(profile)
            since = env.cycles()
        env.progress(f"frame {number}: {describe_setting(profile)}, tone at kept bin {TIE_BIN} in even chirps")
        await env.run(even_chirp_events(env.rng, profile, TIE_BIN))
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
        errors += tie_errors(env, number, TIE_BIN, rotation)
        errors += await frame_errors(env, number, since, f"frame {number}")
    env.stop_watchdog()
    report(errors, "DDM rotation tie")


# ---------------------------------------------------------------------------
# Refusals


def refused_sets(profile):
    """Return (label, profile) of DDM sets that the limit check refuses, each changing what a taken set would show."""
    no_guard = replace(profile.cfar, doppler_window=replace(profile.cfar.doppler_window, guard=0))
    small_bins = dict(log_loops=4, group_chirps=16, group_count=1, cfar=no_guard)
    many_cells = dict(lane_mask=0x0003, log_size=12, log_loops=6, bin_start=0, bin_count=4096, group_chirps=2,
                      group_count=32)
    guard = replace(profile.cfar, doppler_window=replace(profile.cfar.doppler_window,
                                                         guard=det.doppler_reach(folded_bins(profile))))
    sets = [
        ("symmetric band table (0, 2) at M = 4", with_ddm(profile, bands(2, 2, (0, 2)))),
        ("symmetric band table (0, 4, 8, 12) at M = 16", with_ddm(profile, bands(4, 4, (0, 4, 8, 12)),
                                                                    log_loops=7, group_chirps=128)),
        ("L = 16 at M = 4", with_ddm(profile, bands(3, 2, (1, 2, 3)), **small_bins)),
        ("T = M = 4", with_ddm(profile, bands(4, 2, (0, 1, 2, 3)))),
        ("band entries repeated", with_ddm(profile, bands(3, 2, (0, 1, 1)))),
        ("band entry M", with_ddm(profile, bands(2, 2, (0, 4)))),
        ("LOG_BANDS 0", with_ddm(profile, bands(1, 0, (0,)))),
        ("LOG_BANDS 5", with_ddm(profile, bands(1, 5, (0,)), log_loops=9, group_chirps=256, group_count=2)),
        ("TX_COUNT 0", with_ddm(profile, bands(0, 2, ()))),
        ("TX_COUNT 13", with_ddm(profile, replace(bands(12, 4, range(12)), tx_count=13), log_loops=7,
                                 group_chirps=128)),
        ("G x GROUP_COUNT = 2 L", with_ddm(profile, profile.ddm, group_chirps=profile.loops, group_count=2)),
        ("Doppler GUARD floor((Ld - 1) / 2)", with_ddm(profile, bands(3, 2, (1, 2, 3)), cfar=guard)),
        ("K x L / M = 131,072", with_ddm(profile, bands(1, 1, (0,)), **many_cells)),
    ]
    return sets


@cocotb.test()
async def test_ddm_refusals(dut):
    """Symmetric tables, L = 16 at M = 4 and every other DDM limit refused, each frame exact with the kept profile."""
    env = await start(dut, "ddm_refusals", SMALL, 14)
    refused = refused_sets(SMALL)
    for label, wrong in refused:
        env.progress(f"{label}: the model gives {wrong.violations()}")

    def play(number):
        return scene_events(env.rng, SMALL, random_targets(env.rng, SMALL, TARGETS, SNR_DB))

    failures = await run_refusals(env, SMALL, refused, play, first_label="accepted DDM profile")
    env.stop_watchdog()
    report(failures, "DDM refusals")


# ---------------------------------------------------------------------------
# Targets that share or neighbour folded cells


async def run_pair(dut, name, pair, check):
    env = await start(dut, name, MEDIUM, 1)
    extra = [target for target in random_targets(env.rng, MEDIUM, TARGETS + 2, SNR_DB)
             if all(abs(target.k - other.k) > 3 for other in pair)][:TARGETS]
    targets = list(pair) + extra
    env.progress(f"{describe_setting(MEDIUM)}, targets "
                 + ", ".join(f"k {t.k} d {t.d} ({t.snr_db:.0f} dB)" for t in targets))
    await env.run(scene_events(env.rng, MEDIUM, targets))
    await env.wait_frames_done(1, 60_000, "frame 0")
    found = env.result(0)
    errors = check(env, found, pair)
    errors += await frame_errors(env, 0, 0, "frame 0")
    env.stop_watchdog()
    return errors


def shared_cell_check(env, found, pair):
    """The stronger target keeps the cell, the weaker one is lost or given a wrong Doppler bin."""
    stronger, weaker = pair
    folded = folded_bins(found.profile)
    errors = []
    if stronger.d % folded != weaker.d % folded or stronger.k != weaker.k:
        errors.append("stimulus: the two targets do not share a folded cell")
    hits, missed, _ = match_targets(found.profile, pair, found.records)
    env.progress(f"the model finds {[(t.k, t.d) for t in hits]} and misses {[(t.k, t.d) for t in missed]}")
    if stronger not in hits:
        errors.append(f"the model misses the stronger target at k {stronger.k} d {stronger.d}")
    if weaker in hits:
        errors.append(f"the model reports the weaker target at k {weaker.k} d {weaker.d} at its own bin, the "
                      "chapter gives the cell one rotation")
    return errors


def neighbour_check(env, found, pair):
    """Both targets of neighbouring folded cells with different rotations are reported."""
    folded = folded_bins(found.profile)
    first, second = pair
    errors = []
    if abs(first.d % folded - second.d % folded) != 1 or first.d // folded == second.d // folded:
        errors.append("stimulus: the targets are not in neighbouring folded cells of different rotations")
    hits, missed, _ = match_targets(found.profile, pair, found.records)
    if missed:
        errors.append(f"the model misses {[(t.k, t.d) for t in missed]}, both must be reported")
    return errors


@cocotb.test()
async def test_ddm_shared_cell(dut):
    """Two targets at one range bin, 2 Ld bins apart, share a folded cell: the list is the model's, weaker lost."""
    folded = folded_bins(MEDIUM)
    pair = (Target(10, 5, 32.0), Target(10, 5 + 2 * folded, 24.0))
    errors = await run_pair(dut, "ddm_shared_cell", pair, shared_cell_check)
    report(errors, "DDM shared folded cell")


@cocotb.test()
async def test_ddm_neighbour_rotations(dut):
    """Targets in folded cells j = 6 and j = 7 with rotations 0 and 1, 17 bins apart and 3 dB apart: both listed."""
    folded = folded_bins(MEDIUM)
    pair = (Target(20, 6, 27.0), Target(20, 7 + folded, 24.0))
    errors = await run_pair(dut, "ddm_neighbour_rotations", pair, neighbour_check)
    report(errors, "DDM neighbouring rotations")


# ---------------------------------------------------------------------------
# Band counts


BAND_COUNTS = (
    ("M = 2, T = 1", with_ddm(SMALL, bands(1, 1, (1,)))),
    ("M = 16, T = 12", with_ddm(SMALL, bands(12, 4, (15, 2, 7, 0, 9, 4, 12, 1, 6, 11, 3, 8)), log_loops=7,
                                group_chirps=128)),
)


@cocotb.test()
async def test_ddm_band_counts(dut):
    """M = 2 with one transmitter, then M = 16 with twelve and Ld = 8: both frames bit-exact."""
    env = await start(dut, "ddm_band_counts", BAND_COUNTS[0][1], len(BAND_COUNTS))
    errors = []
    since = 0
    for number, (label, profile) in enumerate(BAND_COUNTS):
        if number:
            await env.set_profile(profile)
            since = env.cycles()
        targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
        env.progress(f"frame {number}: {label}, {describe_setting(profile)}, targets "
                     + ", ".join(f"k {t.k} d {t.d}" for t in targets))
        await env.run(scene_events(env.rng, profile, targets))
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
        errors += await frame_errors(env, number, since, label)
        errors += rotation_errors(env, number)
    env.stop_watchdog()
    report(errors, "DDM band counts")


# ---------------------------------------------------------------------------
# Gathers across a 512-byte boundary


# R = 3 and L = 64: a transmitter's three beats can straddle a 512-byte boundary
GATHER = ddm_profile(bands(3, 2, (0, 1, 2)), angle=True, lane_mask=0x0007, log_size=6, log_loops=6, bin_start=4,
                     bin_count=16, azimuth_log_size=4)


def crossing_target(rng, profile, snr_db):
    """Return a target one of whose transmitter bins has R beats across a 512-byte boundary."""
    size = 1 << profile.azimuth_log_size
    while True:
        k = int(rng.integers(2, profile.bin_count - 2))
        crossing = set(int(d) for d in crossing_bins(profile, k))
        candidates = [d for d in range(profile.loops)
                      if crossing & set(ddm.transmitter_bins(d, profile.ddm, profile.loops))]
        if candidates:
            d = int(rng.choice(candidates))
            return Target(k, d, float(rng.uniform(*snr_db)), azimuth=int(rng.integers(0, size)),
                          elevation=float(rng.uniform(0, 1 << profile.elevation_log_size)))


@cocotb.test()
async def test_ddm_gather_boundary(dut):
    """R = 3: a transmitter's gather across a 512-byte boundary is split, every burst rule kept, records exact."""
    env = FrameEnv(dut, seed_for("ddm_gather_boundary"))
    await env.reset()
    rules = AxiRules(dut)
    env.start_watchdog(post_budget(GATHER) + ANGLE_CYCLES, "DDM gather boundary")
    env.slow_memory(0.3)
    env.reader.latency = (0, READ_LATENCY_CYCLES)
    array_map = virtual_array(GATHER)
    await env.start_frames(GATHER, calibration=random_calibration(env.rng), array_map=array_map)
    first = crossing_target(env.rng, GATHER, (26.0, 30.0))
    others = [target for target in random_targets(env.rng, GATHER, TARGETS, SNR_DB)
              if abs(target.k - first.k) > 3 or target.d % folded_bins(GATHER) != first.d % folded_bins(GATHER)]
    targets = [first] + others[:TARGETS - 1]
    env.progress(f"{describe_setting(GATHER)}, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets)
                 + f", transmitter bins of the first {ddm.transmitter_bins(first.d, GATHER.ddm, GATHER.loops)}")
    await env.run(scene_events(env.rng, GATHER, targets, array_map=array_map))
    await env.wait_frames_done(1, 60_000 + ANGLE_CYCLES, "frame 0")
    rules.stop()

    errors = await frame_errors(env, 0, 0, "frame 0")
    split = split_gathers(env.result(0))
    env.progress(f"{len(split)} gathers end at a 512-byte boundary before their R beats, first "
                 f"{[(hex(address), beats) for address, beats in split[:4]]}; burst rules: "
                 + ", ".join(f"{name} {count}" for name, count in sorted(rules.counts.items())))
    if not split:
        errors.append("stimulus: no gather is split at a 512-byte boundary")
    errors += [f"AXI rule: {message}" for message in rules.violations]
    env.stop_watchdog()
    report(errors, "DDM gather boundary")
