"""Mode changes between full frames"""

import os

import cocotb

from frame_env import DOPPLER_CUBE_BASE, LIST_BASES, FrameEnv, frame_profile, post_budget
from load_env import check_gaps, check_range_wait, check_window, window
from sequence_env import CELL_AVERAGING, ORDERED, check_sequence, run_sequence
from top_env import CUBE_BASES, report, seed_for

# Valids at 40 Msps
SPACING = 10
FRAMES = int(os.environ.get("MODE_FRAMES", "4"))

# A long and a short profile, each with its own schedules, shifts, bins and CFAR settings
LONG = dict(log_size=9, log_loops=4, group_chirps=8, group_count=2, bin_start=40, bin_count=96,
            range_schedule=(0, 0, 1, 0, 0, 0, 1), range_out_shift=4,
            doppler_schedule=(0, 0, 0, 0, 0, 1, 0), doppler_out_shift=2, cfar=CELL_AVERAGING)
SHORT = dict(log_size=6, log_loops=6, group_chirps=64, group_count=1, bin_start=8, bin_count=32,
             range_schedule=(0, 0, 0, 0, 0, 0, 0), range_out_shift=3,
             doppler_schedule=(0, 0, 0, 1, 0, 0, 1), doppler_out_shift=1, cfar=ORDERED)


def mode_profiles(long, short, frames):
    """Alternate the two profiles with a new range window bank and Doppler window bank every frame.

    Bank 0 of every table is busy until the first commit, so frame 0 starts on bank 1.
    """
    profiles = []
    for number in range(frames):
        fields = long if number % 2 == 0 else short
        profiles.append(frame_profile(
            lane_mask=0x000F if number % 2 == 0 else 0x0C30,
            tx_slots=1,
            range_window_enable=True,
            doppler_window_enable=True,
            range_window_bank=(number + 1) % 2,
            doppler_window_bank=(number + 1) % 4,
            range_cube_bases=CUBE_BASES,
            doppler_cube_base=DOPPLER_CUBE_BASE if number % 2 == 0 else DOPPLER_CUBE_BASE + 0x4_0000,
            list_bases=LIST_BASES,
            **fields,
        ))
    return profiles


async def run_modes(dut, label, long, short, frames):
    env = FrameEnv(dut, seed_for(label))
    await env.reset()
    profiles = mode_profiles(long, short, frames)
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), label)
    errors, taken, final, log = await run_sequence(env, label, profiles, SPACING)
    errors += await check_sequence(env, profiles, log)
    for number in range(frames):
        check_window(window(f"{label} frame {number}", taken[number], taken[number + 1]), checked=False)
    errors += check_gaps(final, label)
    errors += check_range_wait(final, label)
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_frame_modes(dut):
    """512 points and 16 loops alternate with 64 points and 64 loops, every table and setting changed each frame."""
    await run_modes(dut, "frame modes", LONG, SHORT, FRAMES)
