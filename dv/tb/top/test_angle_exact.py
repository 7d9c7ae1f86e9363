"""Full frames with the angle pass, bit-exact"""

from dataclasses import replace

import cocotb

from angle_env import READ_LATENCY_CYCLES, angle_profile, log_angle, random_calibration
from frame_env import (FrameEnv, check_frames, expected_irq, match_targets, post_budget, random_targets,
                       scene_events)
from mrs_model import angle as angle_model
from mrs_model import detection as det
from mrs_model import range_path as rp
from top_env import report, seed_for

# Three TX slots of four lanes, V = 12
PROFILE = angle_profile(lane_mask=0x0C03, tx_slots=3, group_chirps=48, group_count=1, range_window_enable=True,
                        doppler_window_enable=True, elevation_out_shift=2)
SECOND = replace(PROFILE, azimuth_log_size=4, elevation_log_size=4, azimuth_schedule=(0, 0, 0, 0, 0, 1, 1),
                 azimuth_out_shift=1, elevation_schedule=(0, 0, 0, 0, 0, 0, 1), elevation_out_shift=1)
# CFAR offsets that no cell can pass, so the list is empty
EMPTY = replace(PROFILE, cfar=det.CfarSettings(range_window=det.Window(offset=0xFFFF),
                                               doppler_window=det.Window(offset=0xFFFF)))
TARGETS = 4
SNR_DB = (22.0, 30.0)
R_PAUSE = 0.3
ANGLE_CYCLES = 40_000


def mixed_array():
    """Rows 0, 2, 3 and 5 with a disabled channel, a shared position and positions at or above A."""
    words = [0] * angle_model.MAX_CHANNELS
    for channel in range(8):
        words[channel] = angle_model.array_map_word(True, channel, 0)
    words[6] = angle_model.array_map_word(False, 6, 7)
    words[8] = angle_model.array_map_word(True, 1, 2)
    words[9] = angle_model.array_map_word(True, 2, 2)
    words[10] = angle_model.array_map_word(True, 2, 2)
    words[11] = angle_model.array_map_word(True, 9, 3)

    # an entry beyond V populates row 5 and places nothing
    words[100] = angle_model.array_map_word(True, 0, 5)
    return words


async def run_frame(env, profile, number, array_map, since):
    targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
    env.progress(f"frame {number}: A {1 << profile.azimuth_log_size}, E {1 << profile.elevation_log_size}, "
                 f"PHASE_STEP {profile.phase_step}, targets "
                 + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}{t.azimuth_offset:+.2f}" for t in targets))
    await env.run(scene_events(env.rng, profile, targets, array_map=array_map,
                               range_table=env.tables.get(profile.range_window_bank),
                               doppler_table=env.doppler_tables.get(profile.doppler_window_bank)))
    await env.wait_frames_done(number + 1, 60_000 + ANGLE_CYCLES, f"frame {number}")
    errors = await check_frames(env, [number], since)
    log_angle(env, number)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [number]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0

    # Print how the model's records match the targets, as a check on the stimulus
    found = env.result(number)
    hits, missed, _ = match_targets(profile, targets, found.records)
    env.progress(f"frame {number}: the model's records find {len(hits)} of {len(targets)} targets in range, "
                 f"Doppler and azimuth")
    if not any(word >> 193 & 1 for word in found.records):
        errors.append(f"frame {number}: no record has an azimuth peak, so the angle fields are not exercised")
    return errors


@cocotb.test()
async def test_angle_exact(dut):
    """Two frames with the angle pass bit-exact: mixed array, calibration, 1 us reads with RVALID gaps."""
    env = FrameEnv(dut, seed_for("angle_exact"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 2) + 2 * ANGLE_CYCLES, "angle exact")
    env.slow_memory(0.2)
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    env.reader.r_channel.set_pause_generator(env.pause_gen(R_PAUSE))
    array_map = mixed_array()
    calibration = random_calibration(env.rng)
    await env.start_frames(PROFILE, calibration=calibration, array_map=array_map)
    env.progress(f"array rows {angle_model.populated_rows(array_map)}, V {PROFILE.channels}, "
                 f"read latency {READ_LATENCY_CYCLES} cycles, RVALID paused {R_PAUSE:.0%} of cycles")
    errors = await run_frame(env, PROFILE, 0, array_map, 0)
    report(errors, "frame 0")

    # Commit A = 16 and E = 16, which places channel 11 at position 9
    await env.set_profile(SECOND)
    since = env.cycles()
    errors = await run_frame(env, SECOND, 1, array_map, since)
    env.stop_watchdog()
    report(errors, "frame 1")


@cocotb.test()
async def test_angle_empty_list(dut):
    """A frame with the angle pass and no detection still ends, with an empty list and its header."""
    env = FrameEnv(dut, seed_for("angle_empty"))
    await env.reset()
    env.start_watchdog(post_budget(EMPTY, 1) + ANGLE_CYCLES, "angle empty list")
    array_map = mixed_array()
    await env.start_frames(EMPTY, calibration=random_calibration(env.rng), array_map=array_map)
    targets = random_targets(env.rng, EMPTY, TARGETS, SNR_DB)
    await env.run(scene_events(env.rng, EMPTY, targets, array_map=array_map,
                               range_table=env.tables.get(EMPTY.range_window_bank),
                               doppler_table=env.doppler_tables.get(EMPTY.doppler_window_bank)))
    await env.wait_frames_done(1, 60_000 + ANGLE_CYCLES, "empty list frame")
    errors = await check_frames(env, [0], 0, empty_lists=True)
    records = env.result(0).records
    if records:
        errors.append(f"the model has {len(records)} records, expected none with both offsets at 0xffff")
    env.progress(f"frame 0: {len(records)} records, header written and FRAME_DONE raised")
    env.stop_watchdog()
    report(errors, "angle empty list")
