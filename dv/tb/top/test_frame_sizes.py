"""Mode changes between frames of different cube sizes"""

from dataclasses import replace

import cocotb

from attribution import Attribution
from frame_env import DOPPLER_CUBE_BASE, LIST_BASES, FrameEnv, frame_profile, post_budget
from sequence_env import CELL_AVERAGING, ORDERED, check_sequence, run_sequence
from top_env import CUBE_BASES, report, seed_for

SPACING = 10
TARGETS = [5, 1, 2, 4]

# Range-Doppler cubes of 12, 8, 4 and 12 KiB
LARGE = dict(lane_mask=0x000F, log_size=6, log_loops=4, group_chirps=16, group_count=1, bin_start=8, bin_count=48,
             range_schedule=(0, 0, 0, 0, 0, 1, 0), range_out_shift=2, doppler_schedule=(0, 0, 0, 0, 0, 0, 1),
             doppler_out_shift=2, cfar=CELL_AVERAGING)
DEEP = dict(lane_mask=0x0C30, log_size=5, log_loops=5, group_chirps=32, group_count=1, bin_start=4, bin_count=16,
            range_schedule=(0, 0, 0, 0, 0, 0, 0), range_out_shift=3, doppler_schedule=(0, 0, 0, 0, 1, 0, 0),
            doppler_out_shift=1, cfar=ORDERED)
SMALL = dict(lane_mask=0x000F, log_size=7, log_loops=4, group_chirps=16, group_count=1, bin_start=24, bin_count=16,
             range_schedule=(0, 0, 0, 0, 0, 1, 0), range_out_shift=2, doppler_schedule=(0, 0, 0, 0, 0, 0, 1),
             doppler_out_shift=2, cfar=ORDERED)

# Range cubes packed end to end, and frame 3's cube inside frame 0's old one
RANGE = CUBE_BASES[0]
RANGE_BASES = [(RANGE, RANGE + 0x4000, RANGE + 0x6000)] * 3 + [(RANGE + 0x1000, RANGE + 0x4000, RANGE + 0x6000)]

# Frames 0, 1 and 3 share the range-Doppler base, frame 2 sits in the top third of frame 0's cube
DOPPLER_BASES = [DOPPLER_CUBE_BASE, DOPPLER_CUBE_BASE, DOPPLER_CUBE_BASE + 0x2000, DOPPLER_CUBE_BASE]

# Frame 2's list lies inside the span that frame 0's list could fill
LIST_PAIRS = [LIST_BASES, LIST_BASES, (LIST_BASES[0] + 0x1000, LIST_BASES[1]), LIST_BASES]


def size_profiles():
    profiles = []
    for number, fields in enumerate([LARGE, DEEP, SMALL, LARGE]):
        profiles.append(frame_profile(tx_slots=1, range_window_enable=False, doppler_window_enable=False,
                                      range_cube_bases=RANGE_BASES[number], doppler_cube_base=DOPPLER_BASES[number],
                                      list_bases=LIST_PAIRS[number], **fields))
    return profiles


def order_errors(env, owners, profiles):
    """Check that the stimulus defeats attribution by write order, and that the lists differ in length."""
    errors = []
    counts = [len(env.result(number).records) for number in range(len(profiles))]
    env.progress(f"records per frame {counts}, range-Doppler cubes of "
                 f"{[profile.cube_bytes() for profile in profiles]} bytes")
    if any(first == second for first, second in zip(counts, counts[1:])):
        errors.append(f"stimulus: consecutive frames list the same number of records {counts}")

    # Count the frame-2 beats that write order would give to frame 1, as the second write of their address
    first_writers = set(owners.doppler_beats(0)[0])
    moved = sum(1 for address in owners.doppler_beats(2)[0]
                if address in first_writers and address not in owners.doppler_beats(1)[0])
    env.progress(f"{moved} range-Doppler beats of frame 2 would go to frame 1 by write order")
    if moved == 0:
        errors.append("stimulus: no range-Doppler beat is placed where write order would give it to the wrong frame")

    # Move frame 2's cube to the shared base on paper, and expect its writes to find no owner
    frames = [replace(frame, profile=replace(frame.profile, doppler_cube_base=DOPPLER_CUBE_BASE))
              if frame.number == 2 else frame for frame in env.model.frames]
    misplaced = Attribution(frames, env.frame_starts, env.write_log(), env.read_log())
    env.progress(f"with frame 2's cube at the shared base: {len(misplaced.errors)} owner errors, first "
                 f"{misplaced.errors[:1]}")
    if not misplaced.errors:
        errors.append("owners: frame 2's cube moved to the shared base on paper, yet no write lost its owner")
    return errors


@cocotb.test()
async def test_frame_sizes(dut):
    """Four frames of 12, 8, 4 and 12 KiB cubes with other N, K and L, regions overlapping, every frame exact."""
    label = "frame sizes"
    env = FrameEnv(dut, seed_for(label))
    await env.reset()
    profiles = size_profiles()
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), label)
    errors, _, _, owners = await run_sequence(env, label, profiles, SPACING, targets=TARGETS)
    errors += await check_sequence(env, profiles, owners)
    errors += order_errors(env, owners, profiles)
    env.stop_watchdog()
    report(errors, label)
