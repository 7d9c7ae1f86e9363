"""DDM frame of 192 virtual channels bit-exact"""

import cocotb

from angle_env import random_calibration
from ddm_env import bands, beyond_fold, ddm_profile, describe_setting, log_records, rotation_errors, virtual_array
from frame_env import FrameEnv, check_frames, expected_irq, post_budget, random_targets, scene_events, virtual_channels
from mrs_model import range_path as rp
from top_env import report, seed_for

# R = 16 and T = 12 in a shuffled table of M = 16 bands, L = 256, on 256 azimuth points
SETTING = bands(12, 4, (3, 7, 0, 11, 5, 1, 9, 2, 10, 4, 8, 6))
PROFILE = ddm_profile(SETTING, angle=True, lane_mask=0xFFFF, log_size=6, log_loops=8, bin_start=4, bin_count=32,
                      range_window_enable=True, doppler_window_enable=True, azimuth_log_size=8, azimuth_out_shift=4,
                      elevation_log_size=3)
TARGETS = 6
SNR_DB = (20.0, 28.0)
ANGLE_CYCLES = 200_000


@cocotb.test()
async def test_ddm_full(dut):
    """R = 16, T = 12, M = 16 and L = 256: range cube, range-Doppler cube, list and angle records bit-exact."""
    env = FrameEnv(dut, seed_for("ddm_full"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE) + ANGLE_CYCLES, "DDM full")
    env.slow_memory(0.2)
    array_map = virtual_array(PROFILE)
    await env.start_frames(PROFILE, calibration=random_calibration(env.rng), array_map=array_map)
    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    env.progress(f"frame 0: {describe_setting(PROFILE)}, V {virtual_channels(PROFILE)}, "
                 f"{beyond_fold(PROFILE, targets)} targets beyond L / 2M, targets "
                 + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}" for t in targets))
    await env.run(scene_events(env.rng, PROFILE, targets, array_map=array_map,
                               range_table=env.tables.get(PROFILE.range_window_bank),
                               doppler_table=env.doppler_tables.get(PROFILE.doppler_window_bank)))
    await env.wait_frames_done(1, 100_000 + ANGLE_CYCLES, "frame 0")
    log_records(env, 0)
    errors = await check_frames(env, [0], 0)
    errors += rotation_errors(env, 0)
    if not any(word >> 193 & 1 for word in env.result(0).records):
        errors.append("no record has an azimuth peak, so the angle fields are not exercised")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0]):#x}")
    env.stop_watchdog()
    report(errors, "DDM full")
