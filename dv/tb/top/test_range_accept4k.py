"""Range acceptance at 4,096 points"""

import time

import cocotb

from mrs_model import range_path as rp
from top_env import CUBE_BASES, TopEnv, frame_budget, frame_events, report, seed_for, start_range

PROFILE = rp.Profile(
    lane_mask=0x1111,
    log_size=12,
    tx_slots=3,
    log_loops=4,
    bin_start=0,
    bin_count=4096,
    group_chirps=1,
    group_count=48,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)
PAUSE_PROBABILITY = 0.2
FAILING_TILES = 2


@cocotb.test()
async def test_range_acceptance_4k(dut):
    """4 RX x 4,096 points fill a half, G = 1, memory latency and write errors."""
    started = time.time()
    env = TopEnv(dut, seed_for("accept4k"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, 1), "4,096-point acceptance")
    memory = env.memory
    memory.latency = (0, 400)
    memory.aw_channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    memory.w_channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    memory.b_channel.set_pause_generator(env.pause_gen(PAUSE_PROBABILITY))
    failing = [rp.tile_address(PROFILE, CUBE_BASES[0], 16 * 200, 5, 9),
               rp.tile_address(PROFILE, CUBE_BASES[0], 16 * 3, 11, 15)]
    memory.error_addresses = set(failing)

    await start_range(env, PROFILE)
    await env.run(frame_events(env.rng, PROFILE, slack=0, tone_scale=0.2))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 400_000, "FRAME_DONE")
    errors = env.check_memory(failing)
    errors += await env.check_counters()
    if await env.read(rp.REG_AXI_WRITE_ERRORS) != FAILING_TILES:
        errors.append("AXI_WRITE_ERRORS does not count the failing tiles")
    first = await env.read(rp.REG_FIRST_WRITE_ERROR_LO) | await env.read(rp.REG_FIRST_WRITE_ERROR_HI) << 32
    if not memory.errors_sent or first != memory.errors_sent[0]:
        errors.append(f"FIRST_WRITE_ERROR_ADDR {first:#x}")
    env.stop_watchdog()
    env.progress(f"4,096-point frame took {time.time() - started:.0f} s of wall time")
    report(errors, "4,096-point acceptance")
