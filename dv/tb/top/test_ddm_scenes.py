"""DDM point-target scenes over the whole Doppler span, found within one bin"""

import cocotb

from angle_env import random_calibration
from ddm_env import bands, beyond_fold, ddm_profile, describe_setting, folded_bins, virtual_array
from frame_env import FrameEnv, check_frames, miss_report, post_budget, random_targets, run_scenes, virtual_channels
from top_env import report, seed_for

# R = 4, T = 3 and M = 4, L = 64, twelve virtual channels on a line of 16 azimuth points, both windows on
PROFILE = ddm_profile(bands(3, 2, (0, 1, 3)), angle=True, lane_mask=0x000F, log_size=6, log_loops=6,
                      range_window_enable=True, doppler_window_enable=True, azimuth_log_size=4,
                      elevation_log_size=3)
SCENES = 3
REQUIRED_FRACTION = 0.95
ANGLE_CYCLES = 20_000

# Calibration near unity, so the scene's ideal channels keep their azimuth within one bin
CALIBRATION_SPREAD_DB = 0.3
CALIBRATION_SPREAD_DEGREES = 3.0


async def run_ddm_scenes(dut, label, scenes, batch, check_all):
    env = FrameEnv(dut, seed_for(label))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, scenes) + scenes * ANGLE_CYCLES, label)
    array_map = virtual_array(PROFILE)
    calibration = random_calibration(env.rng, CALIBRATION_SPREAD_DB, CALIBRATION_SPREAD_DEGREES)
    await env.start_frames(PROFILE, calibration=calibration, array_map=array_map)
    env.progress(f"{label}: {describe_setting(PROFILE)}, V {virtual_channels(PROFILE)}, {scenes} scenes")

    # Keep every target, to count those beyond the span of L / M bins
    picked = []

    def pick(rng, profile, count, snr_db):
        targets = random_targets(rng, profile, count, snr_db)
        picked.extend(targets)
        return targets

    errors, total, misses = await run_scenes(env, PROFILE, scenes, batch, array_map=array_map, pick=pick)
    beyond = beyond_fold(PROFILE, picked)
    env.progress(f"{beyond} of {len(picked)} targets lie beyond L / 2M = {folded_bins(PROFILE) // 2} bins from 0")
    if not beyond:
        errors.append("stimulus: no target beyond L / 2M bins, so the band resolution is not exercised")
    fraction = miss_report(total, misses)
    if fraction < REQUIRED_FRACTION:
        errors.append(f"{100 * fraction:.1f} % of {total} targets found in range, resolved Doppler and azimuth, at "
                      f"least {100 * REQUIRED_FRACTION:.0f} % required")
    if check_all:
        errors += await check_frames(env, list(range(scenes)), 0, irq_numbers=[0])
    else:
        errors += env.check_memory()
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_ddm_scenes(dut):
    """Three DDM scenes of one to three targets at 18 to 24 dB, found in range, resolved Doppler and azimuth."""
    await run_ddm_scenes(dut, "ddm_scenes", SCENES, SCENES, True)
