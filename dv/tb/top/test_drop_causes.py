"""Drop causes that meet in one chirp, and TX slots repeated within a loop"""

from dataclasses import replace

import cocotb

from frame_env import FrameEnv, Target, check_frames, frame_profile, post_budget, scene_events
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from test_frame_abort import TINY, refusal_setup
from top_env import (CUBE_BASES, ChirpStart, EndFrame, FrameStart, TopEnv, apply_events, frame_budget, radar_chirp,
                     report, seed_for, start_range)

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


# Full frames with a TX slot repeated in a loop, range-only CFAR so the zeros of the missing slots hide no target
PAIR = frame_profile(lane_mask=0x0001, cfar=det.CfarSettings(doppler_enable=False))
TRIPLE = frame_profile(lane_mask=0x0003, tx_slots=3, group_chirps=16, group_count=3,
                       cfar=det.CfarSettings(doppler_enable=False))
TARGETS = [Target(6, 3, 24.0), Target(21, 11, 22.0)]
SHORT_VALIDS = 40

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


def tile_words(profile, words, base, slot, loop):
    """Return the words of every kept bin of a chirp's tiles, lane by lane."""
    return [[words(rp.tile_address(profile, base, kept, slot * profile.lanes + rank, loop))
             for kept in range(profile.bin_count)] for rank in range(profile.lanes)]


def repeat_tile_errors(env, profile, events, position, free_slot):
    """Check that the repeat at a position left the tile of the chirp before it.

    The repeat's own output comes from a model run in which it carries the
    slot that its loop left free, so it lands in a tile of its own.
    """
    loop, slot = position // profile.tx_slots, events[1 + position].chirp.tx_slot
    frame = env.model.frames[-1]
    image = env.memory.words()
    seen = tile_words(profile, lambda address: int(image[address // 4]), frame.base, slot, loop)
    kept = tile_words(profile, lambda address: frame.words.get(address), frame.base, slot, loop)

    moved = list(events)
    moved[1 + position] = replace(events[1 + position], chirp=replace(events[1 + position].chirp, tx_slot=free_slot))
    side = rp.RangePathModel(env.tables)
    side.commit(profile)
    apply_events(side, moved)
    other = side.frames[0]
    repeat = tile_words(profile, lambda address: other.words.get(address), other.base, free_slot, loop)

    env.progress(f"position {position}: loop {loop} slot {slot} tile bin 0 {seen[0][0]:#010x}, first chirp "
                 f"{kept[0][0]:#010x}, repeat {repeat[0][0]:#010x}")
    errors = []
    if None in kept[0] or seen != kept:
        errors.append(f"position {position}: tile of loop {loop} slot {slot} does not hold the first chirp of the slot")
    if repeat == kept:
        errors.append(f"position {position}: stimulus, the repeat would write the same words as the first chirp")
    if seen == repeat:
        errors.append(f"position {position}: the repeat overwrote the tile of loop {loop} slot {slot}")
    return errors


async def check_repeats(env, label, profile, events, repeats, dropped, causes):
    """Play one frame with repeated TX slots, then check the frame, its header, the counters and the kept tiles."""
    await env.start_frames(profile)
    env.progress(f"{label}: TX slots " + " ".join(str(event.chirp.tx_slot) for event in events[1:]))
    await env.run(events)
    await env.wait_frames_done(1, 60_000, label)
    errors = await check_frames(env, [0], 0)

    # Check the model against the rule and the header against both
    frame = env.model.frames[0]
    stored = [fate.stored for fate in frame.fates]
    if frame.dropped != dropped or sum(not flag for flag in stored) != dropped:
        errors.append(f"model: {frame.dropped} dropped, expected {dropped}")
    for position, _ in repeats:
        if frame.fates[position].causes != {TX_SLOT}:
            errors.append(f"model: repeat at position {position} has causes {sorted(frame.fates[position].causes)}")
    for base, header, _, _ in env.lists:
        seen = fm.unpack_header(header)
        env.progress(f"list header at {base:#x}: {seen}")
        if seen["dropped"] != 1 or seen["dropped_count"] != dropped:
            errors.append(f"header drop bit {seen['dropped']} and count {seen['dropped_count']}, expected 1 and "
                          f"{dropped}")

    # Check the counters of the rule
    cause = await env.read(rp.REG_DROP_CAUSE)
    count = await env.read(rp.REG_CHIRPS_DROPPED)
    kept = await env.read(rp.REG_CHIRPS_STORED)
    env.progress(f"{label}: DROP_CAUSE {cause:#x}, CHIRPS_DROPPED {count}, CHIRPS_STORED {kept}")
    if cause != causes:
        errors.append(f"DROP_CAUSE {cause:#x}, expected {causes:#x}")
    if count != dropped or kept != profile.positions - dropped:
        errors.append(f"CHIRPS_DROPPED {count} and CHIRPS_STORED {kept}, expected {dropped} and "
                      f"{profile.positions - dropped}")
    for position, free_slot in repeats:
        errors += repeat_tile_errors(env, profile, events, position, free_slot)
    return errors


@cocotb.test()
async def test_repeated_slot_pair(dut):
    """T = 2, L = 16, one lane: position 2 carries TX slot 1, position 3 repeats it, dropped as TX_SLOT."""
    label = "repeated slot at T = 2"
    env = FrameEnv(dut, seed_for("drop_causes_repeat_pair"))
    await env.reset()
    env.start_watchdog(post_budget(PAIR), label)
    events = scene_events(env.rng, PAIR, TARGETS)
    events[1 + 2].chirp.tx_slot = 1
    errors = await check_repeats(env, label, PAIR, events, [(3, 0)], 1, 1 << TX_SLOT)
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_repeated_slot_in_loop(dut):
    """T = 3: repeats in the middle and at the end of a loop, and of the slot of a short chirp, each TX_SLOT."""
    label = "repeated slots at T = 3"
    env = FrameEnv(dut, seed_for("drop_causes_repeat_loop"))
    await env.reset()
    env.start_watchdog(post_budget(TRIPLE), label)
    events = scene_events(env.rng, TRIPLE, TARGETS)

    # Position 4 repeats slot 0 of position 3, position 23 slot 1 of position 22
    events[1 + 4].chirp.tx_slot = 0
    events[1 + 23].chirp.tx_slot = 1

    # Position 30 is short in slot 0, position 31 carries slot 0 again
    short = events[1 + 30].chirp
    events[1 + 30].chirp = ingest.Chirp(tx_slot=0, i=short.i[:, :SHORT_VALIDS], q=short.q[:, :SHORT_VALIDS],
                                        gaps=short.gaps[:SHORT_VALIDS])
    events[1 + 31].chirp.tx_slot = 0
    errors = await check_repeats(env, label, TRIPLE, events, [(4, 1), (23, 2)], 4,
                                 1 << TX_SLOT | 1 << SHORT_CUT)
    fate = env.model.frames[0].fates[31]
    if fate.causes != {TX_SLOT}:
        errors.append(f"model: position 31 after a short chirp of its slot has causes {sorted(fate.causes)}")
    env.stop_watchdog()
    report(errors, label)
