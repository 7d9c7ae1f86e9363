"""Mode changes between range-only frames"""

import cocotb

from mrs_model import range_path as rp
from sequence_env import wait_record, write_all
from top_env import (CUBE_BASES, ChirpStart, FrameStart, TopEnv, apply_events, frame_budget, player_records,
                     radar_chirp, report, seed_for, window_table)

POLL_CYCLES = 64
FRAMES = 4
BUSY_OTHER_TABLES = 0x1110
FRAME_GAP = 30
HOST_START_FRACTION = 0.4
OTHER_BASES = (0x0030_0000, 0x0070_0000, 0x00B0_0000)

WIDE = rp.Profile(
    lane_mask=0x0F00,
    log_size=9,
    tx_slots=1,
    log_loops=4,
    bin_start=16,
    bin_count=256,
    group_chirps=8,
    group_count=2,
    range_schedule=(0, 0, 0, 0, 0, 1, 1),
    range_out_shift=6,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

NARROW = rp.Profile(
    lane_mask=0xA5A5,
    log_size=7,
    tx_slots=2,
    log_loops=5,
    bin_start=0,
    bin_count=128,
    group_chirps=16,
    group_count=4,
    range_schedule=(0, 0, 0, 0, 0, 0, 1),
    range_out_shift=8,
    range_window_bank=0,
    post_enable=False,
    range_cube_bases=OTHER_BASES,
)

PROFILES = [WIDE, NARROW] * (FRAMES // 2)


def window_address(bank, index):
    return 0x4000 + 0x2000 * bank + 4 * index


def frame(rng, profile, first_delay):
    events = [FrameStart(first_delay)]
    for position in range(profile.positions):
        chirp = radar_chirp(rng, position % profile.tx_slots, profile.points)
        events.append(ChirpStart(chirp, int(rng.integers(20, 60))))
    return events


async def wait_counter(env, address, count, cycles, label):
    start = env.cycles()
    while True:
        value = await env.read(address)
        if value >= count:
            return value
        if env.cycles() - start > cycles:
            raise AssertionError(f"{label}: {value} after {cycles} cycles, expected {count}")
        await env.clock_cycles(POLL_CYCLES)


async def host(env, tables, start_records, errors):
    """During each frame, load the next frame's window bank, write its shadows and commit."""
    while not int(env.dut.player_busy.value):
        await env.clock_cycles(1)
    for number in range(FRAMES - 1):
        current, upcoming = PROFILES[number], PROFILES[number + 1]
        frame_start, next_start = start_records[number], start_records[number + 1]
        await wait_record(env, frame_start + int(HOST_START_FRACTION * (next_start - frame_start)), POLL_CYCLES)
        label = f"during frame {number}"

        # Wait for the previous frame, whose bank is loaded next
        if number > 0:
            await wait_counter(env, rp.REG_FRAMES_DONE, number, 50_000, f"{label}, FRAMES_DONE")
        busy = await env.read(rp.REG_BANK_BUSY)
        if busy != BUSY_OTHER_TABLES | 1 << current.range_window_bank:
            errors.append(f"{label}: BANK_BUSY {busy:#x} before the commit")

        # Load the next bank, write the shadows and commit
        bank = upcoming.range_window_bank
        points = upcoming.points
        writes = [(window_address(bank, index), tables[number + 1][index]) for index in range(points // 2)]
        await write_all(env, writes, f"{label}, window bank {bank}", errors)
        await write_all(env, upcoming.registers(), f"{label}, shadow registers", errors)
        await write_all(env, [(rp.REG_COMMIT, 1)], f"{label}, COMMIT", errors)
        pending = await env.read(rp.REG_COMMIT)
        busy = await env.read(rp.REG_BANK_BUSY)
        index = int(env.dut.player_index.value)
        env.progress(f"{label}: committed {upcoming.points} points with bank {bank} at record {index}, "
                     f"next frame-start at record {next_start}")
        if pending != 1:
            errors.append(f"{label}: COMMIT {pending} after the commit")
        if busy != BUSY_OTHER_TABLES | 0x3:
            errors.append(f"{label}: BANK_BUSY {busy:#x} after the commit")
        if index >= next_start:
            errors.append(f"{label}: host finished after the next frame-start, the test needs a longer frame")


@cocotb.test()
async def test_mode_change(dut):
    """WIDE and NARROW profiles alternate over four frames, each committed during the frame before."""
    env = TopEnv(dut, seed_for("mode_change"))
    await env.reset()
    budget = sum(frame_budget(profile) for profile in PROFILES)
    env.start_watchdog(budget, "mode change")
    errors = []

    # Build the stimulus and one window table per frame
    frames = [frame(env.rng, profile, 64 if number == 0 else FRAME_GAP) for number, profile in enumerate(PROFILES)]
    tables = [window_table(env.rng, profile.points) for profile in PROFILES]
    start_records = [0]
    for events in frames:
        start_records.append(start_records[-1] + len(player_records(events)))

    # Run the model with each frame's profile and table committed before its frame-start
    for number, profile in enumerate(PROFILES):
        env.tables[profile.range_window_bank] = tables[number]
        env.model.shadow_write()
        env.model.commit(profile)
        apply_events(env.model, frames[number])
    env.progress(f"model: {sum(len(result.stored) for result in env.model.frames)} chirps stored in {FRAMES} frames")

    # Load and commit the first profile
    first = PROFILES[0]
    writes = [(window_address(first.range_window_bank, index), tables[0][index]) for index in range(first.points // 2)]
    await write_all(env, writes, "first window bank", errors)
    await write_all(env, first.registers() + [(rp.REG_COMMIT, 1)], "first profile", errors)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()

    # Play every frame while the host commits the next profile
    env.progress(f"playing {FRAMES} frames, profiles alternating")
    host_task = cocotb.start_soon(host(env, tables, start_records, errors))
    await env.play_segment([event for events in frames for event in events])
    await host_task
    await wait_counter(env, rp.REG_FRAMES_DONE, FRAMES, 100_000, "FRAMES_DONE")

    # Check the cubes, counters and state
    errors += env.check_memory()
    errors += await env.check_counters()
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != env.model.irq_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {env.model.irq_status:#x}")
    number = await env.read(rp.REG_FRAME_NUMBER)
    if number != FRAMES - 1:
        errors.append(f"FRAME_NUMBER {number}, expected {FRAMES - 1}")
    busy = await env.read(rp.REG_BANK_BUSY)
    if busy != BUSY_OTHER_TABLES | 1 << PROFILES[-1].range_window_bank:
        errors.append(f"BANK_BUSY {busy:#x} after the last frame")
    for result in env.model.frames:
        env.progress(f"frame {result.number}: {result.profile.points} points, base {result.base:#x}, "
                     f"{len(result.tiles)} tiles")
    env.stop_watchdog()
    report(errors, "mode change")
