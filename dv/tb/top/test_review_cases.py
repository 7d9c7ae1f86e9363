"""Design review cases of the range path"""

from dataclasses import replace

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import (CUBE_BASES, ChirpStart, EndFrame, FrameStart, TopEnv, frame_budget, radar_chirp, report,
                     seed_for, window_table)

POLL_CYCLES = 128
BUSY_OTHER_TABLES = 0x1110

# R = 12, N = 256, T = 3, L = 16 with valids 10 cycles apart is 60 % of the range capacity
LOAD_60 = rp.Profile(
    lane_mask=0x7DE7,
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
LOAD_60_SPACING = 10
LOAD_60_CHIRP_GAP = (20, 40)
BACK_TO_BACK_DELAY = 2
FIRST_CHIRP_DELAY = ingest.MIN_VALID_SPACING

# The same load with L = 32, run by make acceptance
LOAD_60_LONG = replace(LOAD_60, log_loops=5, group_count=24)

# G = 5 divides neither T x L; the other changes would show in the cube if the profile were taken
REFUSED_CHANGES = dict(group_chirps=5, group_count=19, bin_start=16, bin_count=128, range_out_shift=6)
REFUSED_FRAME_CHIRPS = 6

# One chirp per half
ONE_CHIRP = rp.Profile(
    lane_mask=0x1248,
    log_size=6,
    tx_slots=2,
    log_loops=4,
    bin_start=8,
    bin_count=32,
    group_chirps=1,
    group_count=32,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)
EXTRA_VALIDS = {0: 3, 13: 7, 31: 5}
EARLY_START_POSITIONS = 20
END_FRAME_POSITIONS = 12
PARTIAL_POSITIONS = 7
PARTIAL_MISSING_VALIDS = 3

# 16 positions of 16 points, for chirp-starts that the block ignores
SHORT_FRAME = replace(ONE_CHIRP, log_size=4, tx_slots=1, bin_start=0, bin_count=16, group_count=16)
IGNORED_CHIRPS = 2

# Shadow and commit rules
KEPT = rp.Profile(
    lane_mask=0x0030,
    log_size=7,
    tx_slots=2,
    log_loops=4,
    bin_start=0,
    bin_count=128,
    group_chirps=8,
    group_count=4,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)
NEXT = replace(KEPT, bin_start=32, bin_count=64, range_out_shift=7, range_schedule=(0, 0, 0, 0, 0, 1, 1),
               group_chirps=16, group_count=2, range_window_bank=0)
PROBE_ENTRIES = (0, 17, 63)

# Writes that meet a frame-start
RACE_BASES = (0x0030_0000, 0x0070_0000, 0x00B0_0000)
RACE_OLD = replace(SHORT_FRAME, log_size=5, bin_start=0, bin_count=16, range_out_shift=8)
RACE_NEW = replace(RACE_OLD, bin_start=16, range_out_shift=5, range_cube_bases=RACE_BASES)
RACE_LATE = replace(RACE_NEW, bin_start=8)
RACE_FRAME_DELAY = 200
APB_WAIT_LIMIT = 8


# ---------------------------------------------------------------------------
# Helpers


def window_address(bank, index):
    return 0x4000 + 0x2000 * bank + 4 * index


async def load_window(env, bank, points, errors):
    """Write the used half of a range window bank and give the whole table to the model."""
    table = window_table(env.rng, points)
    env.progress(f"loading {points // 2} entries of range window bank {bank}")
    refused = 0
    for index in range(points // 2):
        _, slave_error = await env.access(window_address(bank, index), table[index])
        refused += slave_error
    if refused:
        errors.append(f"{refused} writes to free range window bank {bank} returned PSLVERR")
    env.tables[bank] = table
    return table


async def commit_profile(env, profile):
    env.progress(f"committing {profile.lanes} lanes x {profile.points} points, G = {profile.group_chirps}, "
                 f"window bank {profile.range_window_bank}")
    await env.set_profile(profile)


def sparse_chirp(rng, tx_slot, points, spacing=None, **chirp_args):
    """Return a radar chirp, with every valid after the first exactly spacing cycles apart when given."""
    chirp = radar_chirp(rng, tx_slot, points, **chirp_args)
    if spacing is not None:
        chirp.gaps[1:] = spacing
    return chirp


def frame(rng, profile, positions=None, first_delay=64, first_chirp_delay=None, chirp_gap=(20, 60), spacing=None,
          special=None):
    """Return a frame-start and chirps for the first positions, with per-position chirp arguments."""
    positions = profile.positions if positions is None else positions
    special = special or {}
    events = [FrameStart(first_delay)]
    for position in range(positions):
        chirp = sparse_chirp(rng, position % profile.tx_slots, profile.points, spacing, **special.get(position, {}))
        delay = int(rng.integers(*chirp_gap))
        if position == 0 and first_chirp_delay is not None:
            delay = first_chirp_delay
        events.append(ChirpStart(chirp, delay))
    return events


def checkpoint(env):
    """Take the present memory as the new fill, so later frames may reuse a cube base."""
    if env.model.current is not None:
        raise RuntimeError("checkpoint inside a frame")
    env.fill = env.memory.words().copy()
    env.memory.log_entries.clear()
    env.model.frames.clear()


async def wait_frames_done(env, count, cycles, label):
    """Poll FRAMES_DONE until it reaches count."""
    start = env.cycles()
    while True:
        done = await env.read(rp.REG_FRAMES_DONE)
        if done >= count:
            env.progress(f"{label}: FRAMES_DONE {done} after {env.cycles() - start} cycles")
            return done
        if env.cycles() - start > cycles:
            raise AssertionError(f"{label}: FRAMES_DONE {done}, expected {count} within {cycles} cycles")
        await env.clock_cycles(POLL_CYCLES)


async def check_all(env, label, expected_status=None):
    """Compare memory, counters and IRQ_STATUS with the model, then clear IRQ_STATUS."""
    errors = env.check_memory()
    errors += await env.check_counters()
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = env.model.irq_status if expected_status is None else expected_status
    if status != expected:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    if status & rp.IRQ_FFT_OVERFLOW:
        env.progress(f"{label}: FFT_OVERFLOW set, as the model expects")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    return errors


async def write_with_frame_start(env, address, value, errors):
    """Drive one APB write whose access cycle is the cycle in which fe_frame_start is high.

    The segment must begin with the frame-start, so the player shows it at record 0.
    """
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        if int(dut.player_busy.value) and int(dut.player_index.value) == 0 and int(dut.player_wait.value) == 1:
            break

    # Setup phase now, access phase in the frame-start cycle
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = value
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    await ReadOnly()
    aligned = int(dut.fe_frame_start.value) == 1
    ready = int(dut.apb_pready.value) == 1
    slave_error = int(dut.apb_pslverr.value)
    waits = 0
    while not int(dut.apb_pready.value) and waits < APB_WAIT_LIMIT:
        await RisingEdge(dut.clk)
        await ReadOnly()
        waits += 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    env.progress(f"write of {address:#05x} met the frame-start: aligned {aligned}, ready {ready}")
    if not aligned:
        errors.append(f"write of {address:#05x} did not meet fe_frame_start, the test lost its alignment")
    if ready:
        errors.append(f"write of {address:#05x} completed in the frame-start cycle, expected to wait for the frame's set")
    if waits >= APB_WAIT_LIMIT:
        errors.append(f"write of {address:#05x} never completed")
    if slave_error:
        errors.append(f"write of {address:#05x} returned PSLVERR")


async def expect_register(env, address, expected, name, errors):
    seen = await env.read(address)
    if seen != expected:
        errors.append(f"{name} {seen:#x}, expected {expected:#x}")
    return seen


def model_sums(env):
    frames = env.model.frames
    stored = sum(len(result.stored) for result in frames)
    dropped = sum(result.dropped for result in frames)
    return stored, dropped


# ---------------------------------------------------------------------------
# Tests


async def run_60_percent(dut, profile, seed_label):
    """Two frames at 60 % load back to back, G = 4, then a G = 5 profile refused."""
    env = TopEnv(dut, seed_for(seed_label))
    await env.reset()
    env.start_watchdog(frame_budget(profile, 3), "60 % load")
    refused = replace(profile, **REFUSED_CHANGES)
    errors = []
    if rp.largest_group(profile) != profile.group_chirps:
        errors.append(f"largest group is {rp.largest_group(profile)}, the profile uses {profile.group_chirps}")
    if refused.violations() != ["G x GROUP_COUNT differs from T x L"]:
        errors.append(f"refused profile breaks {refused.violations()}")
    report(errors, "profile setup")

    await load_window(env, 1, profile.points, errors)
    await commit_profile(env, profile)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE | rp.IRQ_CHIRP_DROP | rp.IRQ_CONFIG_ERROR)
    await env.enable()

    # Play two frames with no gap between them
    events = frame(env.rng, profile, spacing=LOAD_60_SPACING, chirp_gap=LOAD_60_CHIRP_GAP)
    events += frame(env.rng, profile, first_delay=BACK_TO_BACK_DELAY, first_chirp_delay=FIRST_CHIRP_DELAY,
                    spacing=LOAD_60_SPACING, chirp_gap=LOAD_60_CHIRP_GAP)
    env.progress(f"two frames of {profile.positions} chirps, valids {LOAD_60_SPACING} cycles apart")
    await env.run(events)
    await wait_frames_done(env, 2, 200_000, "frames 0 and 1")
    stored, dropped = model_sums(env)
    env.progress(f"model: {stored} chirps stored, {dropped} dropped")
    errors += await check_all(env, "frames 0 and 1")
    await expect_register(env, rp.REG_CHIRPS_DROPPED, 0, "CHIRPS_DROPPED", errors)
    await expect_register(env, rp.REG_CHIRPS_STORED, 2 * profile.positions, "CHIRPS_STORED", errors)
    await expect_register(env, rp.REG_FRAMES_DONE, 2, "FRAMES_DONE", errors)
    report(errors, "60 % load, back to back")

    # Refuse a G that does not divide T x L and keep the profile
    env.progress(f"committing G = {refused.group_chirps}, GROUP_COUNT = {refused.group_count}")
    await env.set_profile(refused)
    await env.run(frame(env.rng, profile, positions=REFUSED_FRAME_CHIRPS) + [EndFrame()])
    await wait_frames_done(env, 3, 100_000, "frame 2")
    errors = []
    if env.model.frames[2].profile != profile:
        errors.append("model did not keep the profile of frame 1")
    expected_status = rp.IRQ_FRAME_DONE | rp.IRQ_CHIRP_DROP | rp.IRQ_CONFIG_ERROR
    expected_status |= env.model.irq_status & rp.IRQ_FFT_OVERFLOW
    if env.model.irq_status != expected_status:
        errors.append(f"model IRQ_STATUS {env.model.irq_status:#x}, expected {expected_status:#x}")
    errors += await check_all(env, "frame 2", expected_status)
    await expect_register(env, rp.REG_CONFIG_ERRORS, 1, "CONFIG_ERRORS", errors)
    await expect_register(env, rp.REG_COMMIT, 0, "COMMIT", errors)
    await expect_register(env, rp.REG_CHIRPS_DROPPED, profile.positions - REFUSED_FRAME_CHIRPS, "CHIRPS_DROPPED",
                          errors)
    await expect_register(env, rp.REG_DROP_CAUSE, 1 << ingest.CAUSE_MISSING, "DROP_CAUSE", errors)
    env.stop_watchdog()
    report(errors, "G not dividing T x L")


@cocotb.test()
async def test_short_last_group_60_percent(dut):
    """R = 12, N = 256, T = 3, L = 16 at 60 % load, G = 4, two frames back to back, then G = 5 refused."""
    await run_60_percent(dut, LOAD_60, "review_60")


@cocotb.test()
async def test_chirp_and_frame_ends(dut):
    """G = 1: extra valids kept, short last chirp, early frame-start, END_FRAME with and without a partial chirp."""
    env = TopEnv(dut, seed_for("review_ends"))
    await env.reset()
    env.start_watchdog(frame_budget(ONE_CHIRP, 5), "chirp and frame ends")
    profile = ONE_CHIRP
    points = profile.points
    errors = []
    await load_window(env, 1, points, errors)
    await commit_profile(env, profile)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()

    # Frame 0: extra valids, the last chirp among them
    special = {position: {"valids": points + extra} for position, extra in EXTRA_VALIDS.items()}
    env.progress(f"frame 0: {sum(EXTRA_VALIDS.values())} extra valids on positions {sorted(EXTRA_VALIDS)}")
    await env.run(frame(env.rng, profile, special=special))
    await wait_frames_done(env, 1, 100_000, "frame 0")
    errors += await check_all(env, "frame 0")
    await expect_register(env, rp.REG_EXTRA_SAMPLES, sum(EXTRA_VALIDS.values()), "EXTRA_SAMPLES", errors)
    await expect_register(env, rp.REG_CHIRPS_STORED, profile.positions, "CHIRPS_STORED", errors)
    await expect_register(env, rp.REG_CHIRPS_DROPPED, 0, "CHIRPS_DROPPED", errors)
    report(errors, "extra valids")
    checkpoint(env)

    # Frames 1 to 3: short last chirp, early frame-start, END_FRAME
    last = profile.positions - 1
    events = frame(env.rng, profile, special={last: {"valids": points - 1}})
    events += frame(env.rng, profile, positions=EARLY_START_POSITIONS, first_delay=30)
    events += frame(env.rng, profile, positions=END_FRAME_POSITIONS, first_delay=30)
    events.append(EndFrame())
    env.progress(f"frame 1 ends on a chirp of {points - 1} valids, frame 2 after {EARLY_START_POSITIONS} chirps, "
                 f"frame 3 by END_FRAME after {END_FRAME_POSITIONS}")
    await env.run(events)
    await wait_frames_done(env, 4, 100_000, "frames 1 to 3")
    errors = await check_all(env, "frames 1 to 3")
    dropped = 1 + (profile.positions - EARLY_START_POSITIONS) + (profile.positions - END_FRAME_POSITIONS)
    await expect_register(env, rp.REG_CHIRPS_DROPPED, dropped, "CHIRPS_DROPPED", errors)
    cause = 1 << ingest.CAUSE_SHORT | 1 << ingest.CAUSE_MISSING
    await expect_register(env, rp.REG_DROP_CAUSE, cause, "DROP_CAUSE", errors)
    await expect_register(env, rp.REG_FRAMES_DONE, 4, "FRAMES_DONE", errors)
    status = await env.read(rp.REG_STATUS)
    if status & 1:
        errors.append(f"STATUS {status:#x}: RANGE_ACTIVE set after END_FRAME")
    report(errors, "short chirp, early frame-start, END_FRAME")
    checkpoint(env)

    # Frame 4: END_FRAME while a chirp lacks its last valids
    special = {PARTIAL_POSITIONS: {"valids": points - PARTIAL_MISSING_VALIDS}}
    events = frame(env.rng, profile, positions=PARTIAL_POSITIONS + 1, special=special) + [EndFrame()]
    env.progress(f"frame 4: END_FRAME after {PARTIAL_POSITIONS} chirps and one of {points - PARTIAL_MISSING_VALIDS} "
                 "valids")
    await env.run(events)
    await wait_frames_done(env, 5, 100_000, "frame 4")
    errors = await check_all(env, "frame 4")
    dropped += 1 + profile.positions - PARTIAL_POSITIONS - 1
    await expect_register(env, rp.REG_CHIRPS_DROPPED, dropped, "CHIRPS_DROPPED", errors)
    await expect_register(env, rp.REG_CHIRPS_STORED, 2 * profile.positions - 1 + EARLY_START_POSITIONS
                          + END_FRAME_POSITIONS + PARTIAL_POSITIONS, "CHIRPS_STORED", errors)
    env.stop_watchdog()
    report(errors, "END_FRAME on a partial chirp")


@cocotb.test()
async def test_shadow_and_commit_rules(dut):
    """A shadow write clears COMMIT, the kept profile's bank refuses writes, the other bank is taken on commit."""
    env = TopEnv(dut, seed_for("review_shadow"))
    await env.reset()
    env.start_watchdog(frame_budget(KEPT, 3) + 40_000, "shadow and commit")
    errors = []

    # Frame 0 with the kept profile
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 1, "BANK_BUSY after reset", errors)
    await load_window(env, 1, KEPT.points, errors)
    await commit_profile(env, KEPT)
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 0x3, "BANK_BUSY with bank 1 pending", errors)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()
    env.progress("frame 0")
    await env.run(frame(env.rng, KEPT))
    await wait_frames_done(env, 1, 100_000, "frame 0")
    errors += await check_all(env, "frame 0")
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 0x2, "BANK_BUSY with bank 1 kept", errors)
    report(errors, "frame 0")

    # Commit the next profile, then clear the commit with one more shadow write
    errors = []
    await load_window(env, 0, NEXT.points, errors)
    await commit_profile(env, NEXT)
    await expect_register(env, rp.REG_COMMIT, 1, "COMMIT after the commit", errors)
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 0x3, "BANK_BUSY with bank 0 pending", errors)
    _, slave_error = await env.access(window_address(0, PROBE_ENTRIES[0]), 0x155)
    if not slave_error:
        errors.append("write to range window bank 0, named by the pending commit, without PSLVERR")
    schedule = dict(NEXT.registers())[rp.REG_RANGE_SCHEDULE]
    await env.write(rp.REG_RANGE_SCHEDULE, schedule)
    env.model.shadow_write()
    env.progress("shadow write after COMMIT")
    await expect_register(env, rp.REG_COMMIT, 0, "COMMIT after a shadow write", errors)
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 0x2, "BANK_BUSY after the commit cleared",
                          errors)

    # Frame 1 keeps the profile of frame 0
    env.progress("frame 1, no commit pending")
    await env.run(frame(env.rng, KEPT))
    await wait_frames_done(env, 2, 100_000, "frame 1")
    if env.model.frames[1].profile != KEPT:
        errors.append("model did not keep the profile of frame 0")
    errors += await check_all(env, "frame 1")
    report(errors, "shadow write clears the commit")

    # Write the kept profile's bank, then the other bank
    errors = []
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 0x2, "BANK_BUSY with bank 1 kept", errors)
    for index in PROBE_ENTRIES:
        value = env.tables[1][index] ^ 0x2AAAA
        _, slave_error = await env.access(window_address(1, index), value)
        if not slave_error:
            errors.append(f"write to entry {index} of kept range window bank 1 without PSLVERR")
        seen = await env.read(window_address(1, index))
        if seen != env.tables[1][index]:
            errors.append(f"entry {index} of bank 1 reads {seen:#x} after a refused write, "
                          f"expected {env.tables[1][index]:#x}")
    await load_window(env, 0, NEXT.points, errors)
    for index in PROBE_ENTRIES:
        seen = await env.read(window_address(0, index))
        if seen != env.tables[0][index]:
            errors.append(f"entry {index} of bank 0 reads {seen:#x}, expected {env.tables[0][index]:#x}")
    await commit_profile(env, NEXT)

    # Frame 2 takes the new profile and bank
    env.progress("frame 2 with the new profile")
    await env.run(frame(env.rng, NEXT))
    await wait_frames_done(env, 3, 100_000, "frame 2")
    if env.model.frames[2].profile != NEXT:
        errors.append("model did not take the committed profile")
    errors += await check_all(env, "frame 2")
    await expect_register(env, rp.REG_BANK_BUSY, BUSY_OTHER_TABLES | 0x1, "BANK_BUSY with bank 0 kept", errors)
    await expect_register(env, rp.REG_FRAME_NUMBER, 2, "FRAME_NUMBER", errors)
    env.stop_watchdog()
    report(errors, "commit to the free bank")


@cocotb.test()
async def test_ignored_chirp_starts(dut):
    """Chirp-starts outside a frame and beyond T x L are counted, their valids discarded, and the next frame is exact."""
    env = TopEnv(dut, seed_for("review_ignored"))
    await env.reset()
    profile = SHORT_FRAME
    points = profile.points
    env.start_watchdog(frame_budget(profile, 2) + 20_000, "ignored chirp-starts")
    errors = []
    await load_window(env, 1, points, errors)
    await commit_profile(env, profile)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()

    # Give each ignored chirp the mean of the chirp before it, so its effect on DC removal does not matter
    zero_mean = np.zeros((2, ingest.NUM_LANES), dtype=np.int64)
    shared_mean = env.rng.integers(-2000, 2000, (2, ingest.NUM_LANES))
    last = profile.positions - 1
    events = [ChirpStart(sparse_chirp(env.rng, 0, points, exact_mean=zero_mean), 40)]
    events += frame(env.rng, profile, special={last: {"exact_mean": shared_mean}})
    events.append(ChirpStart(sparse_chirp(env.rng, 0, points, exact_mean=shared_mean), 40))
    events += frame(env.rng, profile, first_delay=30)
    env.progress("one chirp before the first frame-start, one beyond T x L, then a second frame")
    await env.run(events)
    await wait_frames_done(env, 2, 100_000, "frames 0 and 1")
    errors += await check_all(env, "frames 0 and 1")
    await expect_register(env, rp.REG_EXTRA_CHIRPS, IGNORED_CHIRPS, "EXTRA_CHIRPS", errors)
    await expect_register(env, rp.REG_EXTRA_SAMPLES, IGNORED_CHIRPS * points, "EXTRA_SAMPLES", errors)
    await expect_register(env, rp.REG_CHIRPS_STORED, 2 * profile.positions, "CHIRPS_STORED", errors)
    env.stop_watchdog()
    report(errors, "ignored chirp-starts")


async def start_race(env, label):
    """Run frame 0 with the old profile."""
    env.start_watchdog(frame_budget(RACE_OLD, 3) + 20_000, label)
    errors = []
    await load_window(env, 1, RACE_OLD.points, errors)
    await commit_profile(env, RACE_OLD)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()
    env.progress("frame 0 with the old profile")
    await env.run(frame(env.rng, RACE_OLD))
    await wait_frames_done(env, 1, 100_000, "frame 0")
    return errors


async def race_frame(env, profile, address, value, errors):
    """Play a frame whose frame-start meets an APB write."""
    events = frame(env.rng, profile, first_delay=RACE_FRAME_DELAY)
    writer = cocotb.start_soon(write_with_frame_start(env, address, value, errors))
    await env.run(events)
    await writer


async def finish_race(env, profiles, errors, label):
    """Run a last frame on a plain commit and compare every frame."""
    await env.write(rp.REG_COMMIT, 1)
    env.model.commit(profiles[-1])
    await env.run(frame(env.rng, profiles[-1]))
    await wait_frames_done(env, len(profiles), 100_000, f"frame {len(profiles) - 1}")
    if [result.profile for result in env.model.frames] != profiles:
        errors.append("model frames do not follow the intended profiles")
    errors += await check_all(env, f"frames 0 to {len(profiles) - 1}")
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_commit_meets_frame_start(dut):
    """COMMIT written in the frame-start cycle is not taken by that frame and stays pending."""
    env = TopEnv(dut, seed_for("review_race_commit"))
    await env.reset()
    errors = await start_race(env, "COMMIT meeting a frame-start")
    for address, value in RACE_NEW.registers():
        await env.write(address, value)
    env.model.shadow_write()
    env.progress("frame 1 meets the COMMIT write")
    await race_frame(env, RACE_OLD, rp.REG_COMMIT, 1, errors)
    env.model.commit(RACE_NEW)
    await wait_frames_done(env, 2, 100_000, "frame 1")
    await expect_register(env, rp.REG_COMMIT, 1, "COMMIT after the frame-start that met it", errors)
    env.progress("frame 2 takes the pending commit")
    await env.run(frame(env.rng, RACE_NEW))
    await wait_frames_done(env, 3, 100_000, "frame 2")
    if [result.profile for result in env.model.frames] != [RACE_OLD, RACE_OLD, RACE_NEW]:
        errors.append("model frames do not follow the intended profiles")
    errors += await check_all(env, "frames 0 to 2")
    env.stop_watchdog()
    report(errors, "COMMIT meeting a frame-start")


@cocotb.test()
async def test_shadow_write_meets_frame_start(dut):
    """A shadow write in the frame-start cycle does not stop that frame taking the pending commit."""
    env = TopEnv(dut, seed_for("review_race_shadow"))
    await env.reset()
    errors = await start_race(env, "shadow write meeting a frame-start")
    await env.set_profile(RACE_NEW)
    late_bins = dict(RACE_LATE.registers())[rp.REG_RANGE_BINS]
    env.progress("frame 1 takes the commit while RANGE_BINS is rewritten")
    await race_frame(env, RACE_NEW, rp.REG_RANGE_BINS, late_bins, errors)
    env.model.shadow_write()
    await wait_frames_done(env, 2, 100_000, "frame 1")
    await expect_register(env, rp.REG_COMMIT, 0, "COMMIT after the frame-start took it", errors)
    await expect_register(env, rp.REG_RANGE_BINS, late_bins, "RANGE_BINS shadow", errors)
    env.progress("frame 2 takes the rewritten bins on a plain commit")
    await finish_race(env, [RACE_OLD, RACE_NEW, RACE_LATE], errors, "shadow write meeting a frame-start")
