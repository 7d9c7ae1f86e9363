"""List-header status bits, one full frame each"""

import cocotb
import numpy as np

from frame_env import (POST_CYCLES, FrameEnv, check_frames, frame_profile, post_budget, random_targets,
                       scene_events)
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import CUBE_BASES, ChirpStart, EndFrame, FrameStart, report, seed_for

REG_ECC_DOUBLE = 0x230
INJECT_DOUBLE = 1 << 1
INJECT_CHIRP_BUFFER = 1 << 4
FULL_SCALE = 32767
TARGETS = 3
SNR_DB = (20.0, 26.0)

PROFILE = frame_profile()

# One lane of 4,096 points, no shift in any stage
CLAMPING = frame_profile(lane_mask=0x0001, log_size=12, tx_slots=1, bin_start=0, bin_count=16, group_chirps=4,
                         group_count=4, dc_enable=False, range_out_shift=8)


def scene(env, profile=PROFILE):
    return scene_events(env.rng, profile, random_targets(env.rng, profile, TARGETS, SNR_DB))


def header_of(env, number):
    """Return the list header that the block wrote for a frame, or None."""
    base = env.result(number).list_base
    for list_base, header, _, _ in env.lists:
        if list_base == base and fm.unpack_header(header)["frame"] == number:
            return header
    return None


def expect_bits(env, number, **bits):
    """Check named header fields of the written header."""
    header = header_of(env, number)
    if header is None:
        return [f"frame {number}: no list header written"]
    seen = fm.unpack_header(header)
    env.progress(f"frame {number} header {header:#x}")
    return [f"frame {number} header {name} {seen[name]}, expected {value}"
            for name, value in bits.items() if seen[name] != value]


async def start(dut, name, profile=PROFILE, frames=1):
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(post_budget(profile, frames), name)
    await env.start_frames(profile)
    return env


@cocotb.test()
async def test_header_write_error(dut):
    """Bit 50: one range-Doppler beat answered with SLVERR; the list is exact and the beat not stored."""
    env = await start(dut, "header_write_error")
    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    beat = fm.doppler_address(PROFILE, PROFILE.doppler_cube_base, targets[0].k, 1, 0)
    env.memory.error_addresses = {beat}
    await env.run(scene_events(env.rng, PROFILE, targets))
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")

    # Expect the model's list with the write error marked
    frame = env.model.frames[0]
    env.results[0] = fm.post_process(frame, env.range_image(0), env.doppler_tables, write_error=True,
                                     range_overflow=0 in env.range_overflow)
    errors = env.check_captured(0)
    errors += expect_bits(env, 0, write_error=1, read_error=0, ecc_double=0)
    cube_errors = env.check_cube(0)
    missing = [line for line in cube_errors if f"{beat:#x}" in line]
    errors += [line for line in cube_errors if line not in missing]
    if len(missing) != 1:
        errors.append(f"failed range-Doppler beat {beat:#x} reported {len(missing)} times by the cube check")
    count = await env.read(rp.REG_AXI_WRITE_ERRORS)
    if count != 1:
        errors.append(f"AXI_WRITE_ERRORS {count}, expected 1")
    if env.memory.errors_sent != [beat]:
        errors.append(f"SLVERR sent for {env.memory.errors_sent}, expected once for {beat:#x}")
    env.stop_watchdog()
    report(errors, "header write error")


@cocotb.test()
async def test_header_read_error(dut):
    """Bit 51: one range-cube beat answered with SLVERR in the Doppler pass."""
    env = await start(dut, "header_read_error")
    beats = fm.beat_addresses(PROFILE, CUBE_BASES[0])
    failing = {int(beats[5, 2, 7])}
    env.reader.error_addresses = failing
    env.error_beats[0] = failing
    await env.run(scene(env))
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")
    errors = await check_frames(env, [0], 0)
    errors += expect_bits(env, 0, read_error=1, write_error=0)
    env.stop_watchdog()
    report(errors, "header read error")


@cocotb.test()
async def test_header_dropped(dut):
    """Bit 53 and the count in bits 95:64: two chirps with a TX slot beyond T."""
    env = await start(dut, "header_dropped")
    events = scene(env)
    for index in (3, 20):
        events[index].chirp.tx_slot = PROFILE.tx_slots + index % 3
    await env.run(events)
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")
    errors = await check_frames(env, [0], 0)
    errors += expect_bits(env, 0, dropped=1, dropped_count=2)
    env.stop_watchdog()
    report(errors, "header dropped chirps")


@cocotb.test()
async def test_header_ecc_double(dut):
    """Bit 52: a double-bit error in the chirp buffer alone marks the frame; the next frame is clean."""
    env = await start(dut, "header_ecc_double", frames=2)
    player = cocotb.start_soon(env.run(scene(env)))
    await env.clock_cycles(5000)
    await env.write(rp.REG_ERR_INJECT, INJECT_DOUBLE | INJECT_CHIRP_BUFFER)
    await player
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")
    errors = expect_bits(env, 0, ecc_double=1, aborted=0, dropped=0)
    count = await env.read(REG_ECC_DOUBLE)
    if count != 1:
        errors.append(f"ECC_DOUBLE {count}, expected 1")

    await env.run(scene(env))
    await env.wait_frames_done(2, POST_CYCLES, "frame 1")
    errors += env.check_captured(1)
    errors += expect_bits(env, 1, ecc_double=0)
    env.stop_watchdog()
    report(errors, "header double-bit error")


@cocotb.test()
async def test_header_fft_overflow(dut):
    """Bit 54: a full-scale 4,096-point chirp clamps, the cube holds the clamped value, never a wrapped one."""
    env = await start(dut, "header_fft_overflow", CLAMPING)
    points = CLAMPING.points
    full = np.full((ingest.NUM_LANES, points), FULL_SCALE, dtype=np.int64)
    gaps = np.array([4] + [ingest.MIN_VALID_SPACING] * (points - 1), dtype=np.int64)
    chirp = ingest.Chirp(tx_slot=0, i=full, q=full.copy(), gaps=gaps)
    await env.run([FrameStart(), ChirpStart(chirp, 40), EndFrame()])
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")

    errors = env.check_memory()
    errors += env.check_captured(0)
    errors += env.check_cube(0)
    errors += expect_bits(env, 0, fft_overflow=1, dropped=1, dropped_count=CLAMPING.positions - 1)
    if 0 not in env.range_overflow:
        errors.append("the model saw no clamp in the full-scale transform")

    # Bin 0 of loop 0 must hold the positive clamp
    word = int(env.memory.words()[rp.tile_address(CLAMPING, CUBE_BASES[0], 0, 0, 0) // rp.WORD_BYTES])
    parts = [(word >> shift & 0xFFFF) - ((word >> shift & 0x8000) << 1) for shift in (0, 16)]
    env.progress(f"range bin 0 of the full-scale chirp: I {parts[0]}, Q {parts[1]}")
    if min(parts) <= 0:
        errors.append(f"range bin 0 of the full-scale chirp is {parts}, wrapped instead of clamped")
    overflows = await env.read(rp.REG_FFT_OVERFLOWS)
    expected = env.model.counters["fft_overflows"] + int(env.result(0).overflow.sum())
    if overflows != expected:
        errors.append(f"FFT_OVERFLOWS {overflows}, expected {expected}")
    env.stop_watchdog()
    report(errors, "header FFT overflow")
