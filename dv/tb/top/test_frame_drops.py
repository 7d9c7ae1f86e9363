"""Dropped and missing chirps in a full frame"""

from dataclasses import replace

import cocotb

from frame_env import (FrameEnv, Target, check_frames, expected_irq, frame_profile, match_targets, post_budget,
                       scene_events)
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import CUBE_BASES, EndFrame, report, seed_for

# Range pass only, because the old target spreads over every Doppler bin
PROFILE = frame_profile(cfar=det.CfarSettings(doppler_enable=False))
SHORT_POSITION = 5
SHORT_VALIDS = PROFILE.points - 10
TX_SLOT_POSITION = 12
BAD_TX_SLOT = 5
PLAYED_POSITIONS = PROFILE.positions - 1
DROPPED = 3
DROP_CAUSES = 1 << ingest.CAUSE_SHORT | 1 << ingest.CAUSE_TX_SLOT | 1 << ingest.CAUSE_MISSING
TARGETS = [Target(6, 3, 24.0), Target(25, 11, 22.0)]

# Old cube contents in the tiles that the frame leaves unwritten
OLD_BIN = 16
OLD_I = 20000
OLD_Q = -15000


def dropped_chirps(profile):
    """Return (TX slot, loop) of the positions that the frame drops or misses."""
    positions = (SHORT_POSITION, TX_SLOT_POSITION, profile.positions - 1)
    return [(position % profile.tx_slots, position // profile.tx_slots) for position in positions]


def drop_events(rng, profile):
    events = scene_events(rng, profile, TARGETS)
    short = events[1 + SHORT_POSITION].chirp
    events[1 + SHORT_POSITION].chirp = ingest.Chirp(tx_slot=short.tx_slot, i=short.i[:, :SHORT_VALIDS],
                                                     q=short.q[:, :SHORT_VALIDS], gaps=short.gaps[:SHORT_VALIDS])
    events[1 + TX_SLOT_POSITION].chirp.tx_slot = BAD_TX_SLOT
    return events[:1 + PLAYED_POSITIONS] + [EndFrame()]


def plant_old_target(env, profile):
    """Write an old frame with one strong target into the tiles of the dropped chirps, in memory and fill."""
    for slot, loop in dropped_chirps(profile):
        for rank in range(profile.lanes):
            for k in range(profile.bin_count):
                word = rp.pack_word(OLD_I, OLD_Q) if k == OLD_BIN else 0
                address = rp.tile_address(profile, CUBE_BASES[0], k, slot * profile.lanes + rank, loop)
                env.memory.mem[address:address + 4] = word.to_bytes(4, "little")
                env.fill[address // 4] = word


def without_chirp_map(env, number):
    """Return the records of the frame if the Doppler pass read the old tiles."""
    frame = env.model.frames[number]
    fates = list(frame.fates)
    fates += [ingest.ChirpFate(position=-1, loop=loop, tx_slot=slot, stored=True)
              for slot, loop in dropped_chirps(frame.profile)]
    found = fm.post_process(replace(frame, fates=fates), env.range_image(number), env.doppler_tables)
    return found.reported()


@cocotb.test()
async def test_frame_drops(dut):
    """SHORT and TX_SLOT drops and a missing last position over an old target: zeros used, header marked."""
    env = FrameEnv(dut, seed_for("frame_drops"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE), "frame drops")
    plant_old_target(env, PROFILE)
    await env.start_frames(PROFILE)

    env.progress(f"frame 0: short chirp at {SHORT_POSITION}, TX slot {BAD_TX_SLOT} at {TX_SLOT_POSITION}, "
                 f"END_FRAME after {PLAYED_POSITIONS} positions, old target at k {OLD_BIN}")
    await env.run(drop_events(env.rng, PROFILE))
    await env.wait_frames_done(1, 60_000, "frame 0")
    errors = await check_frames(env, [0], 0)

    # Check the header's drop fields and the stimulus itself
    frame = env.model.frames[0]
    expected = fm.unpack_header(env.result(0).header)
    if frame.dropped != DROPPED or expected["dropped"] != 1 or expected["dropped_count"] != DROPPED:
        errors.append(f"model: {frame.dropped} dropped, header fields {expected}")
    for base, header, _, _ in env.lists:
        seen = fm.unpack_header(header)
        env.progress(f"list header at {base:#x}: {seen}")
        if seen["dropped"] != 1 or seen["dropped_count"] != DROPPED:
            errors.append(f"header drop bit {seen['dropped']} and count {seen['dropped_count']}, expected 1 and "
                          f"{DROPPED}")
    ghosts = [cell for cell in without_chirp_map(env, 0) if abs(cell[0] - PROFILE.bin_start - OLD_BIN) <= 1]
    if not ghosts:
        errors.append("stimulus: the old target would not be detected even without the chirp map")
    seen_cells = env.captured_cells(0) or []
    false = [cell for cell in seen_cells if abs(cell[0] - PROFILE.bin_start - OLD_BIN) <= 1]
    if false:
        errors.append(f"records at the old target's range bin: {false}")
    _, missed, _ = match_targets(PROFILE, TARGETS, seen_cells)
    if missed:
        errors.append(f"targets missed: {missed}")

    # Check the drop counters and interrupts
    cause = await env.read(rp.REG_DROP_CAUSE)
    if cause != DROP_CAUSES:
        errors.append(f"DROP_CAUSE {cause:#x}, expected {DROP_CAUSES:#x}")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0]) or not status & rp.IRQ_CHIRP_DROP:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0]):#x}")
    env.progress(f"old target would give {len(ghosts)} records without the chirp map, block wrote {len(false)}")
    env.stop_watchdog()
    report(errors, "dropped chirps")
