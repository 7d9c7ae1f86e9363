"""TDM and DDM frames in turn under traffic"""

import cocotb

from ddm_env import bands, ddm_profile, describe_setting, rotation_errors, with_ddm
from frame_env import DOPPLER_CUBE_BASE, LIST_BASES, FrameEnv, frame_profile, post_budget, random_targets, scene_events
from mrs_model import ddm
from sequence_env import CELL_AVERAGING, ORDERED, check_sequence, run_sequence
from test_abort_command import NOISE_PEAKS
from test_overload import run_dense
from top_env import CUBE_BASES, report, seed_for

# Valids at 40 Msps
SPACING = 10

# DDM fields that a TDM frame must ignore
LEFTOVER = bands(5, 3, (0, 3, 1, 6, 2), enable=False)


def mode_profiles():
    """Return DDM at M = 4, TDM, DDM at M = 8 and TDM, each with its own sizes, banks, cubes and CFAR."""
    shared = dict(range_window_enable=True, doppler_window_enable=True, range_cube_bases=CUBE_BASES,
                  list_bases=LIST_BASES)
    profiles = [
        ddm_profile(bands(3, 2, (2, 0, 1)), lane_mask=0x000F, log_size=6, log_loops=6, bin_start=8, bin_count=32,
                    range_out_shift=3, doppler_schedule=(0, 0, 0, 0, 0, 1, 0), doppler_out_shift=1,
                    cfar=CELL_AVERAGING, **shared),
        with_ddm(frame_profile(lane_mask=0x0C30, log_size=7, tx_slots=2, log_loops=4, bin_start=16, bin_count=48,
                               group_chirps=32, group_count=1, range_out_shift=3, doppler_out_shift=2, cfar=ORDERED,
                               **shared), LEFTOVER),
        ddm_profile(bands(5, 3, (0, 3, 1, 6, 2)), lane_mask=0x0003, log_size=7, log_loops=6, bin_start=4,
                    bin_count=40, range_schedule=(0, 0, 0, 0, 0, 0, 1), range_out_shift=2, doppler_out_shift=2,
                    cfar=ORDERED, **shared),
        with_ddm(frame_profile(lane_mask=0x00F0, log_size=6, tx_slots=1, log_loops=5, bin_start=0, bin_count=32,
                               group_chirps=32, group_count=1, range_out_shift=2, doppler_out_shift=2,
                               cfar=CELL_AVERAGING, **shared), ddm.TDM),
    ]

    # Give each frame new window banks and every other frame the second range-Doppler cube
    for number, profile in enumerate(profiles):
        profile.range_window_bank = (number + 1) % 2
        profile.doppler_window_bank = (number + 1) % 4
        profile.doppler_cube_base = DOPPLER_CUBE_BASE + (number % 2) * 0x4_0000
    return profiles


@cocotb.test()
async def test_ddm_modes(dut):
    """DDM at M = 4, TDM, DDM at M = 8 and TDM back to back, each committed during the frame before, all exact."""
    label = "DDM modes"
    env = FrameEnv(dut, seed_for("ddm_modes"))
    await env.reset()
    profiles = mode_profiles()
    for number, profile in enumerate(profiles):
        env.progress(f"frame {number}: {describe_setting(profile)}")
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), label)
    errors, _, _, owners = await run_sequence(env, label, profiles, SPACING)
    errors += await check_sequence(env, profiles, owners)
    for number, profile in enumerate(profiles):
        if profile.ddm_enabled:
            errors += rotation_errors(env, number)
    env.stop_watchdog()
    report(errors, label)


# Four lanes, 32 points and 32 chirps at M = 4, A = 16, and a CFAR that lists most noise peaks, so the angle pass
# takes longer than the chirps
DENSE = ddm_profile(bands(3, 2, (0, 1, 2)), angle=True, lane_mask=0x000F, log_size=5, log_loops=5, bin_start=0,
                    bin_count=32, range_out_shift=3, doppler_out_shift=2, azimuth_log_size=4, azimuth_out_shift=3,
                    elevation_out_shift=0, cfar=NOISE_PEAKS)
DENSE_TARGETS = 3
DENSE_SNR_DB = (20.0, 28.0)


def dense_frames(env, profile, count, array_map):
    """Return frames of a few targets each, valids as close as the ingest allows."""
    frames = []
    for _ in range(count):
        targets = random_targets(env.rng, profile, DENSE_TARGETS, DENSE_SNR_DB)
        frames.append(scene_events(env.rng, profile, targets, chirp_gap=(12, 16), array_map=array_map))
    return frames


@cocotb.test()
async def test_ddm_overload(dut):
    """DDM frames with the angle pass back to back: no drop, completed frames exact, aborts as the slot rule says."""
    await run_dense(dut, "back to back", "ddm overload", profile=DENSE, build=dense_frames)
