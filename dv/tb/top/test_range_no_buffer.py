"""NO_BUFFER drops while the memory holds every write"""

import cocotb

from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import CUBE_BASES, TopEnv, apply_events, frame_budget, frame_events, report, seed_for, start_range

PROFILE = rp.Profile(
    lane_mask=0x0F00,
    log_size=8,
    tx_slots=3,
    log_loops=4,
    bin_start=0,
    bin_count=256,
    group_chirps=4,
    group_count=12,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

# Both halves start free, so the first two groups are always stored
SURE_POSITIONS = 2 * PROFILE.group_chirps


def stored_positions(env, profile, base):
    """Tell from memory which positions wrote any of their tiles."""
    words = env.memory.words()
    stored = []
    for position in range(profile.positions):
        loop = position // profile.tx_slots
        channel = position % profile.tx_slots * profile.lanes
        address = rp.tile_address(profile, base, 0, channel, loop)
        if any(words[address // 4 + offset] != env.fill[address // 4 + offset] for offset in range(rp.TILE_BINS)):
            stored.append(position)
    return stored


@cocotb.test()
async def test_no_free_half(dut):
    """AW held off for the whole frame: later chirps find no half, the rest are exact."""
    env = TopEnv(dut, seed_for("no_buffer"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, 1) + 100_000, "no buffer")
    await start_range(env, PROFILE, irq_enable=0)

    env.progress("holding AW for the whole frame")
    env.memory.aw_channel.pause = True
    events = frame_events(env.rng, PROFILE)
    await env.play_segment(events)
    env.memory.aw_channel.pause = False
    env.progress("AW released")
    await env.wait_irq(rp.IRQ_FRAME_DONE, 200_000, "FRAME_DONE")

    # Drop the chirps that left no tile in the model
    stored = stored_positions(env, PROFILE, CUBE_BASES[0])
    dropped = sorted(set(range(PROFILE.positions)) - set(stored))
    env.progress(f"{len(dropped)} positions left no tile: {dropped}")
    for position, event in enumerate(events[1:]):
        event.no_buffer = position in dropped
    apply_events(env.model, events)

    errors = []
    if not dropped:
        errors.append("no chirp was dropped although AW was held for the whole frame")
    early = [position for position in dropped if position < SURE_POSITIONS]
    if early:
        errors.append(f"positions {early} dropped while a half was still free")
    errors += env.check_memory()
    errors += await env.check_counters()
    cause = await env.read(rp.REG_DROP_CAUSE)
    if dropped and cause != 1 << ingest.CAUSE_NO_BUFFER:
        errors.append(f"DROP_CAUSE {cause:#x}, expected NO_BUFFER only")
    env.stop_watchdog()
    report(errors, "no buffer")
