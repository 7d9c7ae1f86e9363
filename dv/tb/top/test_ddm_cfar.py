"""CFAR windows on short cyclic Doppler spans, TDM and DDM"""

from dataclasses import replace

import cocotb

from ddm_env import bands, ddm_profile, describe_setting, folded_bins, log_records, with_ddm
from frame_env import FrameEnv, check_frames, expected_irq, post_budget, random_targets, run_refusals, scene_events
from mrs_model import ddm
from mrs_model import detection as det
from mrs_model import range_path as rp
from top_env import report, seed_for

TARGETS = 4
SNR_DB = (20.0, 28.0)

# Range TRAIN 32 and GUARD 8 over 96 kept bins, Doppler TRAIN 32 with the largest GUARD that leaves a training cell
RANGE_WINDOW = det.Window(train=32, guard=8, rank=40, offset=0x200)


def cfar_setting(mode, folded):
    """Return a CFAR of TRAIN 32 both ways, the Doppler GUARD one below floor((Ld - 1) / 2)."""
    guard = det.doppler_reach(folded) - 1
    doppler = det.Window(train=32, guard=guard, rank=33, offset=0x280)
    return det.CfarSettings(mode=mode, range_window=RANGE_WINDOW, doppler_window=doppler)


def cfar_profile(setting, log_loops, mode):
    profile = ddm_profile(setting, lane_mask=0x0003, log_size=7, log_loops=log_loops, bin_start=8, bin_count=96)
    return replace(profile, cfar=cfar_setting(mode, folded_bins(profile)))


# Ld = 8 and Ld = 16 in DDM frames, L = 16 in a TDM frame of two TX slots
DDM_8 = cfar_profile(bands(3, 2, (0, 1, 2)), 5, det.MODE_CELL_AVERAGE)
DDM_16 = cfar_profile(bands(3, 2, (2, 3, 0)), 6, det.MODE_ORDERED_STATISTIC)
DDM_16_AVERAGE = replace(DDM_16, cfar=replace(DDM_16.cfar, mode=det.MODE_CELL_AVERAGE))
TDM_16 = with_ddm(replace(cfar_profile(ddm.TDM, 4, det.MODE_ORDERED_STATISTIC), tx_slots=2, group_chirps=32),
                  bands(5, 3, (0, 1, 2, 3, 4), enable=False))
ACCEPTED = (("DDM Ld = 16, ordered statistic", DDM_16), ("TDM L = 16, ordered statistic", TDM_16),
            ("DDM Ld = 16, cell averaging", DDM_16_AVERAGE))


def with_doppler_guard(profile, guard):
    window = replace(profile.cfar.doppler_window, guard=guard)
    return replace(profile, cfar=replace(profile.cfar, doppler_window=window))


# GUARD 8 with TRAIN 32, and the first GUARD that leaves no training cell
REFUSED = [
    ("DDM Ld = 8, GUARD 8", with_doppler_guard(DDM_8, 8)),
    ("DDM Ld = 8, GUARD 3", with_doppler_guard(DDM_8, 3)),
    ("DDM Ld = 16, GUARD 8", with_doppler_guard(DDM_16, 8)),
    ("DDM Ld = 16, GUARD 7", with_doppler_guard(DDM_16, 7)),
    ("TDM L = 16, GUARD 8", with_doppler_guard(TDM_16, 8)),
    ("TDM L = 16, GUARD 7", with_doppler_guard(TDM_16, 7)),
]


def play(env, profile):
    targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
    env.progress(f"{describe_setting(profile)}, Doppler window {profile.cfar.doppler_window}, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    return scene_events(env.rng, profile, targets)


@cocotb.test()
async def test_ddm_cfar(dut):
    """TRAIN 32 at Ld = 8 and 16 and at TDM L = 16: windows without a training cell refused, the others exact."""
    env = FrameEnv(dut, seed_for("ddm_cfar"))
    await env.reset()
    frames = 1 + len(REFUSED) + len(ACCEPTED)
    env.start_watchdog(post_budget(DDM_16, frames), "DDM CFAR")
    await env.start_frames(DDM_8)

    # Refuse each window on the DDM frame of Ld = 8
    failures = await run_refusals(env, DDM_8, REFUSED, lambda number: play(env, DDM_8),
                                  first_label="DDM Ld = 8, cell averaging")
    log_records(env, 0)

    # Take the other spans one frame each
    for label, profile in ACCEPTED:
        number = len(env.model.frames)
        if profile.violations():
            failures.append(f"{label}: the model refuses the set, {profile.violations()}")
        await env.set_profile(profile)
        since = env.cycles()
        await env.run(play(env, profile))
        await env.wait_frames_done(number + 1, 80_000, label)
        log_records(env, number)
        errors = await check_frames(env, [number], since)
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, [number]):
            errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        failures += [f"frame {number}, {label}: {line}" for line in errors]
    env.stop_watchdog()
    report(failures, "DDM CFAR")
