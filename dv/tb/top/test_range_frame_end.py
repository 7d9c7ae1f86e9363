"""Frames whose last chirp is followed by no further input"""

from dataclasses import replace

import cocotb

from mrs_model import range_path as rp
from top_env import CUBE_BASES, TopEnv, frame_budget, frame_events, report, seed_for, start_range

# One group of 32 positions that closes only at the frame end
ONE_GROUP = rp.Profile(
    lane_mask=0x0003,
    log_size=6,
    tx_slots=2,
    log_loops=4,
    bin_start=8,
    bin_count=48,
    group_chirps=32,
    group_count=1,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

# One chirp per half, so the last half closes at the last chirp's Nth valid
ONE_CHIRP = replace(ONE_GROUP, group_chirps=1, group_count=32, lane_mask=0x8001)


async def quiet_frame(env, profile, label):
    """Play one frame, then nothing, and wait for FRAME_DONE."""
    await env.set_profile(profile)
    await env.run(frame_events(env.rng, profile))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 100_000, f"{label} FRAME_DONE")
    errors = env.check_memory()
    errors += await env.check_counters()
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != env.model.irq_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {env.model.irq_status:#x}")
    block = await env.read(rp.REG_STATUS)
    if block & 1:
        errors.append(f"STATUS {block:#x}: RANGE_ACTIVE still set after FRAME_DONE")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    return errors


@cocotb.test()
async def test_last_chirp_then_silence(dut):
    """FRAME_DONE and every tile present with no input after the last chirp, G = T x L and G = 1."""
    env = TopEnv(dut, seed_for("frame_end"))
    await env.reset()
    env.start_watchdog(frame_budget(ONE_GROUP, 2), "frame end")
    await start_range(env, ONE_GROUP)
    env.progress("frame 0: one group of 32 chirps")
    errors = await quiet_frame(env, ONE_GROUP, "frame 0")
    env.progress("frame 1: one chirp per half")
    errors += await quiet_frame(env, ONE_CHIRP, "frame 1")
    env.stop_watchdog()
    report(errors, "frame end")
