"""Directed chirp drops"""

import cocotb

from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import (CUBE_BASES, ChirpStart, EndFrame, FrameStart, TopEnv, frame_budget, frame_events, radar_chirp,
                     report, seed_for, start_range)

PROFILE = rp.Profile(
    lane_mask=0x00F0,
    log_size=7,
    tx_slots=3,
    log_loops=4,
    bin_start=16,
    bin_count=96,
    group_chirps=24,
    group_count=2,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

SHORT_POSITIONS = (5, 27)
EXTRA_POSITION = 9
EXTRA_VALIDS = 5
TX_SLOT_POSITION = 14
BAD_TX_SLOT = 7
SPACING_POSITION = 20
CLOSE_GAP = 5
PLAYED_POSITIONS = 44


def drop_frame(rng, profile):
    """A frame with short, extra, bad-slot and close-valid chirps, ended early by END_FRAME."""
    points = profile.points
    events = [FrameStart(64)]
    shared_dc = rng.integers(-3000, 3000, (2, ingest.NUM_LANES))
    shared_mean = rng.integers(-2000, 2000, (2, ingest.NUM_LANES))
    for position in range(PLAYED_POSITIONS):
        tx_slot = position % profile.tx_slots
        args = {}
        if position in SHORT_POSITIONS:
            args["valids"] = points - 10 if position == SHORT_POSITIONS[0] else points // 2
        if position == EXTRA_POSITION:
            args["valids"] = points + EXTRA_VALIDS
        if position == TX_SLOT_POSITION:
            tx_slot = BAD_TX_SLOT

        # Give the close-valid chirp the mean of the chirp before it, so the next chirp sees the
        # same DC whether or not a dropped chirp updates the mean.
        if position in (SPACING_POSITION - 1, SPACING_POSITION):
            args["lane_dc"] = shared_dc
            args["exact_mean"] = shared_mean
        chirp = radar_chirp(rng, tx_slot, points, **args)
        if position == SPACING_POSITION:
            chirp.gaps[points // 2] = CLOSE_GAP
        events.append(ChirpStart(chirp, int(rng.integers(20, 60))))
    events.append(EndFrame())
    return events


@cocotb.test()
async def test_directed_drops(dut):
    """SHORT, TX_SLOT, SPACING and MISSING drops, extra valids kept, then a clean frame."""
    env = TopEnv(dut, seed_for("drops"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, 2), "directed drops")
    await start_range(env, PROFILE, irq_enable=0)

    env.progress("frame 0: drops, extra valids and END_FRAME after 44 positions")
    await env.run(drop_frame(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 100_000, "frame 0 FRAME_DONE")
    frame = env.model.frames[0]
    env.progress(f"model: {len(frame.stored)} stored, {frame.dropped} dropped, {frame.missing} missing")
    errors = env.check_memory()
    errors += await env.check_counters()
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = rp.IRQ_FRAME_DONE | rp.IRQ_CHIRP_DROP | rp.IRQ_EXTRA_SAMPLES | (env.model.irq_status & rp.IRQ_FFT_OVERFLOW)
    if status != expected:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    report(errors, "drop frame")

    # Run a whole frame after the drops
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    env.progress("frame 1: every chirp")
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 100_000, "frame 1 FRAME_DONE")
    errors = env.check_memory()
    errors += await env.check_counters()
    env.stop_watchdog()
    report(errors, "clean frame")
