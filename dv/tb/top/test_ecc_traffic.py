"""ECC error injection while chirps and Doppler transforms run"""

import cocotb

from frame_env import POST_CYCLES, FrameEnv, check_frames, frame_profile, post_budget, random_targets, scene_events
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import report, seed_for

REG_ECC_SINGLE = 0x22C
REG_ECC_DOUBLE = 0x230
INJECT_SINGLE = 1 << 0
INJECT_DOUBLE = 1 << 1
INJECT_CHIRP_BUFFER = 1 << 4
INJECT_REORDER_0 = 1 << 5
INJECT_REORDER_1 = 1 << 6
INJECT_ALL_BUFFERS = INJECT_CHIRP_BUFFER | INJECT_REORDER_0 | INJECT_REORDER_1
STATUS_POST_ACTIVE = 1 << 1

# Every bin kept, so every ring entry is read and every injected error counted
PROFILE = frame_profile(bin_start=0, bin_count=64)
TARGETS = 3
SNR_DB = (20.0, 26.0)
INJECTIONS = 4
INJECT_SPACING = 3000
NEXT_FRAME_DELAY = 40


async def inject_during(env, events, code, count, first_delay):
    """Play events and write ERR_INJECT count times while they play."""
    player = cocotb.start_soon(env.run(events))
    await env.clock_cycles(first_delay)
    for index in range(count):
        await env.write(rp.REG_ERR_INJECT, code)
        env.progress(f"ERR_INJECT {code:#04x} written, injection {index + 1} of {count}")
        await env.clock_cycles(INJECT_SPACING)
    await player


async def wait_post_active(env, cycles):
    start = env.cycles()
    while not await env.read(rp.REG_STATUS) & STATUS_POST_ACTIVE:
        if env.cycles() - start > cycles:
            raise AssertionError(f"STATUS.POST_ACTIVE not set within {cycles} cycles")
        await env.clock_cycles(16)
    env.progress(f"post-processing active after {env.cycles() - start} cycles")


def scene(env, first_delay=64):
    return scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS, SNR_DB), first_delay=first_delay)


@cocotb.test()
async def test_ecc_single_traffic(dut):
    """Single-bit errors in the chirp buffer and both rings while frame 1's chirps and frame 0's Doppler pass run."""
    env = FrameEnv(dut, seed_for("ecc_single_traffic"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 3), "single-bit errors")
    await env.start_frames(PROFILE, irq_enable=rp.IRQ_FRAME_DONE)

    # Frame 0 alone, then frame 1 with injections while frame 0 is post-processed
    await env.run(scene(env))
    await inject_during(env, scene(env, NEXT_FRAME_DELAY), INJECT_SINGLE | INJECT_ALL_BUFFERS, INJECTIONS, 2000)

    # Frame 2 takes any request still armed
    await env.run(scene(env, NEXT_FRAME_DELAY))
    await env.wait_frames_done(3, 3 * POST_CYCLES, "frames 0 to 2")
    errors = await check_frames(env, [0, 1, 2], 0, irq_numbers=[0])

    # Every injection corrected and counted, none double
    single = await env.read(REG_ECC_SINGLE)
    double = await env.read(REG_ECC_DOUBLE)
    expected = 3 * INJECTIONS
    env.progress(f"ECC_SINGLE {single}, ECC_DOUBLE {double}, {expected} errors injected")
    if single != expected:
        errors.append(f"ECC_SINGLE {single}, expected {expected}")
    if double:
        errors.append(f"ECC_DOUBLE {double} after single-bit injections only")
    status = await env.read(rp.REG_IRQ_STATUS)
    if not status & rp.IRQ_ECC_SINGLE or status & rp.IRQ_ECC_DOUBLE:
        errors.append(f"IRQ_STATUS {status:#x}: ECC_SINGLE expected set and ECC_DOUBLE clear")
    for number in range(3):
        if fm.unpack_header(env.result(number).header)["ecc_double"]:
            errors.append(f"model marks frame {number} with a double-bit error")
    env.stop_watchdog()
    report(errors, "single-bit errors under traffic")


def frame_header(env, number):
    base = env.result(number).list_base
    for list_base, header, _, _ in env.lists:
        if list_base == base and fm.unpack_header(header)["frame"] == number:
            return fm.unpack_header(header)
    return None


async def expect_marked(env, number, doubles, errors):
    """Check the double-bit count, the interrupt and bit 52 of a frame whose data is undefined."""
    count = await env.read(REG_ECC_DOUBLE)
    if count != doubles:
        errors.append(f"frame {number}: ECC_DOUBLE {count}, expected {doubles}")
    status = await env.read(rp.REG_IRQ_STATUS)
    if not status & rp.IRQ_ECC_DOUBLE:
        errors.append(f"frame {number}: IRQ_STATUS {status:#x} lacks ECC_DOUBLE")
    if not int(env.dut.irq.value):
        errors.append(f"frame {number}: irq low with ECC_DOUBLE set and enabled")
    seen = frame_header(env, number)
    if seen is None:
        errors.append(f"frame {number}: no list header written")
        return
    env.progress(f"frame {number}: ECC_DOUBLE {count}, header bits {seen}")
    if not seen["ecc_double"]:
        errors.append(f"frame {number}: header bit 52 clear after a double-bit error")
    if seen["dropped"] or seen["aborted"] or seen["read_error"] or seen["write_error"]:
        errors.append(f"frame {number}: header has other error bits set: {seen}")
    await env.write(rp.REG_IRQ_STATUS, status)


@cocotb.test()
async def test_ecc_double_traffic(dut):
    """Double-bit errors: chirp buffer in frame 0's chirps, both rings in frame 1's Doppler pass."""
    env = FrameEnv(dut, seed_for("ecc_double_traffic"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 3), "double-bit errors")
    await env.start_frames(PROFILE, irq_enable=rp.IRQ_ECC_DOUBLE)
    errors = []

    # Chirp buffer during frame 0's chirps
    await inject_during(env, scene(env), INJECT_DOUBLE | INJECT_CHIRP_BUFFER, 1, 4000)
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")
    await expect_marked(env, 0, 1, errors)

    # Both rings once frame 1's Doppler pass has started, when no range transform is left
    await env.run(scene(env))
    await wait_post_active(env, 40_000)
    await env.write(rp.REG_ERR_INJECT, INJECT_DOUBLE | INJECT_REORDER_0 | INJECT_REORDER_1)
    await env.wait_frames_done(2, POST_CYCLES, "frame 1")
    await expect_marked(env, 1, 3, errors)
    single = await env.read(REG_ECC_SINGLE)
    if single:
        errors.append(f"ECC_SINGLE {single} after double-bit injections only")

    # Frame 2 runs clean and bit-exact with bit 52 clear
    await env.run(scene(env))
    await env.wait_frames_done(3, POST_CYCLES, "frame 2")
    errors += env.check_captured(2)
    errors += env.check_cube(2)
    if fm.unpack_header(env.result(2).header)["ecc_double"]:
        errors.append("model marks frame 2 with a double-bit error")
    if await env.read(REG_ECC_DOUBLE) != 3:
        errors.append("ECC_DOUBLE changed during the clean frame 2")
    env.stop_watchdog()
    report(errors, "double-bit errors under traffic")
