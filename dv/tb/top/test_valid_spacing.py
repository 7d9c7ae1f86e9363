"""Valid spacing across chirps"""

from dataclasses import dataclass

import numpy as np

import cocotb

import top_env
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import (COUNTER_REGISTERS, CUBE_BASES, DELAY_SHIFT, VALID_BIT, ChirpStart, FrameStart,
                     TopEnv, frame_budget, player_records, radar_chirp, report, seed_for, start_range)

# Range-only frames of 32 positions at 16 points, groups of 8
PROFILE = rp.Profile(lane_mask=0x0C03, log_size=4, tx_slots=2, log_loops=4, bin_start=0, bin_count=16,
                     group_chirps=8, group_count=4, range_out_shift=2, range_window_enable=False,
                     post_enable=False, range_cube_bases=(CUBE_BASES[0],) * 3)
FRAMES = 5
SETTLE_CYCLES = 200
FILL_GAP = (20, 60)
CASE_COUNTERS = ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps")
CASE_IRQ = rp.IRQ_CHIRP_DROP | rp.IRQ_EXTRA_SAMPLES
SPACING = {ingest.CAUSE_SPACING}

# First valid of a chirp after the last valid of the chirp before: (cycles, chirp-start offset), the offset
# equal to the cycles when the chirp-start comes with the valid
ACROSS = ((7, 4), (7, 7), (8, 1), (8, 8), (9, 6), (9, 9))

# The same after extra valids of the chirp before: (cycles, chirp-start offset, extra valids, cycles from the Nth
# valid to the first extra one)
AFTER_EXTRA = ((7, 7, 1, 8), (8, 3, 2, 9), (9, 9, 1, 10), (9, 4, 1, 5))

# Frame-starts whose first chirp follows a valid of no chirp: (label, valid before the frame-start, cycles from
# the frame-start to the valid, cycles from that valid to the first valid of the chirp, chirp-start offset)
STRAY = (
    ("valid outside a frame", True, None, 9, 9),
    ("valid before the first chirp-start", False, 1, 7, 7),
    ("valid before the first chirp-start", False, 1, 8, 8),
    ("valid before the first chirp-start", False, 1, 9, 7),
)


@dataclass
class StrayValid:
    """One fe_valid of no chirp, delay cycles after the record before it."""

    delay: int


def spacing_records(events):
    """Player records of the events, with stray valids and a chirp-start in the cycle of its first valid."""
    rows = []
    for event in events:
        if isinstance(event, StrayValid):
            row = np.zeros((1, 17), dtype=np.uint64)
            row[0, 0] = event.delay << DELAY_SHIFT | VALID_BIT
            rows.append(row)
            continue
        records = player_records([event])

        # Fold the chirp-start record into its first valid
        if isinstance(event, ChirpStart) and event.chirp.valids and event.chirp.gaps[0] == 0:
            records[1, 0] = records[0, 0] | np.uint64(VALID_BIT)
            records = records[1:]
        rows.append(records)
    return np.concatenate(rows) if rows else np.zeros((0, 17), dtype=np.uint64)


# The player has no record for these two cases, so the shared replay takes its records from here.
top_env.player_records = spacing_records


def mark_leads(events):
    """Give every chirp the cycles from the last valid before its chirp-start, None for the first of a segment."""
    since = None
    for event in events:
        if since is not None:
            since += event.delay
        if isinstance(event, StrayValid):
            since = 0
        elif isinstance(event, ChirpStart):
            event.chirp.lead = since
            if event.chirp.valids:
                since = 0
    return events


def plain_chirp(rng, position, valids=None):
    return radar_chirp(rng, position % PROFILE.tx_slots, PROFILE.points, valids=valids)


def follow(chirp, cycles, offset):
    """Start a chirp offset cycles after the valid before it and put its first valid cycles after that valid."""
    if not 1 <= offset <= cycles:
        raise ValueError(f"chirp-start {offset} cycles after a valid with the first valid {cycles} after it")
    chirp.gaps[0] = cycles - offset
    return ChirpStart(chirp, offset)


def rule(cycles):
    """Stored and causes of a chirp whose first valid comes cycles after the valid before it."""
    return (True, set()) if cycles >= ingest.MIN_VALID_SPACING else (False, SPACING)


def across_case(rng, position, cycles, offset):
    first = plain_chirp(rng, position)
    second = plain_chirp(rng, position + 1)
    where = "with its first valid" if offset == cycles else f"{offset} cycles after that valid"
    label = f"first valid {cycles} cycles after the last valid of the chirp before, chirp-start {where}"
    return label, [ChirpStart(first, 30), follow(second, cycles, offset)], [(True, set()), rule(cycles)]


def extra_case(rng, position, cycles, offset, extras, extra_gap):
    first = plain_chirp(rng, position, valids=PROFILE.points + extras)
    first.gaps[PROFILE.points] = extra_gap
    second = plain_chirp(rng, position + 1)
    label = (f"{extras} extra valids, the first {extra_gap} cycles after the Nth, then a first valid {cycles} "
             f"cycles after the last extra one, chirp-start {offset} cycles after it")
    return label, [ChirpStart(first, 30), follow(second, cycles, offset)], [(True, set()), rule(cycles)]


def stray_case(rng, label, outside, after_start, cycles, offset):
    """A frame-start with a stray valid before it or before its first chirp-start, then two chirps."""
    first = plain_chirp(rng, 0)
    if outside:
        # The first chirp-start of a frame comes 8 cycles after the frame-start, so 9 is the least here.
        events = [StrayValid(40), FrameStart(1)]
        if offset - 1 < ingest.MIN_VALID_SPACING:
            raise ValueError("the first chirp-start comes less than 8 cycles after the frame-start")
        events.append(follow(first, cycles - 1, offset - 1))
    else:
        events = [FrameStart(64), StrayValid(after_start)]
        if after_start + offset < ingest.MIN_VALID_SPACING:
            raise ValueError("the first chirp-start comes less than 8 cycles after the frame-start")
        events.append(follow(first, cycles, offset))
    events.append(ChirpStart(plain_chirp(rng, 1), 30))
    return f"{label}, first valid {cycles} cycles after it", events, [rule(cycles), (True, set())]


async def play_case(env, label, events, expected, errors):
    """Play one case, check each chirp's fate against the rule and the drop counters against the model."""
    env.progress(label)
    await env.run(mark_leads(events))
    env.model.stray_valids(sum(isinstance(event, StrayValid) for event in events))
    fates = env.model.frames[-1].fates[-len(expected):]
    for index, (fate, (stored, causes)) in enumerate(zip(fates, expected)):
        if (fate.stored, fate.causes) != (stored, causes):
            errors.append(f"{label}: model gives chirp {index} stored {fate.stored} causes {sorted(fate.causes)}, "
                          f"the rule {stored} {sorted(causes)}")

    # Compare the drop counters and interrupt bits, then clear DROP_CAUSE and the bits
    await env.clock_cycles(SETTLE_CYCLES)
    model = env.model.counters
    seen = {name: await env.read(COUNTER_REGISTERS[name]) for name in CASE_COUNTERS}
    status = await env.read(rp.REG_IRQ_STATUS) & CASE_IRQ
    env.progress(f"positions {[fate.position for fate in fates]} stored {[fate.stored for fate in fates]}: "
                 + ", ".join(f"{name} {seen[name]:#x} (model {model[name]:#x})" for name in CASE_COUNTERS)
                 + f", IRQ bits {status:#x} (model {env.model.irq_status & CASE_IRQ:#x})")
    for name in CASE_COUNTERS:
        if seen[name] != model[name]:
            errors.append(f"{label}: {name} {seen[name]:#x}, expected {model[name]:#x}")
    if status != env.model.irq_status & CASE_IRQ:
        errors.append(f"{label}: IRQ_STATUS bits {status:#x}, expected {env.model.irq_status & CASE_IRQ:#x}")
    await env.write(rp.REG_DROP_CAUSE, 0)
    await env.write(rp.REG_IRQ_STATUS, CASE_IRQ)
    model["drop_cause"] = 0
    env.model.irq_status &= ~CASE_IRQ


async def finish_frame(env, errors):
    """Fill the frame's other positions, wait for FRAME_DONE and compare the cube and every counter."""
    number = env.model.frames[-1].number
    first = env.model.position
    events = [ChirpStart(plain_chirp(env.rng, position), int(env.rng.integers(*FILL_GAP)))
              for position in range(first, PROFILE.positions)]
    env.progress(f"frame {number}: positions {first} to {PROFILE.positions - 1} with plain chirps")
    await env.run(events)
    await env.wait_irq(rp.IRQ_FRAME_DONE, 60_000, f"frame {number} FRAME_DONE")
    frame = env.model.frames[-1]
    env.progress(f"frame {number}: model stores {len(frame.stored)} chirps, drops {frame.dropped}")
    errors += [f"frame {number}: {line}" for line in env.check_memory()]
    errors += [f"frame {number}: {line}" for line in await env.check_counters()]
    await env.write(rp.REG_IRQ_STATUS, await env.read(rp.REG_IRQ_STATUS))
    env.model.irq_status = 0


@cocotb.test()
async def test_valid_spacing(dut):
    """Gaps of 7, 8 and 9 cycles across chirps, after extra valids and after valids of no chirp."""
    env = TopEnv(dut, seed_for("valid_spacing"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, FRAMES), "valid spacing")
    await start_range(env, PROFILE, irq_enable=0)
    errors = []

    # Play chirp pairs across boundaries and after extra valids in frame 0
    position = 0
    cases = [across_case(env.rng, 2 * index, *shape) for index, shape in enumerate(ACROSS)]
    cases += [extra_case(env.rng, 2 * (len(ACROSS) + index), *shape) for index, shape in enumerate(AFTER_EXTRA)]
    for label, events, expected in cases:
        if position == 0:
            events.insert(0, FrameStart())
        await play_case(env, f"frame 0 position {position}: {label}", events, expected, errors)
        position += len(expected)
    await finish_frame(env, errors)

    # Start frames 1 to 4 after stray valids
    for number, shape in enumerate(STRAY, start=1):
        label, events, expected = stray_case(env.rng, *shape)
        await play_case(env, f"frame {number}: {label}", events, expected, errors)
        await finish_frame(env, errors)

    env.stop_watchdog()
    report(errors, "valid spacing")
