"""Drop causes that meet in one chirp"""

import cocotb

from frame_env import FrameEnv, post_budget
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from test_frame_abort import TINY, refusal_setup
from top_env import (CUBE_BASES, ChirpStart, EndFrame, FrameStart, TopEnv, frame_budget, radar_chirp, report,
                     seed_for, start_range)

BURST_LEVEL = 24000
THRESHOLD = 8000
QUIET_SCALE = 0.3
CLOSE_GAP = 3
CHIRP_GAP = 40
SETTLE_CYCLES = 200

# Range-only frames with blanking, groups of 8 so a taken frame always finds a half
RANGE = rp.Profile(lane_mask=0x0C03, log_size=6, tx_slots=2, log_loops=4, bin_start=0, bin_count=64,
                   group_chirps=8, group_count=4, range_out_shift=2, range_window_enable=False,
                   blank_enable=True, blank_threshold=THRESHOLD, post_enable=False, range_cube_bases=CUBE_BASES)


NO_BUFFER = ingest.CAUSE_NO_BUFFER
SHORT_CUT = ingest.CAUSE_SHORT
TX_SLOT = ingest.CAUSE_TX_SLOT
SPACING = ingest.CAUSE_SPACING

# Chirps with more than one cause, each with a burst before its end: (label, shape, causes in a taken frame)
CASES = (
    ("cut after 40 valids, TX slot T", dict(valids=40, bad_slot=True, burst=10), {SHORT_CUT, TX_SLOT}),
    ("valid 30 too close", dict(close=30, burst=12), {SPACING}),
    ("valid 20 too close, cut after 44 valids", dict(valids=44, close=20, burst=8), {SPACING, SHORT_CUT}),
    ("TX slot T, valid 25 too close", dict(bad_slot=True, close=25, burst=5), {TX_SLOT, SPACING}),
    ("cut after 45 valids", dict(valids=45, burst=30), {SHORT_CUT}),
    ("cut after 30 valids, TX slot T, valid 12 too close", dict(valids=30, bad_slot=True, close=12, burst=4),
     {SHORT_CUT, TX_SLOT, SPACING}),
)


def cause_bits(causes):
    return sum(1 << cause for cause in causes)


def case_chirp(rng, profile, position, valids=None, bad_slot=False, close=None, burst=None):
    """Return a quiet chirp of the position's TX slot, or of slot T, with a close valid and a burst."""
    tx_slot = profile.tx_slots if bad_slot else position % profile.tx_slots
    chirp = radar_chirp(rng, tx_slot, profile.points, valids=valids, tone_scale=QUIET_SCALE,
                        lane_dc=rng.integers(-1000, 1000, (2, ingest.NUM_LANES)))
    if close is not None:
        chirp.gaps[close] = CLOSE_GAP
    if burst is not None:
        lane = ingest.lane_ranks(profile.lane_mask)[0]
        chirp.i[lane, burst:burst + 2] = BURST_LEVEL
    return chirp


async def check_case(env, label, causes, fate, errors):
    """Compare the cause bits, the drop count, the blanking count and CHIRP_DROP, then clear them."""
    await env.clock_cycles(SETTLE_CYCLES)
    model = env.model.counters
    if fate.causes != causes:
        errors.append(f"{label}: model causes {sorted(fate.causes)}, the rule gives {sorted(causes)}")
    if fate.blanked:
        errors.append(f"{label}: model counts {fate.blanked} blanked samples of a dropped chirp")
    seen = {name: await env.read(address) for name, address in (
        ("drop_cause", rp.REG_DROP_CAUSE), ("chirps_dropped", rp.REG_CHIRPS_DROPPED),
        ("chirps_stored", rp.REG_CHIRPS_STORED), ("blanked_samples", rp.REG_BLANKED_SAMPLES))}
    status = await env.read(rp.REG_IRQ_STATUS)
    env.progress(f"{label}: DROP_CAUSE {seen['drop_cause']:#x} (model {model['drop_cause']:#x}), CHIRPS_DROPPED "
                 f"{seen['chirps_dropped']}, BLANKED_SAMPLES {seen['blanked_samples']} (model "
                 f"{model['blanked_samples']}), IRQ_STATUS {status:#x}")
    for name, value in seen.items():
        if value != model[name]:
            errors.append(f"{label}: {name} {value:#x}, expected {model[name]:#x}")
    if not status & rp.IRQ_CHIRP_DROP:
        errors.append(f"{label}: IRQ_STATUS {status:#x} without CHIRP_DROP")
    await env.write(rp.REG_DROP_CAUSE, 0)
    await env.write(rp.REG_IRQ_STATUS, rp.IRQ_CHIRP_DROP)
    model["drop_cause"] = 0


@cocotb.test()
async def test_causes_in_taken_frame(dut):
    """Short, TX slot and spacing causes of one chirp are all recorded, the chirp counted once, no blanked sample."""
    env = TopEnv(dut, seed_for("drop_causes"))
    await env.reset()
    env.start_watchdog(frame_budget(RANGE, 1), "causes in a taken frame")
    await start_range(env, RANGE, irq_enable=0)
    errors = []
    position = 0
    for number, (label, shape, causes) in enumerate(CASES):
        dropped = case_chirp(env.rng, RANGE, position, **shape)
        stored = case_chirp(env.rng, RANGE, position + 1, burst=20)
        events = [FrameStart()] if number == 0 else []
        events += [ChirpStart(dropped, CHIRP_GAP), ChirpStart(stored, CHIRP_GAP)]
        env.progress(f"position {position}: {label}, then a stored chirp with a burst")
        await env.run(events)
        fates = env.model.frames[0].fates
        if not fates[-1].stored:
            errors.append(f"{label}: the chirp after it is not stored in the model")
        await check_case(env, label, causes, fates[-2], errors)
        position += 2

    # End the frame, the positions left are missing
    await env.run([EndFrame()])
    await env.wait_irq(rp.IRQ_FRAME_DONE, 60_000, "FRAME_DONE")
    errors += env.check_memory()
    errors += await env.check_counters()
    env.stop_watchdog()
    report(errors, "causes in a taken frame")


@cocotb.test()
async def test_causes_without_buffer(dut):
    """A chirp of a frame without a slot records NO_BUFFER beside its other causes, and counts once."""
    label = "causes without a buffer"
    env = FrameEnv(dut, seed_for("drop_causes_no_buffer"))
    await env.reset()
    env.start_watchdog(post_budget(TINY, 4), label)

    # Hold frame 0 in its Doppler pass and frames 1 and 2 in range processing, so no slot is free or waiting
    state, events = await refusal_setup(env, label)
    await env.run(events)
    await env.write(rp.REG_DROP_CAUSE, 0)
    await env.write(rp.REG_IRQ_STATUS, rp.IRQ_CHIRP_DROP)
    env.model.counters["drop_cause"] = 0

    # Play frame 3, which finds no slot, one case at a time
    errors = []
    cases = (("whole chirp", {}, set()),) + CASES
    position = 0
    for number, (case, shape, causes) in enumerate(cases):
        dropped = case_chirp(env.rng, TINY, position, **shape)
        plain = case_chirp(env.rng, TINY, position + 1)
        events = [FrameStart(taken=False)] if number == 0 else []
        events += [ChirpStart(dropped, CHIRP_GAP, no_buffer=True), ChirpStart(plain, CHIRP_GAP, no_buffer=True)]
        env.progress(f"frame 3 position {position}: {case}, then a whole chirp")
        await env.run(events)
        fates = env.model.frames[3].fates
        if fates[-1].causes != {NO_BUFFER}:
            errors.append(f"{case}: the whole chirp after it has causes {sorted(fates[-1].causes)} in the model")
        await check_case(env, f"no slot, {case}", causes | {NO_BUFFER}, fates[-2], errors)
        position += 2

    # No frame waits, so nothing is aborted
    aborts = await env.read(fm.REG_FRAMES_ABORTED)
    if aborts != 0:
        errors.append(f"FRAMES_ABORTED {aborts}, expected 0, because no frame waits at the start of frame 3")
    state["hold"] = False
    env.stop_watchdog()
    report(errors, label)
