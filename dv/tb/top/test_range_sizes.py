"""Range frames at every transform size"""

import cocotb

from mrs_model import range_path as rp
from top_env import (CUBE_BASES, SPACING, ChirpStart, EndFrame, FrameStart, TopEnv, radar_chirp, report, seed_for,
                     window_table)

# Four receivers on lanes far apart, one TX slot, 16 loops
LANE_MASK = 0x4221
LOG_LOOPS = 4
POSITIONS = 1 << LOG_LOOPS
LOG_SIZES = range(3, 13)
WINDOW_BANK = 1

# Whole frames up to 64 points, two chirps and END_FRAME above, so 4 RX x 4,096 fills a half twice
LAST_FULL_LOG_SIZE = 6
PARTIAL_CHIRPS = 2
TONE_SCALE = 0.25
VALID_SLACK = 1
FRAME_CYCLES = 80_000

# AW, W and B paused at random, and a few failing tiles in the largest frame, as in the range acceptance
PAUSE_PROBABILITY = 0.3
ERROR_TILES = 3


def size_profile(rng, log_size):
    """Return a range-only profile of one size with a random bin window and the largest group that fits.

    K is a multiple of 8, so about half the sizes end each transform in a partial tile.
    """
    points = 1 << log_size
    lanes = bin(LANE_MASK).count("1")
    group = min(POSITIONS, rp.CHIRP_HALF_SAMPLES // (lanes * points))
    bin_count = rp.BIN_COUNT_STEP * int(rng.integers(1, points // rp.BIN_COUNT_STEP + 1))
    bin_start = int(rng.integers(0, points - bin_count + 1))

    # Shift once in S5 and S6 from 1,024 points on, the positions the FFT chapter names for headroom
    schedule = (0, 0, 0, 0, 0, 1, 1) if log_size >= 10 else (0,) * 7
    return rp.Profile(
        lane_mask=LANE_MASK,
        log_size=log_size,
        tx_slots=1,
        log_loops=LOG_LOOPS,
        bin_start=bin_start,
        bin_count=bin_count,
        group_chirps=group,
        group_count=POSITIONS // group,
        range_schedule=schedule,
        range_out_shift=8,
        range_window_enable=True,
        range_window_bank=WINDOW_BANK,
        post_enable=False,
        range_cube_bases=CUBE_BASES,
    )


def failing_tiles(rng, profile, chirps):
    """Pick tiles of the chirps that are played, whose writes will get SLVERR."""
    tiles = set()
    while len(tiles) < ERROR_TILES:
        kept_bin = rp.TILE_BINS * int(rng.integers(0, profile.tiles))
        channel = int(rng.integers(0, profile.channels))
        tiles.add(rp.tile_address(profile, CUBE_BASES[0], kept_bin, channel, int(rng.integers(0, chirps))))
    return sorted(tiles)


def frame_chirps(log_size):
    return POSITIONS if log_size <= LAST_FULL_LOG_SIZE else PARTIAL_CHIRPS


@cocotb.test()
async def test_range_sizes(dut):
    """One range-only frame at each size from 8 to 4,096 points, window on, backpressure, every kept bin exact."""
    env = TopEnv(dut, seed_for("range_sizes"))
    await env.reset()
    budget = sum(frame_chirps(log_size) * (1 << log_size) * (SPACING + VALID_SLACK + 1) + FRAME_CYCLES
                 for log_size in LOG_SIZES)
    env.start_watchdog(budget + 40_000, "range sizes")
    memory = env.memory
    memory.latency = (0, 400)
    for channel in (memory.aw_channel, memory.w_channel, memory.b_channel):
        channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    lane_dc = env.rng.integers(-3000, 3001, (2, 16))

    # Load one window for every size, each size takes its first N / 2 coefficients
    await env.load_window(WINDOW_BANK, window_table(env.rng, 1 << LOG_SIZES[-1]))
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE | rp.IRQ_AXI_WRITE_ERROR)
    await env.enable()

    errors = []
    for log_size in LOG_SIZES:
        profile = size_profile(env.rng, log_size)
        chirps = frame_chirps(log_size)
        label = f"{profile.points} points"
        partial = ", the last one partial" if profile.partial_tile else ""
        env.progress(f"{label}: G {profile.group_chirps}, bins {profile.bin_start} to "
                     f"{profile.bin_start + profile.bin_count - 1}, {profile.tiles} tiles a transform{partial}, "
                     f"{chirps} of {profile.positions} chirps")
        await env.set_profile(profile)

        # Fail a few tiles of the largest frame
        failing = []
        if log_size == LOG_SIZES[-1]:
            failing = failing_tiles(env.rng, profile, chirps)
            env.progress("failing tiles " + ", ".join(f"{address:#x}" for address in failing))
        memory.error_addresses = set(failing)
        await env.write(rp.REG_AXI_WRITE_ERRORS, 0)
        events = [FrameStart()]
        for _ in range(chirps):
            chirp = radar_chirp(env.rng, 0, profile.points, lane_dc=lane_dc, tone_scale=TONE_SCALE,
                                slack=VALID_SLACK)
            events.append(ChirpStart(chirp))
        if chirps < profile.positions:
            events.append(EndFrame())
        await env.run(events)
        await env.wait_irq(rp.IRQ_FRAME_DONE, FRAME_CYCLES, f"{label} FRAME_DONE")

        # Compare the cube, the counters and the interrupts, then clear them
        frame_errors = env.check_memory({env.model.frames[-1].number: failing})
        frame_errors += await env.check_counters()
        write_errors = await env.read(rp.REG_AXI_WRITE_ERRORS)
        first = await env.read(rp.REG_FIRST_WRITE_ERROR_LO) | await env.read(rp.REG_FIRST_WRITE_ERROR_HI) << 32
        if write_errors != len(failing):
            frame_errors.append(f"AXI_WRITE_ERRORS {write_errors}, expected {len(failing)}")
        if failing and first != memory.errors_sent[-len(failing)]:
            frame_errors.append(f"FIRST_WRITE_ERROR_ADDR {first:#x}, the first SLVERR of the frame went to "
                                f"{memory.errors_sent[-len(failing)]:#x}")
        expected_status = env.model.irq_status | (rp.IRQ_AXI_WRITE_ERROR if failing else 0)
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_status:
            frame_errors.append(f"IRQ_STATUS {status:#x}, expected {expected_status:#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        errors += [f"{label}: {error}" for error in frame_errors]
        env.progress(f"{label}: {len(env.model.frames[-1].tiles)} tiles, {len(frame_errors)} mismatches")

    frame_number = await env.read(rp.REG_FRAME_NUMBER)
    if frame_number != len(LOG_SIZES) - 1:
        errors.append(f"FRAME_NUMBER {frame_number}, expected {len(LOG_SIZES) - 1}")
    env.stop_watchdog()
    report(errors, "range sizes")
