"""Range acceptance at 256 points"""

from dataclasses import replace

import cocotb

from mrs_model import range_path as rp
from top_env import CUBE_BASES, TopEnv, fit_lanes, frame_budget, frame_events, report, seed_for, start_range

ERROR_TILES = 3
PAUSE_PROBABILITY = 0.3

PROFILE = rp.Profile(
    lane_mask=0x0C30,
    log_size=8,
    tx_slots=3,
    log_loops=4,
    bin_start=0,
    bin_count=256,
    group_chirps=16,
    group_count=3,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)


def error_tiles(env, profile, base, count):
    """Pick tiles whose writes will get SLVERR."""
    tiles = set()
    while len(tiles) < count:
        tile = int(env.rng.integers(0, profile.bin_count // rp.TILE_BINS)) * rp.TILE_BINS
        channel = int(env.rng.integers(0, profile.channels))
        loop = int(env.rng.integers(0, profile.loops))
        tiles.add(rp.tile_address(profile, base, tile, channel, loop))
    return sorted(tiles)


async def run_frame(env, profile, label):
    await env.run(frame_events(env.rng, profile))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 200_000, f"{label} FRAME_DONE")


@cocotb.test()
async def test_range_acceptance(dut):
    """4 RX, 3 TX, 16 loops, full and windowed bins, backpressure, latency and write errors."""
    env = TopEnv(dut, seed_for("acceptance"))
    await env.reset()
    profile = fit_lanes(PROFILE, env.lanes)
    windowed = replace(profile, bin_start=40, bin_count=160)
    env.progress(f"{env.lanes} ingest lanes, lane mask {profile.lane_mask:#06x}")
    env.start_watchdog(frame_budget(profile, 2), "range acceptance")

    # Slow the memory and fail a few tiles
    memory = env.memory
    memory.latency = (0, 400)
    memory.aw_channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    memory.w_channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    memory.b_channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    failing = error_tiles(env, profile, CUBE_BASES[0], ERROR_TILES)
    memory.error_addresses = set(failing)
    env.progress("failing tiles " + ", ".join(f"{address:#x}" for address in failing))

    await start_range(env, profile)
    env.progress("frame 0: all 256 bins")
    await run_frame(env, profile, "frame 0")
    errors = []
    if not int(dut.irq.value):
        errors.append("irq low with FRAME_DONE and AXI_WRITE_ERROR enabled and set")
    errors += env.check_memory(failing)
    errors += await env.check_counters()

    # Check the write errors and interrupts
    seen_errors = await env.read(rp.REG_AXI_WRITE_ERRORS)
    first = await env.read(rp.REG_FIRST_WRITE_ERROR_LO) | await env.read(rp.REG_FIRST_WRITE_ERROR_HI) << 32
    if seen_errors != ERROR_TILES:
        errors.append(f"AXI_WRITE_ERRORS {seen_errors}, expected {ERROR_TILES}")
    if not memory.errors_sent or first != memory.errors_sent[0]:
        errors.append(f"FIRST_WRITE_ERROR_ADDR {first:#x}, first SLVERR went to "
                      f"{memory.errors_sent[0] if memory.errors_sent else None}")
    status = await env.read(rp.REG_IRQ_STATUS)
    expected_status = env.model.irq_status | rp.IRQ_AXI_WRITE_ERROR
    if status != expected_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_status:#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    await env.clock_cycles(2)
    if int(dut.irq.value) or await env.read(rp.REG_IRQ_STATUS):
        errors.append("irq or IRQ_STATUS still set after the W1C write")
    report(errors, "frame 0")

    # Run a windowed frame without errors
    memory.error_addresses = set()
    env.model.irq_status = 0
    await env.set_profile(windowed)
    env.progress("frame 1: bins 40 to 199")
    await run_frame(env, windowed, "frame 1")
    errors = env.check_memory({0: failing})
    errors += await env.check_counters()
    frame_number = await env.read(rp.REG_FRAME_NUMBER)
    if frame_number != 1:
        errors.append(f"FRAME_NUMBER {frame_number}, expected 1")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != env.model.irq_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {env.model.irq_status:#x}")
    env.progress(f"most write bursts outstanding at the model: {memory.max_outstanding}, "
                 f"read beats: {env.read_beats}")
    env.stop_watchdog()
    report(errors, "frame 1")
