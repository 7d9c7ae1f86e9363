"""DDM frames bit-exact"""

import cocotb

from angle_env import random_calibration
from ddm_env import bands, beyond_fold, ddm_profile, describe_setting, log_records, rotation_errors, virtual_array
from frame_env import (FrameEnv, check_frames, expected_irq, long_stalls, post_budget, random_targets, scene_events,
                       virtual_channels)
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import report, seed_for

# R = 4, M = 4 and T = 3 in a shuffled band table, 64 points and 64 chirps. CHIRP_PROFILE.TX_SLOTS is written
# as 5, which a DDM frame does not use.
SETTING = bands(3, 2, (2, 0, 1))
PROFILE = ddm_profile(SETTING, lane_mask=0x0C03, log_size=6, tx_slots=5, log_loops=6, range_window_enable=True,
                      doppler_window_enable=True)
DESCRIPTOR = PROFILE.descriptor()
# The same with the angle pass over V = 12 virtual channels
ANGLE = ddm_profile(SETTING, angle=True, lane_mask=0x0C03, log_size=6, tx_slots=5, log_loops=6,
                    range_window_enable=True, doppler_window_enable=True, azimuth_log_size=4, elevation_log_size=3)
TARGETS = 4
SNR_DB = (22.0, 30.0)
ANGLE_CYCLES = 40_000
FAILED_CHANNEL = 1


def failed_write_errors(env, beat):
    """Check the write-error outcome of one failed range-Doppler beat, besides the header bit."""
    errors = []
    if env.memory.errors_sent != [beat]:
        errors.append(f"SLVERR sent for {[hex(address) for address in env.memory.errors_sent]}, expected once for "
                      f"{beat:#x}")
    repeats = [burst for burst in env.write_log() if burst.address == beat]
    if len(repeats) != 1:
        errors.append(f"range-Doppler beat {beat:#x} written {len(repeats)} times, a failed write is never retried")
    return errors


async def write_error_registers(env, beat):
    errors = []
    count = await env.read(rp.REG_AXI_WRITE_ERRORS)
    first = await env.read(rp.REG_FIRST_WRITE_ERROR_LO) | await env.read(rp.REG_FIRST_WRITE_ERROR_HI) << 32
    env.progress(f"AXI_WRITE_ERRORS {count}, FIRST_WRITE_ERROR_ADDR {first:#x}")
    if count != 1:
        errors.append(f"AXI_WRITE_ERRORS {count}, expected 1")
    if first != beat:
        errors.append(f"FIRST_WRITE_ERROR_ADDR {first:#x}, expected {beat:#x}")
    return errors


@cocotb.test()
async def test_ddm_exact(dut):
    """Two DDM frames bit-exact: a write error under backpressure, then the angle pass under long AW and W stalls."""
    env = FrameEnv(dut, seed_for("ddm_exact"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 2) + ANGLE_CYCLES, "DDM exact")
    env.slow_memory()
    array_map = virtual_array(ANGLE)
    await env.load_angle_tables(ANGLE.calibration_bank, random_calibration(env.rng), array_map)
    # Enable FRAME_DONE alone, so the irq line still marks the end of the frame, and read the
    # write-error bit from IRQ_STATUS, which is set whatever IRQ_ENABLE holds
    await env.start_frames(PROFILE, irq_enable=rp.IRQ_FRAME_DONE)

    # Fail one range-Doppler beat of frame 0 and give its chirps random TX-slot inputs
    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    beat = fm.doppler_address(DESCRIPTOR, DESCRIPTOR.doppler_cube_base, targets[0].k, FAILED_CHANNEL, 0)
    env.memory.error_addresses = {beat}
    env.failed_writes = {beat}
    env.progress(f"frame 0: {describe_setting(PROFILE)}, CHIRP_PROFILE.TX_SLOTS {PROFILE.tx_slots}, "
                 f"range-Doppler beat {beat:#x} fails, {beyond_fold(PROFILE, targets)} of {len(targets)} targets "
                 "beyond L / 2M, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, PROFILE, targets))
    await env.wait_frames_done(1, 80_000, "frame 0")

    # Expect the model's list with the write error marked
    frame = env.model.frames[0]
    env.results[0] = fm.post_process(frame, env.range_image(0), env.doppler_tables, write_error=True,
                                     range_overflow=0 in env.range_overflow)
    log_records(env, 0)
    errors = await check_frames(env, [0], 0)
    errors += failed_write_errors(env, beat)
    errors += await write_error_registers(env, beat)
    errors += rotation_errors(env, 0)
    if not fm.unpack_header(env.result(0).header)["write_error"]:
        errors.append("the model header of frame 0 lacks bit 50")
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = expected_irq(env, [0]) | rp.IRQ_AXI_WRITE_ERROR
    if status != expected:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    report(errors, "frame 0")

    # Commit the angle pass and stall AW and W for long stretches from the last chirp on
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    env.memory.error_addresses = set()
    env.failed_writes = set()
    await env.set_profile(ANGLE)
    since = env.cycles()
    targets = random_targets(env.rng, ANGLE, TARGETS, SNR_DB)
    env.progress(f"frame 1: {describe_setting(ANGLE)}, V {virtual_channels(ANGLE)}, targets "
                 + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}" for t in targets))
    await env.run(scene_events(env.rng, ANGLE, targets, array_map=array_map,
                               range_table=env.tables.get(ANGLE.range_window_bank),
                               doppler_table=env.doppler_tables.get(ANGLE.doppler_window_bank)))
    env.progress("frame 1: chirps done, AW and W now stall for 100 to 250 cycles at a time")
    env.memory.aw_channel.set_pause_generator(long_stalls(env.pause_rng))
    env.memory.w_channel.set_pause_generator(long_stalls(env.pause_rng))
    await env.wait_frames_done(2, 200_000 + ANGLE_CYCLES, "frame 1")
    log_records(env, 1)
    errors = await check_frames(env, [1], since)
    errors += rotation_errors(env, 1)
    if not any(word >> 193 & 1 for word in env.result(1).records):
        errors.append("frame 1: no record has an azimuth peak, so the angle fields are not exercised")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [1]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [1]):#x}")
    env.stop_watchdog()
    report(errors, "frame 1")
