"""AXI read errors during the angle gathers"""

import cocotb

from angle_env import READ_LATENCY_CYCLES, angle_profile, linear_array, log_angle, random_calibration
from frame_env import (FrameEnv, check_frames, expected_irq, post_budget, random_targets, scene_events,
                       virtual_channels)
from mrs_model import angle as angle_model
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import report, seed_for

PROFILE = angle_profile(elevation_out_shift=0)
TARGETS = 4
SNR_DB = (22.0, 28.0)
FAILED_CHANNEL = 3
NEXT_FRAME_DELAY = 40
ANGLE_CYCLES = 40_000


def overlapping(bursts, beat):
    return [(address, beats) for address, beats in bursts if address <= beat < address + beats * fm.BEAT_BYTES]


def channel_beat(env, profile, array_map, found, index):
    """Return the gather beat of channel FAILED_CHANNEL of record index."""
    setup = profile.angle_setup(env.angle_tables["calibration"][1], array_map)
    return setup.gather(found.records[index]).beats[FAILED_CHANNEL]


@cocotb.test()
async def test_angle_read_error(dut):
    """SLVERR on one gather beat of a middle record: READ_ERROR set, channel zero, header bit 51, rest exact."""
    await run_angle_read_error(dut, "angle read error", "angle_read_error", PROFILE, channel_beat)


async def run_angle_read_error(dut, label, name, profile, failing_beat):
    """Fail one gather beat of a middle record of frame 0, given by failing_beat, and play frame 1 after it."""
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(post_budget(profile, 2) + 2 * ANGLE_CYCLES, label)
    env.slow_memory(0.2)
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    channels = virtual_channels(profile)
    array_map = linear_array(channels, 1 << profile.azimuth_log_size)
    await env.start_frames(profile, calibration=random_calibration(env.rng), array_map=array_map)

    # Play frame 0, then frame 1 right after it
    events = scene_events(env.rng, profile, random_targets(env.rng, profile, TARGETS, SNR_DB), array_map=array_map)
    await env.run(events)

    # Fail one channel of a middle record before its gather can start
    clean = env.result(0)
    errors = []
    if len(clean.records) < 2:
        errors.append(f"stimulus: frame 0 lists {len(clean.records)} records, two or more wanted")
        report(errors, label)
    index = len(clean.records) // 2
    beat = failing_beat(env, profile, array_map, clean, index)
    if overlapping(env.reader.bursts, beat):
        errors.append(f"stimulus: beat {beat:#x} was read before the error was armed")
    env.reader.error_addresses = {beat}
    env.gather_errors[0] = {beat}
    env.gather_errors[1] = {beat}
    del env.results[0]
    failed = env.result(0)
    env.progress(f"record {index} of {len(failed.records)} (range bin {failed.records[index] & 0xFFFF}, Doppler "
                 f"bin {failed.records[index] >> 16 & 0xFFFF}): beat {beat:#x} fails")
    events = scene_events(env.rng, profile, random_targets(env.rng, profile, TARGETS, SNR_DB),
                          first_delay=NEXT_FRAME_DELAY, array_map=array_map)
    await env.run(events)
    await env.wait_frames_done(2, 80_000 + 2 * ANGLE_CYCLES, "frames 0 and 1")
    errors += await check_frames(env, [0, 1], 0, irq_numbers=[0])
    log_angle(env, 0)

    # Check the model's view of the affected record
    fields = angle_model.unpack_angle(failed.records[index])
    if not fields["read_error"]:
        errors.append(f"model record {index} lacks READ_ERROR")
    changed = [number for number, (before, after) in enumerate(zip(clean.records, failed.records))
               if before != after]
    env.progress(f"records changed by the error: {changed}, READ_ERROR on "
                 f"{[number for number, word in enumerate(failed.records) if word >> 192 & 1]}")
    if fm.unpack_header(failed.header)["read_error"] != 1:
        errors.append("model header of frame 0 lacks bit 51")

    # Check the error counter and the first failing burst
    expected_count = failed.angle_read_errors + env.result(1).angle_read_errors
    sent = env.reader.errors_sent
    count = await env.read(fm.REG_AXI_READ_ERRORS)
    first = await env.read(fm.REG_FIRST_READ_ERROR_LO) | await env.read(fm.REG_FIRST_READ_ERROR_HI) << 32
    first_burst = overlapping(failed.gather_bursts, beat)[0][0]
    env.progress(f"AXI_READ_ERRORS {count}, expected {expected_count}; FIRST_READ_ERROR_ADDR {first:#x}, "
                 f"expected {first_burst:#x}; SLVERR beats sent {[hex(item[0]) for item in sent]}")
    if count != expected_count:
        errors.append(f"AXI_READ_ERRORS {count}, expected {expected_count}")
    if len(sent) != expected_count:
        errors.append(f"{len(sent)} SLVERR beats sent, the model gathers the failing beat {expected_count} times")
    if first != first_burst:
        errors.append(f"FIRST_READ_ERROR_ADDR {first:#x}, expected {first_burst:#x}")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0, 1], read_error=True):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0, 1], read_error=True):#x}")
    env.stop_watchdog()
    report(errors, label)
