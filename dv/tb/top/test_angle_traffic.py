"""Angle pass under write stalls and with its tables rewritten frame by frame"""

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from angle_env import READ_LATENCY_CYCLES, angle_profile, log_angle, random_calibration, range_load
from frame_env import (DOPPLER_CUBE_BASE, LIST_BASES, FrameEnv, check_frames, expected_irq, long_stalls, post_budget,
                       random_targets, scene_chirps)
from mrs_model import angle as angle_model
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from sequence_env import model_sequence, wait_done_or_idle, wait_record
from test_angle_load import CHIRP_DELAY, FIRST_GAP, load_case, play_dense, play_following, start_dense
from top_env import ChirpStart, FrameStart, player_records, report, seed_for

# A dense frame of eight lanes and about 120 detections, then a frame of 16 lanes at 80 % range load
# during its angle pass. Both range-Doppler cubes hold 4,096 elements, so the nth write of a beat is
# the nth frame's.
SIXTEEN_LANES = load_case(log_size=6, log_loops=4, bin_count=32, next_log_loops=4, minimum_records=100)
STALL_CASE = replace(SIXTEEN_LANES, dense=replace(SIXTEEN_LANES.dense, lane_mask=0x00FF))
DENSE_GAP = 10
NEXT_GAP = 10
STALL_CYCLES = (100, 250)
OPENING_CYCLES = (20, 60)

# Frames with the same profile apart from the banks they name, bank 0 once the reset profile has gone
# and bank 1 again once frame 0 is done. Post-processing of such a frame takes about 22,000 cycles, so
# chirps 200 to 300 cycles apart keep two frames live at a time and no frame is aborted.
TABLE_BASE = angle_profile(log_size=5, bin_start=4, bin_count=16, range_window_enable=False,
                           doppler_window_enable=False)
TABLE_BANKS = (1, 2, 0, 1)
TABLE_CHIRP_GAP = (200, 300)
TABLE_TARGETS = 3
TABLE_SNR_DB = (22.0, 28.0)
HOST_START = 0.15
BANK_POLLS = 40
CALIBRATION_BUSY_SHIFT = 8
ARRAY_MAP_BUSY_SHIFT = 12


class StallMonitor:
    """Longest run of cycles with AWVALID or WVALID held against a low ready, and the stalled record writes."""

    def __init__(self, dut, list_base):
        self.dut = dut
        self.list_base = list_base
        self.longest = {"aw": 0, "w": 0}
        self.stalled = {"aw": 0, "w": 0}
        self.record_cycles = 0
        self.records = set()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.dut
        runs = {"aw": 0, "w": 0}
        while True:
            await FallingEdge(dut.clk)
            for name, valid, ready in (("aw", dut.axi_awvalid, dut.axi_awready), ("w", dut.axi_wvalid, dut.axi_wready)):
                if int(valid.value) and not int(ready.value):
                    runs[name] += 1
                    self.stalled[name] += 1
                    self.longest[name] = max(self.longest[name], runs[name])
                else:
                    runs[name] = 0

            # Count the cycles in which a record write of the list waits on AW
            if int(dut.axi_awvalid.value) and not int(dut.axi_awready.value):
                offset = int(dut.axi_awaddr.value) - self.list_base
                if 0 < offset <= det.MAX_DETECTIONS * fm.BEAT_BYTES:
                    self.record_cycles += 1
                    self.records.add(offset)


@cocotb.test()
async def test_angle_write_stalls(dut):
    """AW and W stalling for 100 to 250 cycles at a time through the angle pass with 1 us reads, no chirp dropped."""
    case = STALL_CASE
    label = "angle write stalls"
    budget = post_budget(case.dense) + post_budget(case.following) + 200_000
    env, angle_bus, array_map = await start_dense(dut, case, "angle_write_stalls", label, budget)

    # Frame 0: a target every other bin in range and Doppler
    errors = []
    angle_start, records = await play_dense(env, case, angle_bus, array_map, DENSE_GAP, errors)

    # Stall AW and W from the first gather on, and play frame 1 during the angle pass
    env.memory.aw_channel.set_pause_generator(long_stalls(env.pause_rng, STALL_CYCLES, OPENING_CYCLES))
    env.memory.w_channel.set_pause_generator(long_stalls(env.pause_rng, STALL_CYCLES, OPENING_CYCLES))
    stalls = StallMonitor(dut, env.result(0).list_base)
    env.progress(f"angle pass of frame 0 started at cycle {angle_start}; AW and W now stall for {STALL_CYCLES[0]} "
                 f"to {STALL_CYCLES[1]} cycles with openings of {OPENING_CYCLES[0]} to {OPENING_CYCLES[1]}, and frame "
                 f"1 runs range at {100 * range_load(case.following, NEXT_GAP, CHIRP_DELAY, FIRST_GAP):.1f} % load")
    range_end = await play_following(env, case, array_map, NEXT_GAP)

    # Stop the stalls once frame 0's list is out, then let frame 1 finish
    await env.wait_frames_done(1, budget, "frame 0")
    stalls.stop()
    for channel in (env.memory.aw_channel, env.memory.w_channel):
        channel.clear_pause_generator()
        channel.pause = False
    await env.wait_frames_done(2, budget, label)

    # Check both frames bit-exact, then the drops and the stalls seen by the angle pass
    errors += await check_frames(env, [0, 1], 0, irq_numbers=[0])
    log_angle(env, 0)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0, 1]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0, 1]):#x}")
    dropped = await env.read(rp.REG_CHIRPS_DROPPED)
    env.progress(f"CHIRPS_DROPPED {dropped}; frame 1's chirps ended at cycle {range_end}")
    if dropped:
        errors.append(f"CHIRPS_DROPPED {dropped}, expected 0")
    rate, span = angle_bus.throughput(angle_start, records)
    if rate is None:
        errors.append(f"angle pass not measured: {len(angle_bus.records)} record writes seen")
    else:
        env.progress(f"angle pass under stalls: {records} detections in {span} cycles, {rate:.2f} detections per "
                     f"microsecond")
    env.progress(f"longest AWVALID stall {stalls.longest['aw']} cycles, longest WVALID stall {stalls.longest['w']} "
                 f"cycles, {stalls.stalled['aw']} and {stalls.stalled['w']} stalled cycles in all")
    env.progress(f"{len(stalls.records)} of frame 0's {records} record writes waited on AW, "
                 f"{stalls.record_cycles} cycles in all")
    if stalls.longest["aw"] < STALL_CYCLES[0] or stalls.longest["w"] < STALL_CYCLES[0]:
        errors.append(f"stimulus: no AW or W stall of {STALL_CYCLES[0]} cycles was met by a waiting write")
    if not stalls.records:
        errors.append("stimulus: no record write of frame 0 met an AW stall")
    angle_bus.stop()
    env.stop_watchdog()
    report(errors, label)


# ---------------------------------------------------------------------------
# Tables rewritten under traffic


def table_maps():
    """Return one array map per frame, each placing the 8 channels differently."""
    maps = []
    layouts = (
        lambda v: (v, 0),
        lambda v: (v % 4, v // 4),
        lambda v: (v % 2, 2 * (v // 2)),
        lambda v: ((v + 3) % 8, 1),
    )
    for layout in layouts:
        words = [0] * angle_model.MAX_CHANNELS
        for channel in range(TABLE_BASE.channels):
            column, row = layout(channel)
            words[channel] = angle_model.array_map_word(True, column, row)
        maps.append(words)
    return maps


def bank_tables(bank, calibration, array_map):
    return {"calibration": {bank: calibration}, "array_map": {bank: array_map}}


def busy_bits(bank):
    return 1 << (CALIBRATION_BUSY_SHIFT + bank) | 1 << (ARRAY_MAP_BUSY_SHIFT + bank)


async def refused_write(env, address, value, label, errors):
    """Write to a busy bank, expect PSLVERR, and check that the entry kept its value."""
    before = await env.read(address)
    _, slave_error = await env.access(address, value)
    after = await env.read(address)
    if not slave_error:
        errors.append(f"{label}: write of {value:#010x} to {address:#06x} returned no PSLVERR")
    if after != before:
        errors.append(f"{label}: entry {address:#06x} changed from {before:#010x} to {after:#010x}")
    return slave_error and after == before


async def wait_bank_free(env, bank, label, errors):
    """Poll BANK_BUSY until both angle tables of a bank are free, and return every (cycle, busy) seen."""
    polls = []
    for _ in range(BANK_POLLS):
        busy = await env.read(rp.REG_BANK_BUSY)
        polls.append((env.cycles(), bool(busy & busy_bits(bank))))
        if not polls[-1][1]:
            return busy, polls
        await env.clock_cycles(256)
    errors.append(f"{label}: bank {bank} still busy after {BANK_POLLS} polls, BANK_BUSY {busy:#06x}")
    return busy, polls


def first_gather(env, number):
    """Return the cycle of a frame's first gather read, counting the gathers of the frames before it."""
    gathers = [cycle for _, cycle, address in env.bus.ar_log if DOPPLER_CUBE_BASE <= address < LIST_BASES[0]]
    before = sum(len(env.result(other).gather_bursts) for other in range(number))
    return gathers[before] if before < len(gathers) else None


def check_release(env, label, bank, number, polls, errors):
    """Check that a bank stayed busy through the angle pass of the frame that named it before."""
    gather = first_gather(env, number)
    first, last, header = list_writes(env, number)
    inside = [(cycle, busy) for cycle, busy in polls
              if gather is not None and gather < cycle and (first is None or cycle < first)]
    env.progress(f"{label}: bank {bank} seen free at cycle {polls[-1][0]}; frame {number}, which named it, "
                 f"gathered from cycle {gather}, wrote its records from {first} to {last} and its header at "
                 f"{header}; {len(inside)} polls fell between its first gather and its first record")
    for cycle, busy in inside:
        if not busy:
            errors.append(f"{label}: bank {bank} free at cycle {cycle}, during frame {number}'s angle pass")


def list_writes(env, number):
    """Return the cycles of the first and the last record write and of the header write of a frame's list."""
    found = env.result(number)
    records = set(found.record_addresses())
    cycles = [cycle for cycle, address in env.bus.aw if address in records]
    header = [cycle for cycle, address in env.bus.aw if address == found.list_base and cycle > max(cycles, default=0)]
    return min(cycles, default=None), max(cycles, default=None), header[0] if header else None


async def rewrite_tables(env, profiles, tables, start_records, errors):
    """During each frame, check its own bank busy, load the next frame's bank and commit its profile."""
    while not int(env.dut.player_busy.value):
        await env.clock_cycles(1)
    refusals = 0
    for number in range(len(profiles) - 1):
        frame_start, next_start = start_records[number], start_records[number + 1]
        await wait_record(env, frame_start + int(HOST_START * (next_start - frame_start)))
        label = f"during frame {number}"
        current, upcoming = profiles[number], profiles[number + 1]
        calibration, array_map = tables[number + 1]

        # The frame's own banks are busy, so writes to them are refused
        busy = await env.read(rp.REG_BANK_BUSY)
        if busy & busy_bits(current.calibration_bank) != busy_bits(current.calibration_bank):
            errors.append(f"{label}: BANK_BUSY {busy:#06x} does not show bank {current.calibration_bank} busy")
        old_calibration, old_map = tables[number]
        refusals += await refused_write(env, fm.calibration_address(current.calibration_bank, 0),
                                        old_calibration[0] ^ 0x4000_4000, f"{label}, own calibration", errors)
        refusals += await refused_write(env, fm.array_map_address(current.array_map_bank, 1),
                                        old_map[1] ^ angle_model.MAP_ENABLE, f"{label}, own array map", errors)

        # The previous frame's banks are busy while its Doppler pass has not ended
        if number > 0:
            previous = profiles[number - 1]
            doppler_beats = sum(1 for _, address in env.bus.aw if DOPPLER_CUBE_BASE <= address < LIST_BASES[0])
            if doppler_beats < number * previous.cube_bytes() // fm.BEAT_BYTES:
                busy = await env.read(rp.REG_BANK_BUSY)
                if busy & busy_bits(previous.calibration_bank) != busy_bits(previous.calibration_bank):
                    errors.append(f"{label}: BANK_BUSY {busy:#06x} does not show frame {number - 1}'s bank "
                                  f"{previous.calibration_bank} busy")
                refusals += await refused_write(env, fm.array_map_address(previous.array_map_bank, 0),
                                                tables[number - 1][1][0] ^ angle_model.MAP_ENABLE,
                                                f"{label}, frame {number - 1}'s array map", errors)
            else:
                env.progress(f"{label}: frame {number - 1}'s Doppler pass has ended, its banks are not checked")

        # Load the next bank once it is free, then commit
        free, polls = await wait_bank_free(env, upcoming.calibration_bank, label, errors)
        earlier = [other for other in range(number) if profiles[other].calibration_bank == upcoming.calibration_bank]
        if earlier:
            check_release(env, label, upcoming.calibration_bank, earlier[-1], polls, errors)
        for channel in range(angle_model.MAX_CHANNELS):
            await env.write(fm.calibration_address(upcoming.calibration_bank, channel), calibration[channel])
            await env.write(fm.array_map_address(upcoming.array_map_bank, channel), array_map[channel])
        for address, value in upcoming.registers():
            await env.write(address, value)
        await env.write(rp.REG_COMMIT, 1)
        pending = await env.read(rp.REG_COMMIT)
        busy = await env.read(rp.REG_BANK_BUSY)
        if pending != 1:
            errors.append(f"{label}: COMMIT {pending} after the commit")
        if busy & busy_bits(upcoming.calibration_bank) != busy_bits(upcoming.calibration_bank):
            errors.append(f"{label}: BANK_BUSY {busy:#06x} does not show the committed bank "
                          f"{upcoming.calibration_bank} busy")

        # The committed bank is now busy too
        refusals += await refused_write(env, fm.calibration_address(upcoming.calibration_bank, 2),
                                        calibration[2] ^ 0x0100_0100, f"{label}, committed calibration", errors)
        index = int(env.dut.player_index.value)
        env.progress(f"{label}: bank {upcoming.calibration_bank} free after {len(polls) - 1} polls (BANK_BUSY "
                     f"{free:#06x}), loaded and committed for frame {number + 1} at record {index}, next frame-start "
                     f"at record {next_start}, BANK_BUSY now {busy:#06x}")
        if index >= next_start:
            errors.append(f"{label}: the host finished after the next frame-start, the frame is too short")
    env.progress(f"{refusals} writes to busy banks refused with PSLVERR and left unchanged")


def other_tables_differ(env, profiles, tables, number):
    """Return how many records of a frame would differ with the previous or the next frame's tables."""
    found = env.result(number)
    profile = profiles[number]
    changed = 0
    for other in (number - 1, number + 1):
        if 0 <= other < len(profiles):
            calibration, array_map = tables[other]
            _, results = fm.angle_pass(profile, found.records, found.doppler_i, found.doppler_q,
                                       bank_tables(profile.calibration_bank, calibration, array_map))
            changed += sum(result.word != word for result, word in zip(results, found.records))
    return changed


@cocotb.test()
async def test_angle_tables_rewritten(dut):
    """Four frames back to back, each frame loading the next frame's calibration and array map and committing."""
    await run_tables(dut, "angle tables rewritten")


async def run_tables(dut, label):
    env = FrameEnv(dut, seed_for("angle_tables_rewritten"))
    await env.reset()
    profiles = [replace(TABLE_BASE, calibration_bank=bank, array_map_bank=bank) for bank in TABLE_BANKS]
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), label)
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    maps = table_maps()
    tables = [(random_calibration(env.rng), maps[number]) for number in range(len(profiles))]

    # Build every frame and its expected results with its own tables
    frames = []
    for number, profile in enumerate(profiles):
        targets = random_targets(env.rng, profile, TABLE_TARGETS, TABLE_SNR_DB)
        chirps = scene_chirps(env.rng, profile, targets, array_map=tables[number][1])
        frames.append([FrameStart(64 if number == 0 else 40)]
                      + [ChirpStart(chirp, int(env.rng.integers(*TABLE_CHIRP_GAP))) for chirp in chirps])
        env.progress(f"frame {number}: bank {profile.calibration_bank}, rows "
                     f"{angle_model.populated_rows(tables[number][1])}, targets "
                     + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}" for t in targets))
    model_sequence(env, profiles, frames, None, [None] * len(profiles), [tuple(table) for table in tables])
    errors = []
    for number in range(len(profiles)):
        changed = other_tables_differ(env, profiles, tables, number)
        env.progress(f"frame {number}: {len(env.result(number).records)} records, {changed} would differ with a "
                     f"neighbour's tables")
        if not changed:
            errors.append(f"stimulus: frame {number}'s records do not depend on which frame's tables are used")
    start_records = [0]
    for events in frames:
        start_records.append(start_records[-1] + len(player_records(events)))

    # Load and commit frame 0's set, then play while the host rewrites the tables
    await env.load_angle_tables(profiles[0].calibration_bank, *tables[0])
    for address, value in profiles[0].registers():
        await env.write(address, value)
    await env.write(rp.REG_COMMIT, 1)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()
    host = cocotb.start_soon(rewrite_tables(env, profiles, tables, start_records, errors))
    await env.play_segment([event for events in frames for event in events])
    await host
    await wait_done_or_idle(env, len(profiles), post_budget(profiles[-1]), label)

    # Check every frame against the model with its own tables
    errors += await check_frames(env, list(range(len(profiles))), 0, irq_numbers=[0])
    for number in range(len(profiles)):
        log_angle(env, number)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, list(range(len(profiles)))):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, list(range(len(profiles)))):#x}")
    env.stop_watchdog()
    report(errors, label)
