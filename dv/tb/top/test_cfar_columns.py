"""Range CFAR windows longer than the map at K = 8"""

from dataclasses import replace

import numpy as np

import cocotb

from ddm_env import bands, ddm_profile, describe_setting, folded_bins, log_records
from frame_env import (FrameEnv, Target, check_frames, expected_irq, frame_profile, post_budget, random_targets,
                       scene_events)
from mrs_model import ddm
from mrs_model import detection as det
from mrs_model import range_path as rp
from top_env import report, seed_for

OS = det.MODE_ORDERED_STATISTIC
CA = det.MODE_CELL_AVERAGE
TARGETS = 3
SNR_DB = (20.0, 28.0)
RANGE_RANK = 3
DOPPLER_RANK = 48

# Noise on two lanes, one TX slot, 16 loops and the top 8 bins, ordered statistic without the Doppler pass
NOISE_64 = frame_profile(
    lane_mask=0x0003,
    log_size=6,
    tx_slots=1,
    log_loops=4,
    bin_start=56,
    bin_count=8,
    group_chirps=16,
    group_count=1,
    cfar=det.CfarSettings(mode=OS, doppler_enable=False,
                          range_window=det.Window(train=32, guard=1, rank=54, offset=0)),
)
NOISE_32 = replace(NOISE_64, log_size=5, bin_start=24, cfar=replace(
    NOISE_64.cfar, range_window=det.Window(train=27, guard=6, rank=17, offset=0)))

# Only the end bins have a training cell at GUARD 6, so the N = 32 frame also gets targets there
EDGE_TARGETS = [Target(0, 2, 24.0), Target(7, 6, 24.0), Target(0, 10, 24.0), Target(7, 14, 24.0)]


def longest(setting, log_loops, mode, range_guard, offsets):
    """Return a K = 8 profile with range TRAIN 32 and the longest Doppler window that the frame accepts.

    The Doppler window is TRAIN 32 with GUARD 8, or the largest GUARD that
    leaves a training cell when L (Ld in a DDM frame) is too short for 8.
    """
    profile = ddm_profile(setting, lane_mask=0x0003, log_size=6, log_loops=log_loops, bin_start=20, bin_count=8)
    doppler_guard = min(det.MAX_GUARD, det.doppler_reach(folded_bins(profile)) - 1)
    return replace(profile, cfar=det.CfarSettings(
        mode=mode,
        range_window=det.Window(train=det.MAX_TRAIN, guard=range_guard, rank=RANGE_RANK, offset=offsets[0]),
        doppler_window=det.Window(train=det.MAX_TRAIN, guard=doppler_guard, rank=DOPPLER_RANK, offset=offsets[1]),
    ))


def longest_frames(setting, log_loops, ordered_offsets, average_offsets):
    """GUARD 8, which leaves no range training cell at K = 8, then GUARD 1, in both modes."""
    return [
        ("ordered statistic, range GUARD 8", longest(setting, log_loops, OS, det.MAX_GUARD, (0x000, 0x000))),
        ("cell averaging, range GUARD 8", longest(setting, log_loops, CA, det.MAX_GUARD, (0x000, 0x000))),
        ("ordered statistic, range GUARD 1", longest(setting, log_loops, OS, 1, ordered_offsets)),
        ("cell averaging, range GUARD 1", longest(setting, log_loops, CA, 1, average_offsets)),
    ]


# TDM at L = 128, where the Doppler window keeps all 32 cells a side, and DDM at the smallest Ld of 8
TDM_FRAMES = longest_frames(ddm.TDM, 7, (0x040, 0x100), (0x100, 0x180))
DDM_FRAMES = longest_frames(bands(3, 2, (0, 1, 2)), 5, (0x000, 0x000), (0x000, 0x000))

# Add a DDM frame of Ld = 16, whose map of 128 cells is longer than the 67-cell window in range-pass order
DDM_FRAMES.append(("ordered statistic, range GUARD 1, Ld = 16",
                   longest(bands(1, 1, (0,)), 5, OS, 1, (0x000, 0x000))))


def range_training(profile):
    """Return n of every kept bin under the truncated range window of the detection chapter."""
    window = profile.cfar.range_window
    distance = np.abs(np.arange(profile.bin_count)[:, None] - np.arange(profile.bin_count)[None, :])
    return ((distance > window.guard) & (distance <= window.guard + window.train)).sum(axis=1)


def window_errors(env, number, profile):
    """Compare the model's range n with the window rule, and ask for an empty list where n is 0 everywhere."""
    found = env.result(number)
    expected = range_training(profile)
    _, _, count = det.range_pass(found.value, profile.cfar.range_window, profile.cfar.mode)
    errors = []
    if (count != expected[:, None]).any():
        errors.append(f"frame {number}: model range n {sorted(set(count.flat))}, the window rule gives "
                      f"{expected.tolist()}")
    if not expected.any() and found.records:
        errors.append(f"frame {number}: no cell has a range training cell, yet the model gives "
                      f"{len(found.records)} records")
    env.progress(f"frame {number}: range n by kept bin {expected.tolist()}, {len(found.records)} records expected")
    return errors


async def run_frames(env, frames, label, play):
    """Play one frame of each profile in turn and check it bit-exact with the model."""
    env.start_watchdog(sum(post_budget(profile) for _, profile in frames), label)
    await env.start_frames(frames[0][1])

    failures = []
    for number, (name, profile) in enumerate(frames):
        if profile.violations():
            failures.append(f"{name}: the model refuses the set, {profile.violations()}")
        if number:
            await env.set_profile(profile)
        env.progress(f"frame {number}: {name}, {describe_setting(profile)}, N {profile.points}, "
                     f"range window {profile.cfar.range_window}, Doppler window {profile.cfar.doppler_window}")
        since = env.cycles()
        await env.run(play(profile))
        await env.wait_frames_done(number + 1, 80_000, f"frame {number}")
        log_records(env, number)

        # Check the window, both cubes, the list, the counters and IRQ_STATUS
        errors = window_errors(env, number, profile)
        errors += await check_frames(env, [number], since, empty_lists=not range_training(profile).any())
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, [number]):
            errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        failures += [f"frame {number}, {name}: {line}" for line in errors]
        env.progress(f"frame {number}: {len(errors)} mismatches")
    env.stop_watchdog()
    report(failures, label)


def targets_play(env):
    # Keep one bin from each end, because at margin 2 the DDM picker can find no place for a third target
    def play(profile):
        targets = random_targets(env.rng, profile, TARGETS, SNR_DB, margin=1)
        env.progress("targets " + ", ".join(f"k {target.k} d {target.d}" for target in targets))
        return scene_events(env.rng, profile, targets)
    return play


@cocotb.test()
async def test_cfar_columns_noise(dut):
    """Ordered statistic at K = 8: noise at N = 64 with TRAIN 32, GUARD 1, RANK 54, then targets at the end bins at
    N = 32 with TRAIN 27, GUARD 6, RANK 17."""
    env = FrameEnv(dut, seed_for("cfar_columns_noise"))
    await env.reset()
    frames = [("N = 64, TRAIN 32, GUARD 1, RANK 54", NOISE_64), ("N = 32, TRAIN 27, GUARD 6, RANK 17", NOISE_32)]

    def play(profile):
        return scene_events(env.rng, profile, EDGE_TARGETS if profile is NOISE_32 else [])

    await run_frames(env, frames, "CFAR columns noise", play)


@cocotb.test()
async def test_cfar_columns_tdm(dut):
    """TDM at K = 8 and L = 128: range TRAIN 32 with GUARD 8 and 1, Doppler TRAIN 32 with GUARD 8, both modes."""
    env = FrameEnv(dut, seed_for("cfar_columns_tdm"))
    await env.reset()
    await run_frames(env, TDM_FRAMES, "CFAR columns TDM", targets_play(env))


@cocotb.test()
async def test_cfar_columns_ddm(dut):
    """DDM at K = 8 and Ld = 8: range TRAIN 32 with GUARD 8 and 1, Doppler TRAIN 32 with GUARD 2, both modes, then
    ordered statistic at Ld = 16."""
    env = FrameEnv(dut, seed_for("cfar_columns_ddm"))
    await env.reset()
    await run_frames(env, DDM_FRAMES, "CFAR columns DDM", targets_play(env))
