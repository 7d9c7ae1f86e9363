"""Stage-shift fields on a reduced build"""

from dataclasses import replace

import cocotb

from angle_env import angle_profile, log_angle, planar_array, random_calibration
from frame_env import (DOPPLER_CUBE_BASE, FrameEnv, check_frames, expected_irq, frame_profile, post_budget,
                       random_targets, scene_events)
from mrs_model import detection as det
from mrs_model import fft
from mrs_model import range_path as rp
from mrs_model.reorder import JOB_RANGE, Descriptor, transform_output
from top_env import SPACING, ChirpStart, EndFrame, FrameStart, radar_chirp, report, seed_for

BUILD_LOG_MAX_SIZE = 10
LANE_MASK = 0x3
TONE_SCALE = 0.25
RANGE_CYCLES = 40_000

# Range cases as (n, field, shift, OUT_SHIFT), one chirp each
RANGE_CASES = (
    (3, 4, 2, 4),
    (3, 6, 2, 4),
    (4, 3, 2, 4),
    (4, 4, 2, 4),
    (8, 1, 2, 6),
    (8, 2, 2, 6),
    (10, 0, 2, 8),
    (10, 1, 2, 8),
)

# Twelve channels on two rows of six, so every peak has an elevation transform
COLUMNS = 6
ROWS = 2
CFAR = det.CfarSettings(range_window=det.Window(train=4, guard=1, rank=4, offset=0x280))

# Give each frame its own range-Doppler cube, so a wrong word is not left over for the next frame
DOPPLER_CUBE_STEP = 0x1_0000


def single_field(field, shift):
    schedule = [0] * fft.NUM_STAGES
    schedule[field] = shift
    return tuple(schedule)


def moved_schedule(schedule):
    """Return the schedule with every field one position later, the last one lost."""
    return (0,) + tuple(schedule[:-1])


def range_outputs(profile, fate, schedule):
    """Return the kept bins of every lane of a stored chirp under a schedule."""
    desc = Descriptor(job=JOB_RANGE, out_shift=profile.range_out_shift, bin_start=profile.bin_start,
                      bin_count=profile.bin_count)
    outputs = []
    for rank in range(profile.lanes):
        samples, _ = transform_output(fate.y_i[rank], fate.y_q[rank], list(schedule), desc)
        outputs += [(sample.i, sample.q) for sample in samples]
    return outputs


def describe_field(name, log_size, schedule):
    field = next(index for index, shift in enumerate(schedule) if shift)
    state = "active" if field >= fft.first_active_stage(log_size) else "inactive"
    return f"{name} S{field} = {schedule[field]} at n = {log_size} ({state})"


def range_profile(log_size, field, shift, out_shift):
    """Return a range-only profile of two lanes, T = 1 and L = 16 with every bin kept.

    The commit check refuses an azimuth size above the build's even with the
    angle pass off, so the profile keeps the 8 points of this build.
    """
    profile = frame_profile(lane_mask=LANE_MASK, log_size=log_size, tx_slots=1, log_loops=4, bin_start=0,
                            bin_count=1 << log_size, group_chirps=1, group_count=16,
                            range_schedule=single_field(field, shift), range_out_shift=out_shift,
                            post_enable=False, azimuth_log_size=3)
    group = rp.largest_group(profile)
    return replace(profile, group_chirps=group, group_count=profile.positions // group)


# Frames with every pass, each with one field set in one schedule and the
# other schedules at zero, so that a wrong shift shows in its own pass
POST_FIELDS = (
    ("doppler", 6, 2, 2),
    ("doppler", 4, 5, 1),
    ("azimuth", 4, 4, 2),
    ("azimuth", 4, 6, 1),
    ("elevation", 4, 4, 2),
    ("elevation", 4, 6, 2),
)


def post_profile(number, transform, log_loops, field, shift):
    """Return a frame of 12 channels at N = 16 and K = 16 with the angle pass on."""
    schedule = {f"{transform}_schedule": single_field(field, shift)}
    return angle_profile(lane_mask=0xF, log_size=4, tx_slots=3, log_loops=log_loops, bin_start=0, bin_count=16,
                         group_chirps=3 << log_loops, group_count=1, range_out_shift=2, doppler_out_shift=4,
                         azimuth_out_shift=3, elevation_out_shift=1, cfar=CFAR,
                         doppler_cube_base=DOPPLER_CUBE_BASE + number * DOPPLER_CUBE_STEP, **schedule)


def new_errors(errors, reported):
    """Keep the mismatches not reported before, because the checks cover every earlier frame again."""
    fresh = [line for line in errors if line not in reported]
    reported.update(fresh)
    return fresh


def check_build(env):
    """Stop when the build is not the reduced one that the cases are chosen for."""
    built = int(env.dut.FftLogMaxSize.value)
    if built != BUILD_LOG_MAX_SIZE:
        raise AssertionError(f"mrs_top_tb is built with FftLogMaxSize {built}, the cases need {BUILD_LOG_MAX_SIZE}")
    env.progress(f"build: FftLogMaxSize {built}, AngleLogMaxAzimuth {int(env.dut.AngleLogMaxAzimuth.value)}, "
                 f"{env.lanes} lanes")


async def expect_taken(env, profile):
    refused = await env.read(rp.REG_CONFIG_ERRORS)
    if env.model.frames[-1].profile != profile:
        raise AssertionError("the model refused the set")
    if refused:
        raise AssertionError(f"CONFIG_ERRORS {refused}, the block refused the set")


@cocotb.test()
async def test_range_fields(dut):
    """Range schedules with one field set, at the smallest and largest sizes of the build, one chirp each."""
    env = FrameEnv(dut, seed_for("reduced_range_fields"))
    check_build(env)
    await env.reset()
    profiles = [range_profile(*case) for case in RANGE_CASES]
    env.start_watchdog(sum(profile.points * (SPACING + 3) + RANGE_CYCLES for profile in profiles), "range fields")
    lane_dc = env.rng.integers(-3000, 3001, (2, 16))
    await env.start_frames(profiles[0], irq_enable=rp.IRQ_FRAME_DONE)

    errors = []
    reported = set()
    since = 0
    for number, profile in enumerate(profiles):
        label = describe_field("RANGE_SCHEDULE", profile.log_size, profile.range_schedule)
        if number:
            await env.set_profile(profile)
            since = env.cycles()
        env.progress(f"frame {number}: {label}, OUT_SHIFT {profile.range_out_shift}")

        # Play one chirp, then end the frame
        chirp = radar_chirp(env.rng, 0, profile.points, lane_dc=lane_dc, tone_scale=TONE_SCALE)
        events = [FrameStart(), ChirpStart(chirp), EndFrame()]
        await env.run(events)
        await expect_taken(env, profile)
        await env.wait_frames_done(number + 1, RANGE_CYCLES, f"frame {number}")

        # Make sure the case tells the positions apart
        stored = env.model.frames[-1].stored
        if not stored:
            errors.append(f"{label}: the model dropped the chirp")
        elif range_outputs(profile, stored[0], profile.range_schedule) == \
                range_outputs(profile, stored[0], moved_schedule(profile.range_schedule)):
            errors.append(f"{label}: the bins are the same with every field one position later, "
                          "so the case cannot tell the positions apart")

        # Compare the cube, the counters and the interrupts, then clear them
        frame_errors = await check_frames(env, [], since)
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, []):
            frame_errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, []):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        frame_errors = new_errors(frame_errors, reported)
        errors += [f"{label}: {line}" for line in frame_errors]
        env.progress(f"frame {number}: {len(env.model.frames[-1].words)} words, {len(frame_errors)} new mismatches")

    env.stop_watchdog()
    report(errors, "range fields")


@cocotb.test()
async def test_post_fields(dut):
    """Doppler, azimuth and elevation schedules with one field set, one frame with every pass each, exact."""
    env = FrameEnv(dut, seed_for("reduced_post_fields"))
    check_build(env)
    await env.reset()
    profiles = [post_profile(number, *case) for number, case in enumerate(POST_FIELDS)]
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), "post fields")
    array_map = planar_array(COLUMNS, ROWS)
    await env.start_frames(profiles[0], calibration=random_calibration(env.rng), array_map=array_map)

    errors = []
    reported = set()
    since = 0
    for number, (case, profile) in enumerate(zip(POST_FIELDS, profiles)):
        transform = case[0]
        log_size = profile.log_loops if transform == "doppler" else getattr(profile, f"{transform}_log_size")
        label = describe_field(f"{transform.upper()}_SCHEDULE", log_size, getattr(profile, f"{transform}_schedule"))
        if number:
            await env.set_profile(profile)
            since = env.cycles()
        env.progress(f"frame {number}: {label}, L {profile.loops}")

        # Play a frame of point targets
        targets = random_targets(env.rng, profile, 3, (22.0, 30.0))
        await env.run(scene_events(env.rng, profile, targets, array_map=array_map))
        await expect_taken(env, profile)
        await env.wait_frames_done(number + 1, post_budget(profile), f"frame {number}")

        # Compare both cubes, the list, the reads and the counters
        frame_errors = await check_frames(env, [number], since)
        log_angle(env, number)
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, [number]):
            frame_errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0

        # Make sure the azimuth and elevation transforms ran
        found = env.result(number)
        if not any(word >> 193 & 1 for word in found.records):
            frame_errors.append("no record has an azimuth peak, so the angle schedules are not exercised")
        frame_errors = new_errors(frame_errors, reported)
        errors += [f"{label}: {line}" for line in frame_errors]
        env.progress(f"frame {number}: {len(found.records)} records, {len(frame_errors)} new mismatches")

    env.stop_watchdog()
    report(errors, "post fields")
