"""Range transforms that become ready as a pipeline finishes or idles"""

import cocotb

from angle_env import angle_profile, grid_cfar, linear_array, random_calibration
from frame_env import FrameEnv, post_budget
from load_env import JOB_NAMES, MAX_IDLE_CYCLES, NUM_PIPELINES, check_gaps, check_range_wait
from sequence_env import check_sequence, run_sequence
from test_range_load import grid_scene
from top_env import log, report, seed_for

LANE_MASK = 0x7DF7
SPACING = (8,)
CHIRP_GAP = (16, 80)
MEMORY_LATENCY = (20, 120)

# Slow cube reads leave the angle unit idle between transforms more often
READ_LATENCY = (60, 240)

# The second frame starts once the first frame's last chirp has left the chirp buffer
FRAME_GAPS = (64, 3000)
ANGLE_RECORD_CYCLES = 400
ANGLE_KINDS = (JOB_NAMES.index("azimuth"), JOB_NAMES.index("elevation"))
COUNT_BITS = 32


def gap_profiles():
    """Return a short frame with a target grid and its angle pass, then a frame of many short chirps.

    The chirps of the second frame close one group each while the first frame's Doppler and angle transforms
    run, at random offsets, so that many of their range transforms become ready on the cycle after some
    transform ends.
    """
    common = dict(lane_mask=LANE_MASK, tx_slots=1, group_chirps=1, range_out_shift=5, azimuth_log_size=6,
                  elevation_log_size=3, azimuth_out_shift=3, elevation_out_shift=0)
    lead = angle_profile(log_size=8, log_loops=4, group_count=16, bin_start=0, bin_count=48, cfar=grid_cfar(),
                         calibration_bank=1, array_map_bank=1, **common)
    probe = angle_profile(log_size=6, log_loops=8, group_count=256, bin_start=0, bin_count=16,
                          calibration_bank=2, array_map_bank=2, **common)
    return [lead, probe]


def next_ready(dut):
    """Return the gaps opened by a range transform ready one cycle after the last sample, by pipeline and kind."""
    raw = int(dut.u_load_monitor.monitor_next_ready.value)
    counts = [[0] * len(JOB_NAMES) for _ in range(NUM_PIPELINES)]
    for pipe in range(NUM_PIPELINES):
        for kind in range(len(JOB_NAMES)):
            counts[pipe][kind] = raw >> (COUNT_BITS * (pipe * len(JOB_NAMES) + kind)) & ((1 << COUNT_BITS) - 1)
    gaps = int(dut.u_load_monitor.monitor_max_next_gap.value)
    return counts, [gaps >> (COUNT_BITS * pipe) & ((1 << COUNT_BITS) - 1) for pipe in range(NUM_PIPELINES)]


@cocotb.test()
async def test_range_start_gap(dut):
    """Range transforms ready on the cycle after an angle transform or while idle start within 8 idle cycles."""
    label = "range start gap"
    env = FrameEnv(dut, seed_for("range_start_gap"))
    await env.reset()
    env.memory.latency = MEMORY_LATENCY
    env.reader.latency = READ_LATENCY
    profiles = gap_profiles()

    # Draw the angle tables and the grid of the first frame
    tables = [(random_calibration(env.rng), linear_array(profile.channels, 1 << profile.azimuth_log_size))
              for profile in profiles]
    targets, lead_chirps = grid_scene(env.rng, profiles[0], tables[0][1])
    scenes = [lead_chirps, None]
    budget = sum(post_budget(profile) for profile in profiles) + ANGLE_RECORD_CYCLES * len(targets)
    env.start_watchdog(budget + 200_000, label)
    env.progress(f"frame 0: N {profiles[0].points}, R {profiles[0].lanes}, {len(targets)} grid targets; frame 1: "
                 f"{profiles[1].loops} chirps of {profiles[1].points} points, one group each")

    # Play both frames and check every output against the model
    errors, taken, final, beat_log = await run_sequence(env, label, profiles, SPACING, CHIRP_GAP, fraction=0.05,
                                                        frame_gaps=FRAME_GAPS, angle_tables=tables, scenes=scenes)
    errors += await check_sequence(env, profiles, beat_log)

    # Check every gap with work queued in its first cycle, and the starts from idle
    errors += check_gaps(final, label)
    errors += check_range_wait(final, label)
    for pipe in range(NUM_PIPELINES):
        log(f"{label}: pipeline {pipe} took {final.fresh_starts[pipe]} transforms that arrived while it was idle, "
            f"the longest after {final.max_fresh[pipe]} cycles with work queued")
        if final.max_fresh[pipe] > MAX_IDLE_CYCLES:
            errors.append(f"{label}: pipeline {pipe} idled {final.max_fresh[pipe]} cycles with work queued before a "
                          f"transform that arrived while it was idle, at most {MAX_IDLE_CYCLES} allowed")

    # Check that range transforms became ready right after angle transforms ended
    counts, gaps = next_ready(dut)
    for pipe in range(NUM_PIPELINES):
        log(f"{label}: pipeline {pipe}, range ready on the cycle after the last sample of "
            + ", ".join(f"{JOB_NAMES[kind]} {counts[pipe][kind]} times" for kind in range(len(JOB_NAMES)))
            + f", longest gap then {gaps[pipe]} cycles")
        if gaps[pipe] > MAX_IDLE_CYCLES:
            errors.append(f"{label}: pipeline {pipe} idled {gaps[pipe]} cycles after range work became ready on the "
                          f"cycle after a last sample, at most {MAX_IDLE_CYCLES} allowed")
    for kind in ANGLE_KINDS:
        if not sum(counts[pipe][kind] for pipe in range(NUM_PIPELINES)):
            errors.append(f"stimulus: no range transform became ready on the cycle after a {JOB_NAMES[kind]} "
                          "transform ended")
    env.stop_watchdog()
    report(errors, label)
