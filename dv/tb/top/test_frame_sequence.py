"""Long frame followed by short frames"""

import cocotb

from frame_env import DOPPLER_CUBE_BASE, LIST_BASES, FrameEnv, frame_profile, post_budget
from load_env import check_gaps, check_range_wait, check_window, window
from sequence_env import CELL_AVERAGING, ORDERED, check_sequence, run_sequence
from top_env import CUBE_BASES, log, report, seed_for

# Valids at 40 Msps
SPACING = 10
SHORT_FRAMES = 3

LONG = dict(lane_mask=0x00F0, log_size=9, log_loops=4, group_chirps=8, group_count=2, bin_start=128,
            bin_count=256, range_schedule=(0, 0, 0, 1, 0, 0, 0), range_out_shift=4,
            doppler_schedule=(0, 0, 0, 0, 0, 0, 1), doppler_out_shift=2, cfar=CELL_AVERAGING)
SHORT = dict(lane_mask=0x0303, log_size=6, log_loops=5, group_chirps=32, group_count=1, bin_start=16,
             bin_count=32, range_schedule=(0, 0, 0, 0, 0, 1, 0), range_out_shift=2,
             doppler_schedule=(0, 0, 0, 0, 0, 0, 0), doppler_out_shift=2, cfar=ORDERED)

# A frame of 16-point chirps whose one group closes while the last group of LONG is still read
TINY = dict(lane_mask=0x0303, log_size=4, log_loops=4, group_chirps=16, group_count=1, bin_start=0,
            bin_count=16, range_schedule=(0, 0, 0, 0, 0, 1, 1), range_out_shift=1,
            doppler_schedule=(0, 0, 0, 0, 0, 1, 0), doppler_out_shift=2, cfar=ORDERED)

# The same in groups of one chirp, so every chirp gives the Doppler pass of LONG a range job to meet
TINY_SINGLE_GROUPS = dict(TINY, group_chirps=1, group_count=16)

# Start the second tiny frame once the last group of LONG has been read, during the Doppler pass of LONG
LATE_TINY_GAP = 9000


def sequence_profiles(long, short, short_frames):
    return frame_profiles([long] + [short] * short_frames)


def frame_profiles(field_sets):
    profiles = []
    for number, fields in enumerate(field_sets):
        profiles.append(frame_profile(
            tx_slots=1,
            range_window_enable=False,
            doppler_window_enable=False,
            range_cube_bases=CUBE_BASES,
            doppler_cube_base=DOPPLER_CUBE_BASE if number == 0 else DOPPLER_CUBE_BASE + 0x8_0000,
            list_bases=LIST_BASES,
            **fields,
        ))
    return profiles


# Transforms that started in the advancing cycle after the previous one ended, by kind of change
abutting = {}


def count_abutting(final, label):
    """Print and keep the transforms that started in the cycle after the previous one ended."""
    counts = {
        "range to Doppler": final.abut_range_doppler,
        "Doppler to range": final.abut_doppler_range,
        "range to range of another size or schedule": final.abut_range_change,
    }
    log(f"{label}: transforms starting in the cycle after the previous one ended: "
        + ", ".join(f"{name} {count}" for name, count in counts.items()))
    abutting.update(counts)


def check_abutting(names, label):
    if not abutting:
        return [f"{label}: no figures, test_size_changes did not get that far"]
    return [f"{label}: no {name} change in the cycle after a transform ended" for name in names
            if abutting[name] == 0]


async def run_frames(dut, label, profiles, frame_gaps=None):
    env = FrameEnv(dut, seed_for(label))
    await env.reset()
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), label)
    doppler = profiles[0].bin_count * profiles[0].channels * profiles[0].loops
    env.progress(f"{label}: first frame of {doppler} Doppler samples, then {len(profiles) - 1} shorter frames")
    errors, taken, final, beat_log = await run_sequence(env, label, profiles, SPACING, fraction=0.05,
                                                        frame_gaps=frame_gaps)
    errors += await check_sequence(env, profiles, beat_log)
    for number in range(len(profiles)):
        check_window(window(f"{label} frame {number}", taken[number], taken[number + 1]), checked=False)
    errors += check_gaps(final, label)
    errors += check_range_wait(final, label)
    return env, errors, final


@cocotb.test()
async def test_long_then_short(dut):
    """512 points with 256 bins kept, then three frames of 64 points and 32 loops, none aborted, all exact."""
    profiles = sequence_profiles(LONG, SHORT, SHORT_FRAMES)
    env, errors, _ = await run_frames(dut, "long then short", profiles)
    env.stop_watchdog()
    report(errors, "long then short")


@cocotb.test()
async def test_size_changes(dut):
    """Range of another size, Doppler after range and range after Doppler, each in the cycle after a transform."""
    profiles = frame_profiles([LONG, TINY, TINY_SINGLE_GROUPS])
    env, errors, final = await run_frames(dut, "size changes", profiles, frame_gaps=[32, 32, LATE_TINY_GAP])
    count_abutting(final, "size changes")
    errors += check_abutting(["range to Doppler", "range to range of another size or schedule"], "size changes")
    env.stop_watchdog()
    report(errors, "size changes")


@cocotb.test()
async def test_doppler_to_range_change(dut):
    """A range transform starts in the cycle after a Doppler transform ended, in the frames of test_size_changes."""
    report(check_abutting(["Doppler to range"], "Doppler to range"), "Doppler to range")
