"""Host port, front-end and error rules of the interface chapter"""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from abort_env import CTRL_ABORT_POST, header_bursts
from angle_env import angle_profile, linear_array
from frame_env import DOPPLER_CUBE_BASE, FrameEnv, check_frames, frame_profile, random_targets, scene_events
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from timing_env import LevelTrace, PinHost, load_player, player_idle, record_cycle, valid_record
from top_env import (CUBE_BASES, ChirpStart, FrameStart, apply_events, frame_events, player_records, report,
                     seed_for, start_range)

WATCHDOG_CYCLES = 400_000
FRAME_CYCLES = 60_000
INPUT_DELAY = 80
SETTLE_CYCLES = 60

REG_ECC_SINGLE = 0x22C
REG_ECC_DOUBLE = 0x230
INJECT_SINGLE = 1 << 0
INJECT_DOUBLE = 1 << 1
INJECT_CHIRP_BUFFER = 1 << 4
INJECT_REORDER_0 = 1 << 5
INJECT_REORDER_1 = 1 << 6

RANGE_ONLY = rp.Profile(lane_mask=0x0001, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                        group_chirps=16, group_count=1, range_window_enable=False, doppler_window_enable=False,
                        post_enable=False, range_cube_bases=CUBE_BASES)
POST = frame_profile(lane_mask=0x0001, log_size=4, tx_slots=1, bin_start=0, bin_count=16, group_chirps=16,
                     group_count=1)

# Two lanes of 32 points, so a few targets give records
TARGETED = frame_profile(lane_mask=0x0003, log_size=5, tx_slots=1, bin_count=16, group_chirps=16, group_count=1)
TARGETS = 3
SNR_DB = (22.0, 28.0)

# Offsets of the access cycle of a CTRL write from the input it meets
ENABLE_OFFSETS = range(-2, 3)

# Unmapped and unaligned words, each next to a word that reads non-zero
ERROR_ADDRESSES = (0x009, 0x00A, 0x019, 0x02C, 0x0FC, 0x101, 0x18C, 0x1FC, 0x258, 0x3FC, 0x9300, 0xA3FC, 0xB000,
                   0xFFFC)

# Outputs that read 0 in reset, and the rising edge after the rst_n release that raises the AXI ready outputs
AXI_OUTPUTS = ("axi_awid", "axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst", "axi_awlock", "axi_awcache",
               "axi_awprot", "axi_awqos", "axi_awvalid", "axi_wdata", "axi_wstrb", "axi_wlast", "axi_wvalid",
               "axi_bready", "axi_arid", "axi_araddr", "axi_arlen", "axi_arsize", "axi_arburst", "axi_arlock",
               "axi_arcache", "axi_arprot", "axi_arqos", "axi_arvalid", "axi_rready")
RESET_OUTPUTS = AXI_OUTPUTS + ("apb_pready", "apb_pslverr", "irq")
RESET_HOLD_EDGES = 4
READY_EDGE = 3
UNALIGNED_ADDRESS = 0x002

# Split of a chirp around a pause of the front end
PAUSED_CHIRP = 5
PAUSED_AFTER = 7
PAUSE_GAP = 800

# ABORT_POST acting this many cycles after the last write response of the frame
ABORT_OFFSETS = (0, 4, 5)
LAST_RECORD_LATENCY = 600
ABORT_WINDOW = 4
ANGLE_RECORD_LATENCY = 4000
ANGLE_COMMAND_DELAY = 1500

# Two blocks of 16 bins, so the first block's Doppler writes come while the second block's reads are held
BLOCKS = frame_profile(lane_mask=0x0003, log_size=5, tx_slots=1, bin_start=0, bin_count=32, group_chirps=16,
                       group_count=1)
AFTER_LATENCY = 1500

# Write response latency of the FRAME_DONE check
VARYING_LATENCY = (200, 2500)

# Offsets of a clearing write of AXI_WRITE_ERRORS around a failing response
CLEAR_OFFSETS = range(3, 7)
FAILING_LATENCY = 600


def fail_text(errors, label):
    return [f"{label}: {line}" for line in errors]


async def range_env(dut, name, profile=RANGE_ONLY, irq_enable=0):
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, name)
    await start_range(env, profile, irq_enable=irq_enable)
    return env


async def expect_register(env, address, expected, label, errors):
    seen = await env.read(address)
    if seen != expected:
        errors.append(f"{label}: {address:#05x} reads {seen:#x}, expected {expected:#x}")
    return seen


async def play_frame(env, events, label, count=None):
    """Play a range-only frame, model it and wait for its FRAME_DONE."""
    done = await env.read(rp.REG_FRAMES_DONE)
    await env.run(events)
    await env.wait_frames_done(done + 1 if count is None else count, FRAME_CYCLES, label)


# ---------------------------------------------------------------------------
# Host port


@cocotb.test()
async def test_pslverr_read_data(dut):
    """Reads that return PSLVERR have apb_prdata at 0, next to words that read non-zero."""
    env = FrameEnv(dut, seed_for("pslverr_read_data"))
    await env.reset()
    env.start_watchdog(20_000, "PSLVERR read data")
    host = PinHost(env)
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    await env.write(rp.REG_IRQ_ENABLE, 0x5A5)
    errors = []

    # Readable neighbours first, so a leak of their data would show
    for address, expected in ((rp.REG_CTRL, rp.CTRL_ENABLE), (rp.REG_IRQ_ENABLE, 0x5A5), (rp.REG_LANE_MASK, 0xF)):
        seen = await host.read(address)
        if seen.error or seen.value != expected:
            errors.append(f"{address:#06x}: PSLVERR {seen.error}, data {seen.value:#x}, expected {expected:#x}")
    for address in ERROR_ADDRESSES:
        seen = await host.read(address)
        env.progress(f"read of {address:#06x}: PSLVERR {seen.error}, prdata {seen.value:#010x}")
        if not seen.error:
            errors.append(f"read of {address:#06x} returned no PSLVERR")
        if seen.value:
            errors.append(f"read of {address:#06x} with PSLVERR has prdata {seen.value:#010x}, expected 0")
    env.stop_watchdog()
    report(errors, "PSLVERR read data")


def nonzero_outputs(dut, names):
    return [name for name in names if int(getattr(dut, name).value)]


@cocotb.test()
async def test_reset_outputs(dut):
    """Every AXI output, apb_pready, apb_pslverr and irq at 0 in reset, the AXI ready outputs 1 from the third edge."""
    env = await range_env(dut, "reset_outputs", irq_enable=rp.IRQ_FRAME_DONE)
    errors = []

    # Leave an address, data and irq on the ports
    await play_frame(env, frame_events(env.rng, RANGE_ONLY), "frame before reset")
    env.stop_watchdog()
    await ReadOnly()
    held = nonzero_outputs(dut, RESET_OUTPUTS)
    env.progress(f"before reset, non-zero: {', '.join(held)}")
    for name in ("axi_awaddr", "axi_wstrb", "axi_bready", "axi_rready", "irq"):
        if name not in held:
            errors.append(f"{name} already 0 before reset, so the reset check of it proves nothing")

    # Assert rst_n in the access phase of a failing write
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = UNALIGNED_ADDRESS
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    seen = nonzero_outputs(dut, RESET_OUTPUTS)
    if seen:
        errors.append(f"at the rst_n fall, non-zero: {', '.join(seen)}")
    for edge in range(1, RESET_HOLD_EDGES + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        seen = nonzero_outputs(dut, RESET_OUTPUTS)
        if seen:
            errors.append(f"edge {edge} in reset, non-zero: {', '.join(seen)}")

    # Release and find the edge that raises bready and rready
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.rst_n.value = 1
    rises = {}
    for edge in range(1, READY_EDGE + 2):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("axi_bready", "axi_rready"):
            if int(getattr(dut, name).value) and name not in rises:
                rises[name] = edge
    env.progress(f"after the rst_n release, first edge with the ready outputs at 1: {rises}")
    for name in ("axi_bready", "axi_rready"):
        if rises.get(name) != READY_EDGE:
            errors.append(f"{name} rose at edge {rises.get(name)} after the rst_n release, expected {READY_EDGE}")
    await FallingEdge(dut.clk)
    await env.reset()
    report(errors, "outputs in reset")


@cocotb.test()
async def test_irq_follows_registers(dut):
    """irq from a + 2 after writes to IRQ_ENABLE and IRQ_STATUS in access cycle a, and one cycle after an event."""
    env = await range_env(dut, "irq_follows_registers")
    host = PinHost(env)
    trace = LevelTrace(env, dut.irq)
    bit = rp.IRQ_EXTRA_SAMPLES
    errors = []

    async def stray_valid():
        await load_player(env, records=valid_record(INPUT_DELAY))
        cycle = await record_cycle(env, 0)
        await player_idle(env, 4 * INPUT_DELAY)
        await env.clock_cycles(SETTLE_CYCLES)
        return cycle

    def expect_levels(access, before, after, label):
        levels = (trace.at(access + 1), trace.at(access + 2))
        env.progress(f"{label}: access cycle {access}, irq {levels[0]} at a + 1 and {levels[1]} at a + 2")
        if levels != (before, after):
            errors.append(f"{label}: irq {levels} at a + 1 and a + 2, expected {(before, after)}")

    # Set the bit with its enable off, then enable, disable and enable again
    await stray_valid()
    await env.clock_cycles(8)
    for value, before, after, label in ((bit, 0, 1, "enable set"), (0, 1, 0, "enable cleared"),
                                        (bit, 0, 1, "enable set again")):
        done = await host.write(rp.REG_IRQ_ENABLE, value)
        readback = await host.read(rp.REG_IRQ_ENABLE)
        if readback.value != value:
            errors.append(f"{label}: IRQ_ENABLE reads {readback.value:#x} at a + 2, expected {value:#x}")
        await env.clock_cycles(8)
        expect_levels(done.cycle, before, after, label)

    # W1C of the enabled bit
    done = await host.write(rp.REG_IRQ_STATUS, bit)
    readback = await host.read(rp.REG_IRQ_STATUS)
    if readback.value & bit:
        errors.append(f"W1C: IRQ_STATUS reads {readback.value:#x} at a + 2")
    await env.clock_cycles(8)
    expect_levels(done.cycle, 1, 0, "W1C")

    # An event: find the first cycle the bit reads 1, then the irq rise must come one cycle later
    first_one, rises = {}, {}
    for offset in range(0, 12, 2):
        for shift in range(2):
            await host.write(rp.REG_IRQ_STATUS, bit)
            await env.clock_cycles(8)
            await load_player(env, records=valid_record(INPUT_DELAY))
            cycle = await record_cycle(env, 0)
            seen = await host.read(rp.REG_IRQ_STATUS, cycle + offset + shift)
            await player_idle(env, 4 * INPUT_DELAY)
            await env.clock_cycles(SETTLE_CYCLES)
            first_one[offset + shift] = seen.value & bit
            rise = [edge - cycle for edge in trace.rises(cycle)]
            rises[offset + shift] = rise[0] if rise else None
    env.progress(f"IRQ_STATUS bit after the valid by offset {first_one}, irq rise offsets {set(rises.values())}")
    ones = [offset for offset, value in sorted(first_one.items()) if value]
    if not ones or ones != list(range(ones[0], max(first_one) + 1)) or ones[0] == 0:
        errors.append(f"no single step of the bit after the valid: {first_one}")
    elif set(rises.values()) != {ones[0] + 1}:
        errors.append(f"bit reads 1 from valid + {ones[0]}, irq rose at valid + {sorted(set(rises.values()))}, "
                      f"expected valid + {ones[0] + 1}")
    trace.stop()
    env.stop_watchdog()
    report(errors, "irq follows its registers")


# ---------------------------------------------------------------------------
# Front end and CTRL


@cocotb.test()
async def test_enable_access_cycle(dut):
    """A write to ENABLE acts from the cycle after its access cycle, for a stray valid and for a frame-start."""
    env = await range_env(dut, "enable_access_cycle")
    host = PinHost(env)
    errors = []

    async def end_frame(ctrl, label):
        """End the frame taken last with END_FRAME and check that every position counts as missing."""
        done = await env.read(rp.REG_FRAMES_DONE)
        dropped = await env.read(rp.REG_CHIRPS_DROPPED)
        await env.write(rp.REG_CTRL, ctrl | rp.CTRL_END_FRAME)
        env.model.end_frame()
        await env.wait_frames_done(done + 1, FRAME_CYCLES, label)
        missing = await env.read(rp.REG_CHIRPS_DROPPED) - dropped
        if missing != RANGE_ONLY.positions:
            errors.append(f"{label}: END_FRAME counted {missing} missing chirps, expected {RANGE_ONLY.positions}")

    # Frame 0 so that FRAME_NUMBER counts every later frame-start taken
    await env.run([FrameStart(INPUT_DELAY)])
    await end_frame(rp.CTRL_ENABLE, "frame 0")

    for kind in ("valid", "frame-start"):
        for old, new in ((1, 0), (0, 1)):
            for offset in ENABLE_OFFSETS:
                await env.write(rp.REG_CTRL, old)
                await env.write(rp.REG_EXTRA_SAMPLES, 0)
                env.model.counters["extra_samples"] = 0
                number = await env.read(rp.REG_FRAME_NUMBER)

                # Input at cycle c, CTRL written with access cycle c - offset
                record = valid_record(INPUT_DELAY, frame_start=kind == "frame-start", valid=kind == "valid")
                await load_player(env, records=record)
                cycle = await record_cycle(env, 0)
                done = await host.write(rp.REG_CTRL, new, cycle - offset)
                await player_idle(env, 4 * INPUT_DELAY)
                await env.clock_cycles(SETTLE_CYCLES)
                taken = bool(old if offset <= 0 else new)
                label = f"{kind}, ENABLE {old} to {new}, input at access cycle {offset:+d}"
                if kind == "valid":
                    count = await env.read(rp.REG_EXTRA_SAMPLES)
                    env.progress(f"{label}: EXTRA_SAMPLES {count}")
                    if count != int(taken):
                        errors.append(f"{label}: EXTRA_SAMPLES {count}, expected {int(taken)}")
                    if taken:
                        env.model.stray_valids(1)
                else:
                    status = await env.read(rp.REG_STATUS)
                    seen = await env.read(rp.REG_FRAME_NUMBER)
                    env.progress(f"{label}: FRAME_NUMBER {number} to {seen}, STATUS {status:#x}")
                    if (seen == number + 1, status & 1) != (taken, int(taken)):
                        errors.append(f"{label}: FRAME_NUMBER {number} to {seen} and RANGE_ACTIVE {status & 1}, "
                                      f"frame-start {'taken' if taken else 'ignored'} expected")
                    if taken:
                        env.model.frame_start()
                        await end_frame(new, label)
                if done.cycle != cycle - offset:
                    errors.append(f"{label}: write completed at cycle {done.cycle}, planned {cycle - offset}")

    # Every frame-start taken ended as a frame of missing chirps
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    await env.clock_cycles(200)
    errors += await env.check_counters()
    env.stop_watchdog()
    report(errors, "ENABLE access cycle")


def paused_records(events, ignored_rows):
    """Return the player rows of a frame with rows spliced in between two valids of one chirp."""
    rows = player_records(events)
    chirp_rows = 1 + RANGE_ONLY.points
    split = 1 + PAUSED_CHIRP * chirp_rows + 1 + PAUSED_AFTER + 1
    return np.concatenate([rows[:split], ignored_rows, rows[split:]]), split


@cocotb.test()
async def test_enable_pause(dut):
    """ENABLE cleared mid-chirp pauses the frame, ignored inputs meanwhile; END_FRAME with ENABLE at 0 ends a frame."""
    env = await range_env(dut, "enable_pause", irq_enable=rp.IRQ_FRAME_DONE)
    errors = []

    # Frame 0 paused after valid 7 of chirp 5, with a chirp-start, valids and a frame-start while paused
    events = frame_events(env.rng, RANGE_ONLY)
    events[1 + PAUSED_CHIRP].chirp.gaps[PAUSED_AFTER + 1] = PAUSE_GAP
    ignored = np.concatenate([valid_record(PAUSE_GAP, chirp_start=True, valid=False)]
                             + [valid_record(9) for _ in range(4)]
                             + [valid_record(200, frame_start=True, valid=False), valid_record(50)])
    records, split = paused_records(events, ignored)
    apply_events(env.model, events)
    await load_player(env, records=records)
    await record_cycle(env, split)
    await env.write(rp.REG_CTRL, 0)
    env.progress("ENABLE cleared after valid 7 of chirp 5")
    await record_cycle(env, split + len(ignored))
    status = await env.read(rp.REG_STATUS)
    done = await env.read(rp.REG_FRAMES_DONE)
    if status & 0xF != 0x5 or done:
        errors.append(f"paused frame: STATUS {status:#x} and FRAMES_DONE {done}, expected 0x5 and 0")
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    env.progress(f"ENABLE set again, STATUS {status:#x} during the pause")
    await player_idle(env, FRAME_CYCLES)

    # Forget the ignored frame-start, which the environment's watcher counts as a frame
    del env.frame_starts[1]
    await env.wait_frames_done(1, FRAME_CYCLES, "paused frame")
    errors += fail_text(env.check_memory(), "paused frame")
    errors += fail_text(await env.check_counters(), "paused frame")

    # Frame 1 stopped in chirp 5 by END_FRAME with ENABLE at 0
    events = frame_events(env.rng, RANGE_ONLY)[:1 + PAUSED_CHIRP + 1]
    cut = events[-1].chirp
    cut.i, cut.q, cut.gaps = cut.i[:, :PAUSED_AFTER + 1], cut.q[:, :PAUSED_AFTER + 1], cut.gaps[:PAUSED_AFTER + 1]
    await env.run(events)
    await env.write(rp.REG_CTRL, 0)
    await env.clock_cycles(200)
    status = await env.read(rp.REG_STATUS)
    if status & 1 != 1:
        errors.append(f"ENABLE cleared ended frame 1: STATUS {status:#x}")
    await env.write(rp.REG_CTRL, rp.CTRL_END_FRAME)
    env.model.end_frame()
    await env.wait_frames_done(2, FRAME_CYCLES, "frame 1")
    await expect_register(env, rp.REG_CTRL, 0, "CTRL after END_FRAME", errors)
    await expect_register(env, rp.REG_DROP_CAUSE, 1 << ingest.CAUSE_SHORT | 1 << ingest.CAUSE_MISSING,
                          "DROP_CAUSE", errors)
    await expect_register(env, rp.REG_CHIRPS_DROPPED, RANGE_ONLY.positions - PAUSED_CHIRP, "CHIRPS_DROPPED", errors)

    # Frame 2 complete after ENABLE is set again
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    await play_frame(env, frame_events(env.rng, RANGE_ONLY), "frame 2")
    errors += fail_text(env.check_memory(), "frames 0 to 2")
    errors += fail_text(await env.check_counters(), "frames 0 to 2")
    env.stop_watchdog()
    report(errors, "ENABLE pause and END_FRAME")


def empty_chirp():
    empty = np.zeros((ingest.NUM_LANES, 0), dtype=np.int64)
    return ingest.Chirp(tx_slot=0, i=empty, q=empty.copy(), gaps=np.zeros(0, dtype=np.int64))


@cocotb.test()
async def test_ignored_chirp_start(dut):
    """A chirp-start with no valids outside a frame and beyond T x L: EXTRA_CHIRPS 1, EXTRA_SAMPLES 0, bit set."""
    env = await range_env(dut, "ignored_chirp_start")
    errors = []
    for label, events in (("outside a frame", [ChirpStart(empty_chirp(), INPUT_DELAY)]),
                          ("beyond T x L", frame_events(env.rng, RANGE_ONLY)
                           + [ChirpStart(empty_chirp(), INPUT_DELAY)])):
        await env.write(rp.REG_IRQ_STATUS, 0x7FF)
        await env.write(rp.REG_EXTRA_CHIRPS, 0)
        await env.write(rp.REG_EXTRA_SAMPLES, 0)
        before = dict(env.model.counters)
        await env.run(events)
        await env.clock_cycles(2000)
        chirps = await env.read(rp.REG_EXTRA_CHIRPS)
        samples = await env.read(rp.REG_EXTRA_SAMPLES)
        status = await env.read(rp.REG_IRQ_STATUS)
        env.progress(f"{label}: EXTRA_CHIRPS {chirps}, EXTRA_SAMPLES {samples}, IRQ_STATUS {status:#x}")
        if (chirps, samples) != (1, 0) or not status & rp.IRQ_EXTRA_SAMPLES:
            errors.append(f"{label}: EXTRA_CHIRPS {chirps}, EXTRA_SAMPLES {samples}, IRQ_STATUS {status:#x}, "
                          "expected 1, 0 and EXTRA_SAMPLES set")
        if env.model.counters["extra_chirps"] - before["extra_chirps"] != 1:
            errors.append(f"{label}: the model counts no ignored chirp-start")
    env.stop_watchdog()
    report(errors, "ignored chirp-starts")


# ---------------------------------------------------------------------------
# Error capture and injection


def failing_tile(loop):
    return rp.tile_address(RANGE_ONLY, CUBE_BASES[0], 0, 0, loop)


async def first_write_address(env):
    return await env.read(rp.REG_FIRST_WRITE_ERROR_LO) | await env.read(rp.REG_FIRST_WRITE_ERROR_HI) << 32


async def first_read_address(env):
    return await env.read(fm.REG_FIRST_READ_ERROR_LO) | await env.read(fm.REG_FIRST_READ_ERROR_HI) << 32


async def failing_frame(env, loops, label):
    """Play a range-only frame in slot 0 whose tiles of the given loops fail."""
    env.memory.error_addresses = {failing_tile(loop) for loop in loops}
    await play_frame(env, frame_events(env.rng, RANGE_ONLY), label)
    env.memory.error_addresses = set()


@cocotb.test()
async def test_first_write_error_rearm(dut):
    """FIRST_WRITE_ERROR_ADDR zeroed by a write to AXI_WRITE_ERRORS or to itself, and re-armed only by the first."""
    env = await range_env(dut, "first_write_error_rearm")
    errors = []
    steps = (
        ("two failing tiles", (3, 9), None, failing_tile(3), 2),
        ("not re-armed", (5,), None, failing_tile(3), 3),
        ("after a clear", (7,), rp.REG_AXI_WRITE_ERRORS, failing_tile(7), 1),
        ("after a write to the low word", (11,), rp.REG_FIRST_WRITE_ERROR_LO, 0, 2),
        ("after a write to the high word", (12,), rp.REG_FIRST_WRITE_ERROR_HI, 0, 3),
        ("after a second clear", (2, 4), rp.REG_AXI_WRITE_ERRORS, failing_tile(2), 2),
    )
    for label, loops, register, expected, count in steps:
        if register is not None:
            await env.write(register, 0x1234)
            seen = await first_write_address(env)
            if seen:
                errors.append(f"{label}: FIRST_WRITE_ERROR_ADDR {seen:#x} right after the write, expected 0")
        await failing_frame(env, loops, label)
        seen = await first_write_address(env)
        total = await env.read(rp.REG_AXI_WRITE_ERRORS)
        env.progress(f"{label}: FIRST_WRITE_ERROR_ADDR {seen:#x}, AXI_WRITE_ERRORS {total}")
        if (seen, total) != (expected, count):
            errors.append(f"{label}: FIRST_WRITE_ERROR_ADDR {seen:#x} and AXI_WRITE_ERRORS {total}, expected "
                          f"{expected:#x} and {count}")
    env.stop_watchdog()
    report(errors, "first write error address")


@cocotb.test()
async def test_write_error_meets_clear(dut):
    """A failing write counted in the cycle of the AXI_WRITE_ERRORS write is captured as the first of the new count."""
    env = await range_env(dut, "write_error_meets_clear")
    host = PinHost(env)
    early, timed = failing_tile(2), failing_tile(12)
    env.memory.slow_addresses[timed] = (FAILING_LATENCY, FAILING_LATENCY)
    errors, outcomes, delay = [], {}, None

    async def timed_response(since):
        """Return the AW and B cycles of the timed tile's write from the bus, the B cycle once seen."""
        while True:
            rows = [(index, cycle) for index, (cycle, address) in enumerate(env.bus.aw)
                    if cycle >= since and address == timed]
            if rows:
                return rows[0]
            await env.clock_cycles(4)

    # Calibrate the response delay, then meet it with a clear at each offset
    for step, offset in enumerate([None, *CLEAR_OFFSETS]):
        await env.write(rp.REG_AXI_WRITE_ERRORS, 0)
        env.memory.error_addresses = {early, timed}
        since = env.cycles()
        done_before = await env.read(rp.REG_FRAMES_DONE)
        player = cocotb.start_soon(env.run(frame_events(env.rng, RANGE_ONLY)))
        index, aw_cycle = await timed_response(since)
        access = None
        if offset is not None and delay is not None:
            access = (await host.write(rp.REG_AXI_WRITE_ERRORS, 0, aw_cycle + delay + offset)).cycle
        await player
        await env.wait_frames_done(done_before + 1, FRAME_CYCLES, f"step {step}")
        env.memory.error_addresses = set()
        response = env.bus.response_cycle(index)
        if offset is None:
            delay = response - aw_cycle
            env.progress(f"timed tile answered {delay} cycles after its AW")
            continue
        seen = await first_write_address(env)
        count = await env.read(rp.REG_AXI_WRITE_ERRORS)
        actual = access - response
        outcomes[actual] = (count, seen)
        env.progress(f"clear at response {actual:+d}: AXI_WRITE_ERRORS {count}, FIRST_WRITE_ERROR_ADDR {seen:#x}")
        # A clear after the timed failure zeroes the address
        if count not in (0, 1) or (count == 1) != (seen == timed) or (count == 0 and seen != 0):
            errors.append(f"clear at response {actual:+d}: AXI_WRITE_ERRORS {count} with FIRST_WRITE_ERROR_ADDR "
                          f"{seen:#x}, the timed tile is {timed:#x} and the early one {early:#x}")
    counts = [outcomes[offset][0] for offset in sorted(outcomes)]
    if counts != sorted(counts, reverse=True) or counts[0] != 1 or counts[-1] != 0:
        errors.append(f"counts by clear offset {dict(sorted(outcomes.items()))}, expected one step from 1 to 0")
    env.stop_watchdog()
    report(errors, "write error meeting a clear")


@cocotb.test()
async def test_first_read_error_rearm(dut):
    """FIRST_READ_ERROR_ADDR follows the same rules with AXI_READ_ERRORS, on read errors of the Doppler pass."""
    env = FrameEnv(dut, seed_for("first_read_error_rearm"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "first read error rearm")
    await env.start_frames(POST, irq_enable=0)
    beats = fm.beat_addresses(POST, CUBE_BASES[0])
    errors = []

    # Loops 0 to 7 lie in the first read burst and 8 to 15 in the second, so each step names its burst
    steps = (
        ("two failing beats", (3, 9), None, True, 2),
        ("not re-armed", (12,), None, False, 3),
        ("after a clear", (10,), fm.REG_AXI_READ_ERRORS, True, 1),
        ("after a write to the low word", (2,), fm.REG_FIRST_READ_ERROR_LO, None, 2),
    )
    first = None
    for number, (label, loops, register, new_first, count) in enumerate(steps):
        if register is not None:
            await env.write(register, 0x1234)
            seen = await first_read_address(env)
            if seen:
                errors.append(f"{label}: FIRST_READ_ERROR_ADDR {seen:#x} right after the write, expected 0")
        env.reader.error_addresses = {int(beats[0, 0, loop]) for loop in loops}
        sent = len(env.reader.errors_sent)
        await env.run(scene_events(env.rng, POST, []))
        await env.wait_frames_done(number + 1, FRAME_CYCLES, label)
        env.reader.error_addresses = set()
        answered = env.reader.errors_sent[sent:]
        if len(answered) != len(loops):
            errors.append(f"{label}: {len(answered)} error beats sent, {len(loops)} planned")
            continue
        if new_first is True:
            first = answered[0][1]
        elif new_first is None:
            first = 0
        seen = await first_read_address(env)
        total = await env.read(fm.REG_AXI_READ_ERRORS)
        env.progress(f"{label}: FIRST_READ_ERROR_ADDR {seen:#x}, AXI_READ_ERRORS {total}")
        if (seen, total) != (first, count):
            errors.append(f"{label}: FIRST_READ_ERROR_ADDR {seen:#x} and AXI_READ_ERRORS {total}, expected "
                          f"{first:#x} and {count}")
    env.stop_watchdog()
    report(errors, "first read error address")


@cocotb.test()
async def test_err_inject_twice(dut):
    """Two ERR_INJECT writes before the armed error is used give one error, DOUBLE when either write set it."""
    env = await range_env(dut, "err_inject_twice")
    errors = []
    cases = (("SINGLE twice", INJECT_SINGLE, INJECT_SINGLE, 1, 0),
             ("SINGLE then DOUBLE", INJECT_SINGLE, INJECT_DOUBLE, 0, 1),
             ("DOUBLE then SINGLE", INJECT_DOUBLE, INJECT_SINGLE, 0, 1))
    for label, first, second, singles, doubles in cases:
        await env.write(REG_ECC_SINGLE, 0)
        await env.write(REG_ECC_DOUBLE, 0)
        await env.write(rp.REG_IRQ_STATUS, 0x7FF)
        await env.write(rp.REG_ERR_INJECT, first | INJECT_CHIRP_BUFFER)
        await env.write(rp.REG_ERR_INJECT, second | INJECT_CHIRP_BUFFER)
        await play_frame(env, frame_events(env.rng, RANGE_ONLY), label)
        seen = (await env.read(REG_ECC_SINGLE), await env.read(REG_ECC_DOUBLE))
        status = await env.read(rp.REG_IRQ_STATUS)
        env.progress(f"{label}: ECC_SINGLE {seen[0]}, ECC_DOUBLE {seen[1]}, IRQ_STATUS {status:#x}")
        if seen != (singles, doubles):
            errors.append(f"{label}: ECC_SINGLE and ECC_DOUBLE {seen}, expected {(singles, doubles)}")
        wanted = (rp.IRQ_ECC_SINGLE if singles else 0) | (rp.IRQ_ECC_DOUBLE if doubles else 0)
        if status & (rp.IRQ_ECC_SINGLE | rp.IRQ_ECC_DOUBLE) != wanted:
            errors.append(f"{label}: IRQ_STATUS {status:#x}, ECC bits expected {wanted:#x}")
        if label == "SINGLE twice":
            errors += fail_text(env.check_memory(), label)
    env.stop_watchdog()
    report(errors, "ERR_INJECT twice")


@cocotb.test()
async def test_err_inject_both_bits(dut):
    """SINGLE and DOUBLE in one ERR_INJECT write arm one double-bit error in each selected buffer."""
    env = await range_env(dut, "err_inject_both")
    errors = []
    cases = (("chirp buffer", INJECT_CHIRP_BUFFER, 1),
             ("chirp buffer and both reorder rings", INJECT_CHIRP_BUFFER | INJECT_REORDER_0 | INJECT_REORDER_1, 3))
    for label, buffers, doubles in cases:
        await env.write(REG_ECC_SINGLE, 0)
        await env.write(REG_ECC_DOUBLE, 0)
        await env.write(rp.REG_IRQ_STATUS, 0x7FF)
        await env.write(rp.REG_ERR_INJECT, INJECT_SINGLE | INJECT_DOUBLE | buffers)
        await play_frame(env, frame_events(env.rng, RANGE_ONLY), label)
        seen = (await env.read(REG_ECC_SINGLE), await env.read(REG_ECC_DOUBLE))
        status = await env.read(rp.REG_IRQ_STATUS)
        env.progress(f"{label}: ECC_SINGLE {seen[0]}, ECC_DOUBLE {seen[1]}, IRQ_STATUS {status:#x}")
        if seen != (0, doubles):
            errors.append(f"{label}: ECC_SINGLE and ECC_DOUBLE {seen}, expected {(0, doubles)}")
        if status & (rp.IRQ_ECC_SINGLE | rp.IRQ_ECC_DOUBLE) != rp.IRQ_ECC_DOUBLE:
            errors.append(f"{label}: IRQ_STATUS {status:#x}, only ECC_DOUBLE of the ECC bits expected")
    env.stop_watchdog()
    report(errors, "ERR_INJECT with both bits")


# ---------------------------------------------------------------------------
# FRAME_DONE and writes


def done_errors(env, label, since, rise, count):
    """Every write since a cycle answered before FRAME_DONE reads 1 (the cycle before the irq rise)."""
    writes = [(index, cycle, address) for index, (cycle, address) in enumerate(env.bus.aw) if cycle >= since]
    late = [(address, env.bus.response_cycle(index)) for index, cycle, address in writes
            if env.bus.response_cycle(index) is None or env.bus.response_cycle(index) >= rise - 1]
    last = max((env.bus.response_cycle(index) or 0 for index, _, _ in writes), default=None)
    env.progress(f"{label}: {len(writes)} writes, last response at cycle {last}, irq rose at {rise}")
    errors = []
    if len(writes) < count:
        errors.append(f"{label}: {len(writes)} writes before FRAME_DONE, the frame has {count}")
    if late:
        errors.append(f"{label}: {len(late)} writes unanswered when FRAME_DONE read 1, first {late[0]}")
    return errors


@cocotb.test()
async def test_frame_done_after_responses(dut):
    """FRAME_DONE only after every range tile, range-Doppler and list write has its response, under slow varying B."""
    env = FrameEnv(dut, seed_for("frame_done_after_responses"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "FRAME_DONE after responses")
    env.memory.latency = VARYING_LATENCY
    await env.start_frames(TARGETED, irq_enable=rp.IRQ_FRAME_DONE)
    errors = []

    # Frame 0 with post-processing
    since = env.cycles()
    await env.run(scene_events(env.rng, TARGETED, random_targets(env.rng, TARGETED, TARGETS, SNR_DB)))
    await env.wait_frames_done(1, FRAME_CYCLES, "frame 0")
    rise = next(cycle for cycle in env.bus.irq_rises if cycle >= since)
    found = env.result(0)
    writes = len(env.model.frames[0].tiles) + len(found.beats) + len(found.words) // fm.BEAT_ELEMENTS
    errors += done_errors(env, "frame 0", since, rise, writes)
    errors += await check_frames(env, [0], since)

    # Frame 1 range-only
    await env.write(rp.REG_IRQ_STATUS, rp.IRQ_FRAME_DONE)
    profile = frame_profile(lane_mask=0x0003, log_size=5, tx_slots=1, bin_count=16, group_chirps=16, group_count=1,
                            post_enable=False)
    await env.set_profile(profile)
    since = env.cycles()
    await env.run(frame_events(env.rng, profile))
    await env.wait_frames_done(2, FRAME_CYCLES, "frame 1")
    rise = next(cycle for cycle in env.bus.irq_rises if cycle >= since)
    errors += done_errors(env, "frame 1", since, rise, len(env.model.frames[1].tiles))
    errors += env.check_memory()
    env.stop_watchdog()
    report(errors, "FRAME_DONE after every response")


# ---------------------------------------------------------------------------
# ABORT_POST window


def header_of(env, number):
    headers = header_bursts(env, number)
    return headers[0] if len(headers) == 1 else None


@cocotb.test()
async def test_abort_post_window(dut):
    """ABORT_POST acting up to four cycles after the last write response still aborts; five cycles after, no effect."""
    env = FrameEnv(dut, seed_for("abort_post_window"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "ABORT_POST window")
    await env.start_frames(TARGETED, irq_enable=0)
    host = PinHost(env)
    errors, delay, aborts = [], None, 0

    for number, offset in enumerate([None, *ABORT_OFFSETS]):
        events = scene_events(env.rng, TARGETED, random_targets(env.rng, TARGETED, TARGETS, SNR_DB))
        apply_events(env.model, events)
        found = env.result(number)
        if not found.records:
            errors.append(f"stimulus: frame {number} has no record")
            break
        last = env.list_base_of(number) + fm.BEAT_BYTES * len(found.records)
        env.memory.slow_addresses = {last: (LAST_RECORD_LATENCY, LAST_RECORD_LATENCY)}
        since = env.cycles()
        await env.play_segment(events)

        # Find the last record's AW, then act at its predicted response plus the offset
        def last_aw():
            return next(((index, cycle) for index, (cycle, address) in enumerate(env.bus.aw)
                         if cycle >= since and address == last), None)

        while last_aw() is None:
            await env.clock_cycles(8)
        index, aw_cycle = last_aw()
        access = None
        if offset is not None:
            access = (await host.write(rp.REG_CTRL, rp.CTRL_ENABLE | CTRL_ABORT_POST,
                                       aw_cycle + delay + offset - 1)).cycle
        await env.wait_frames_done(number + 1, FRAME_CYCLES, f"frame {number}")
        response = env.bus.response_cycle(index)
        header = header_of(env, number)
        if header is None:
            errors.append(f"frame {number}: no single header written")
            continue
        fields = fm.unpack_header(header.beat(0))
        if offset is None:
            delay = response - aw_cycle
            env.progress(f"frame {number}: last record answered {delay} cycles after its AW, header {fields}")
            if fields["aborted"] or fields["count"] != len(found.records):
                errors.append(f"frame {number} without a command: header {fields}")
            continue

        # Judge by the cycle the command acted, from the response seen on the bus
        acted = access + 1 - response
        expect_abort = acted <= ABORT_WINDOW
        aborts += expect_abort
        _, records = env.attribution().list_of(number)
        env.progress(f"frame {number}: command acted at response {acted:+d}, header aborted {fields['aborted']} "
                     f"count {fields['count']}, {len(records)} of {len(found.records)} records written")
        if acted != offset:
            errors.append(f"frame {number}: command acted at response {acted:+d}, planned {offset:+d}")
        if expect_abort:
            slot = env.model.frames[number].slot
            expected = fm.unpack_header(fm.aborted_header(env.model.frames[number], slot,
                                                          fft_overflow=number in env.range_overflow))
            if fields != expected:
                errors.append(f"frame {number}: command at response {acted:+d}, header {fields}, expected {expected}")
            if acted >= 0 and len(records) != len(found.records):
                errors.append(f"frame {number}: {len(records)} of {len(found.records)} records written")
        elif fields["aborted"] or fields["count"] != len(found.records):
            errors.append(f"frame {number}: command at response {acted:+d} should have no effect, header {fields}")
        elif header.beat(0) != found.header:
            errors.append(f"frame {number}: header {header.beat(0):#x}, expected {found.header:#x}")
    env.memory.slow_addresses = {}
    count = await env.read(fm.REG_FRAMES_ABORTED)
    env.progress(f"FRAMES_ABORTED {count}, {aborts} aborts expected")
    if count != aborts:
        errors.append(f"FRAMES_ABORTED {count}, expected {aborts}")
    env.stop_watchdog()
    report(errors, "ABORT_POST window")


@cocotb.test()
async def test_abort_post_after_angle(dut):
    """ABORT_POST after the angle pass has ended, while the last record waits for its response: no effect."""
    profile = angle_profile()
    array_map = linear_array(profile.channels, 1 << profile.azimuth_log_size)
    env = FrameEnv(dut, seed_for("abort_post_after_angle"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "ABORT_POST after the angle pass")
    await env.start_frames(profile, irq_enable=0, array_map=array_map)
    errors = []
    targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
    events = scene_events(env.rng, profile, targets, array_map=array_map)
    apply_events(env.model, events)
    found = env.result(0)
    if not found.records:
        raise AssertionError("stimulus: the frame has no record")
    last = env.list_base_of(0) + fm.BEAT_BYTES * len(found.records)
    env.memory.slow_addresses = {last: (ANGLE_RECORD_LATENCY, ANGLE_RECORD_LATENCY)}
    await env.play_segment(events)
    while not any(address == last for _, address in env.bus.aw):
        await env.clock_cycles(16)
    await env.clock_cycles(ANGLE_COMMAND_DELAY)
    index = next(index for index, (_, address) in enumerate(env.bus.aw) if address == last)
    if env.bus.response_cycle(index) is not None:
        errors.append("stimulus: the last record was answered before the command")
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE | CTRL_ABORT_POST)
    env.progress(f"ABORT_POST at cycle {env.cycles()}, {ANGLE_COMMAND_DELAY} cycles after the last record's AW")
    await env.wait_frames_done(1, FRAME_CYCLES, "frame 0")
    errors += env.check_captured(0)
    count = await env.read(fm.REG_FRAMES_ABORTED)
    status = await env.read(rp.REG_IRQ_STATUS)
    if count or status & rp.IRQ_FRAME_OVERRUN:
        errors.append(f"FRAMES_ABORTED {count}, IRQ_STATUS {status:#x}: the command should have no effect")
    env.stop_watchdog()
    report(errors, "ABORT_POST after the angle pass")


def paused_reads(env, beats, state):
    """Let the given number of R beats through, then pause R while state holds."""
    while env.reader.beats < beats:
        yield False
    while state["hold"]:
        yield True
    while True:
        yield False


@cocotb.test()
async def test_abort_header_events(dut):
    """Header bits 50 to 52 of an aborted frame hold its errors before the command and those answered after it."""
    env = FrameEnv(dut, seed_for("abort_header_events"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "aborted header events")
    await env.start_frames(BLOCKS, irq_enable=0)
    host = PinHost(env)
    errors = []
    read_beats = fm.beat_addresses(BLOCKS, CUBE_BASES[0])
    first_doppler = fm.doppler_address(BLOCKS, DOPPLER_CUBE_BASE, 0, 0, 0)
    block_beats = BLOCKS.channels * BLOCKS.loops * 2

    for number, when in enumerate(("before", "after")):
        events = scene_events(env.rng, BLOCKS, random_targets(env.rng, BLOCKS, TARGETS, SNR_DB))
        apply_events(env.model, events)
        state = {"hold": when == "after"}

        # The first block comes back at once, the second is held in flight for the later case
        env.reader.r_channel.set_pause_generator(paused_reads(env, env.reader.beats + block_beats, state))
        if when == "before":
            env.reader.error_addresses = {int(read_beats[0, 0, 1])}
        else:
            env.reader.error_addresses = {int(read_beats[16, 1, 3])}
            env.memory.slow_addresses = {first_doppler: (AFTER_LATENCY, AFTER_LATENCY)}
        env.memory.error_addresses = {first_doppler}
        sent = (len(env.reader.errors_sent), len(env.memory.errors_sent))
        since = env.cycles()
        player = cocotb.start_soon(env.play_segment(events))

        # Double-bit error in the chirp buffer during range processing
        await env.clock_cycles(1000)
        await env.write(rp.REG_ERR_INJECT, INJECT_DOUBLE | INJECT_CHIRP_BUFFER)
        await player

        # Command once the failing write is issued, and for the earlier case once both errors are answered
        def ready():
            if not any(cycle >= since and address == first_doppler for cycle, address in env.bus.aw):
                return False
            if when == "before":
                return len(env.reader.errors_sent) > sent[0] and len(env.memory.errors_sent) > sent[1]
            return True

        waited = env.cycles()
        while not ready():
            if env.cycles() - waited > FRAME_CYCLES:
                raise AssertionError(f"stimulus: frame {number} never reached the point of the command")
            await env.clock_cycles(8)
        command = (await host.write(rp.REG_CTRL, rp.CTRL_ENABLE | CTRL_ABORT_POST)).cycle
        answered = (len(env.reader.errors_sent) > sent[0], len(env.memory.errors_sent) > sent[1])
        env.progress(f"frame {number}: ABORT_POST at cycle {command}, read and write errors answered before it "
                     f"{answered}")
        if answered != ((True, True) if when == "before" else (False, False)):
            errors.append(f"stimulus: frame {number} errors answered before the command {answered}")
        await env.clock_cycles(64)
        state["hold"] = False
        await env.wait_frames_done(number + 1, FRAME_CYCLES, f"frame {number}")
        answered = (len(env.reader.errors_sent) > sent[0], len(env.memory.errors_sent) > sent[1])
        if answered != (True, True):
            errors.append(f"stimulus: frame {number} errors answered by its end {answered}")
        env.memory.slow_addresses = {}
        env.reader.error_addresses = set()
        env.memory.error_addresses = set()

        header = header_of(env, number)
        if header is None:
            errors.append(f"frame {number}: no single header written")
            continue
        env.place_frames()
        frame = env.model.frames[number]
        expected = fm.unpack_header(fm.aborted_header(frame, frame.slot, fft_overflow=number in env.range_overflow,
                                                      read_error=True, write_error=True))
        expected["ecc_double"] = 1
        seen = fm.unpack_header(header.beat(0))
        env.progress(f"frame {number} (errors {when} the command): header {seen}")
        changed = {name: (expected[name], seen[name]) for name in seen if seen[name] != expected[name]}
        if changed:
            errors.append(f"frame {number}, errors {when} the command: header fields (expected, seen) {changed}")
    count = await env.read(fm.REG_FRAMES_ABORTED)
    if count != 2:
        errors.append(f"FRAMES_ABORTED {count}, expected 2")
    env.stop_watchdog()
    report(errors, "aborted header events")
