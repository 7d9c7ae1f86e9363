"""Full frames of 8-point range transforms, bit-exact"""

import cocotb

from angle_env import angle_profile, log_angle, planar_array, random_calibration
from frame_env import (FrameEnv, check_frames, expected_irq, frame_profile, long_stalls, match_targets,
                       post_budget, random_targets, scene_events)
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import CUBE_BASES, report, seed_for

# Four lanes and three TX slots at N = 8, V = 12 on two rows of six
FIRST = angle_profile(lane_mask=0x0C03, log_size=3, tx_slots=3, log_loops=4, bin_start=0, bin_count=8,
                      group_chirps=48, group_count=1, range_out_shift=1, range_window_enable=True,
                      doppler_window_enable=True, doppler_out_shift=2, azimuth_log_size=3, elevation_log_size=3,
                      cfar=det.CfarSettings(range_window=det.Window(train=4, guard=1, rank=4, offset=0x280)))

# Three lanes, two TX slots and 32 loops at N = 8, ordered statistic, A = 16
SECOND = angle_profile(lane_mask=0x0124, log_size=3, tx_slots=2, log_loops=5, bin_start=0, bin_count=8,
                       group_chirps=64, group_count=1, range_out_shift=1, range_window_enable=True,
                       doppler_window_enable=True, doppler_out_shift=3, azimuth_log_size=4, elevation_log_size=3,
                       azimuth_out_shift=2, cfar=det.CfarSettings(
                           mode=det.MODE_ORDERED_STATISTIC,
                           range_window=det.Window(train=3, guard=0, rank=4, offset=0x280),
                           doppler_window=det.Window(train=4, guard=1, rank=5, offset=0x300)))

# A full tile and a partial one at N = 32, K = 24
WIDER = angle_profile(lane_mask=0x0C03, log_size=5, tx_slots=3, log_loops=4, bin_start=4, bin_count=24,
                      group_chirps=48, group_count=1, range_out_shift=2, range_window_enable=False,
                      doppler_window_enable=True, doppler_out_shift=2, azimuth_log_size=3, elevation_log_size=3)

# Range-only read-error frames at N = 8 without the angle pass
PLAIN = frame_profile(lane_mask=0x0C03, log_size=3, tx_slots=3, log_loops=4, bin_start=0, bin_count=8,
                      group_chirps=48, group_count=1, range_out_shift=1, doppler_out_shift=2,
                      cfar=det.CfarSettings(range_window=det.Window(train=4, guard=1, rank=4, offset=0x280)))

TARGETS = 3
SNR_DB = (22.0, 30.0)
ANGLE_CYCLES = 40_000


def partial_halves(env, number):
    """Return the addresses of the unused second beats of a frame's partial tiles."""
    frame = env.model.frames[number]
    return [address + fm.BEAT_BYTES for address in frame.tiles
            if (address - frame.base) // rp.TILE_BYTES // frame.profile.loops // frame.profile.channels
            == frame.profile.tiles - 1]


async def expect_taken(env, number, profile):
    """Stop at once when the block refused the frame's set, which the model takes."""
    refused = await env.read(rp.REG_CONFIG_ERRORS)
    if env.model.frames[number].profile != profile:
        raise AssertionError(f"frame {number}: the model refused the set")
    if refused:
        raise AssertionError(f"frame {number}: CONFIG_ERRORS {refused} after the frame-start, the block refused "
                             f"N {profile.points}, K {profile.bin_count} from {profile.bin_start}")


async def run_frame(env, profile, number, array_map, since):
    """Play one frame of point targets and check it whole against the model."""
    targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
    env.progress(f"frame {number}: N {profile.points}, K {profile.bin_count} from {profile.bin_start}, "
                 f"R {profile.lanes}, T {profile.tx_slots}, L {profile.loops}, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, profile, targets, array_map=array_map,
                               range_table=env.tables.get(profile.range_window_bank),
                               doppler_table=env.doppler_tables.get(profile.doppler_window_bank)))
    await expect_taken(env, number, profile)
    await env.wait_frames_done(number + 1, 60_000 + ANGLE_CYCLES, f"frame {number}")

    # Compare both cubes, the list, the header, the reads and the counters
    errors = await check_frames(env, [number], since)
    frame = env.model.frames[number]
    env.progress(f"frame {number}: {len(frame.tiles)} range tiles in slot {frame.slot}, "
                 f"{len(partial_halves(env, number))} of them partial")
    log_angle(env, number)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [number]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0

    # Make sure the stimulus reaches the angle fields
    found = env.result(number)
    hits, _, _ = match_targets(profile, targets, found.records)
    env.progress(f"frame {number}: the model's records find {len(hits)} of {len(targets)} targets")
    if not any(word >> 193 & 1 for word in found.records):
        errors.append(f"frame {number}: no record has an azimuth peak, so the angle fields are not exercised")
    return errors


@cocotb.test()
async def test_eight_points(dut):
    """Two 8-point frames and one with a partial tile at 32 points, angle pass on, backpressure, all exact."""
    env = FrameEnv(dut, seed_for("eight_points"))
    await env.reset()
    profiles = (FIRST, SECOND, WIDER)
    env.start_watchdog(sum(post_budget(profile) + ANGLE_CYCLES for profile in profiles), "eight points")
    env.slow_memory(0.3)
    array_map = planar_array(6, 2)
    await env.start_frames(FIRST, calibration=random_calibration(env.rng), array_map=array_map)

    errors = []
    since = 0
    for number, profile in enumerate(profiles):
        if number:
            await env.set_profile(profile)
            since = env.cycles()

        # Stall AW and W for long stretches through the second frame
        if number == 1:
            env.progress("frame 1: AW and W stall for 100 to 250 cycles at a time")
            env.memory.aw_channel.set_pause_generator(long_stalls(env.pause_rng))
            env.memory.w_channel.set_pause_generator(long_stalls(env.pause_rng))
        if number == 2:
            env.slow_memory(0.3)
        frame_errors = await run_frame(env, profile, number, array_map, since)
        errors += [line if line.startswith("frame ") else f"frame {number}: {line}" for line in frame_errors]
        env.progress(f"frame {number}: {len(frame_errors)} mismatches")

    env.stop_watchdog()
    report(errors, "eight points")


@cocotb.test()
async def test_eight_point_read_errors(dut):
    """SLVERR on the unused beats of partial tiles sets header bit 51 only, then on a used beat too."""
    env = FrameEnv(dut, seed_for("eight_point_read_errors"))
    await env.reset()
    env.start_watchdog(post_budget(PLAIN, 2), "eight-point read errors")
    env.slow_memory(0.2)
    await env.start_frames(PLAIN)

    errors = []
    since = 0
    for number in range(2):
        # Fail the unused beats of two partial tiles in slot 0, and a used beat in frame 1
        targets = random_targets(env.rng, PLAIN, TARGETS, SNR_DB)
        base = CUBE_BASES[0]
        unused = [rp.tile_address(PLAIN, base, 0, channel, loop) + fm.BEAT_BYTES
                  for channel in range(PLAIN.channels) for loop in range(PLAIN.loops)]
        failing = {unused[3 + number], unused[-2 - number]}
        if number == 1:
            failing.add(int(fm.beat_addresses(PLAIN, base)[targets[0].k, 1, 2]))
        env.reader.error_addresses = failing
        env.error_beats[number] = failing
        env.reader.errors_sent.clear()
        await env.write(fm.REG_AXI_READ_ERRORS, 0)
        env.progress(f"frame {number}: failing read beats " + ", ".join(f"{address:#x}" for address in sorted(failing)))

        # Play the frame and check it whole
        await env.run(scene_events(env.rng, PLAIN, targets))
        await expect_taken(env, number, PLAIN)
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
        frame_errors = await check_frames(env, [number], since)
        if env.model.frames[number].slot != 0:
            frame_errors.append(f"frame in slot {env.model.frames[number].slot}, the failing beats assume slot 0")

        # Check the error count, the first address, the header bit and the interrupts
        sent = env.reader.errors_sent
        count = await env.read(fm.REG_AXI_READ_ERRORS)
        first = await env.read(fm.REG_FIRST_READ_ERROR_LO) | await env.read(fm.REG_FIRST_READ_ERROR_HI) << 32
        env.progress(f"frame {number}: AXI_READ_ERRORS {count}, FIRST_READ_ERROR_ADDR {first:#x}, SLVERR sent "
                     + ", ".join(f"{beat:#x} in burst {burst:#x}" for beat, burst, _ in sent))
        if count != len(failing):
            frame_errors.append(f"AXI_READ_ERRORS {count}, expected {len(failing)}")
        if len(sent) != len(failing):
            frame_errors.append(f"{len(sent)} SLVERR beats sent, expected {len(failing)}")
        if sent and first != sent[0][1]:
            frame_errors.append(f"FIRST_READ_ERROR_ADDR {first:#x}, first failing burst {sent[0][1]:#x}")
        if fm.unpack_header(env.result(number).header)["read_error"] != 1:
            frame_errors.append("the model's header lacks bit 51")
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, [number], read_error=True):
            frame_errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number], read_error=True):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        since = env.cycles()
        errors += [line if line.startswith("frame ") else f"frame {number}: {line}" for line in frame_errors]
        env.progress(f"frame {number}: {len(frame_errors)} mismatches")
    env.stop_watchdog()
    report(errors, "eight-point read errors")
