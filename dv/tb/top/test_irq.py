"""Interrupt sources, their enables, W1C and the status counters"""

from dataclasses import replace

import cocotb
import numpy as np

from frame_env import FrameEnv, frame_profile, scene_events
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import (CUBE_BASES, ChirpStart, EndFrame, FrameStart, frame_events, radar_chirp, report, seed_for,
                     start_range)

ALL_BITS = 0x7FF
IRQ_SETTLE_CYCLES = 4
FRAME_CYCLES = 60_000
WATCHDOG_CYCLES = 1_200_000

# Gap before each frame-start of the overrun, longer than the range processing of the frame before
WAIT_GAP = 8_000

REG_ECC_SINGLE = 0x22C
REG_ECC_DOUBLE = 0x230
REG_FRAMES_ABORTED = 0x240
REG_ABORTED_FRAME = 0x028
INJECT_SINGLE = 1 << 0
INJECT_DOUBLE = 1 << 1
INJECT_CHIRP_BUFFER = 1 << 4

# One lane, one TX slot, 16 loops of 16 points
TINY = rp.Profile(lane_mask=0x0001, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                  group_chirps=16, group_count=1, range_window_enable=False, doppler_window_enable=False,
                  post_enable=False, range_cube_bases=CUBE_BASES)
TINY_POST = frame_profile(lane_mask=0x0001, log_size=4, tx_slots=1, bin_start=0, bin_count=16, group_chirps=16,
                          group_count=1)

# 512 points, no shift before the output, so a full-scale constant clamps
CLAMPING = replace(TINY, log_size=9, bin_count=16, group_chirps=16, dc_enable=False)
FULL_SCALE = 32767


class Sources:
    """Events that set one interrupt bit each, played on small frames."""

    def __init__(self, env):
        self.env = env
        self.profile = None

    async def use(self, profile):
        if self.profile != profile:
            await self.env.set_profile(profile)
            self.profile = profile

    async def frame(self, events):
        """Play one frame and wait for its FRAME_DONE."""
        env = self.env
        before = await env.read(rp.REG_FRAMES_DONE)
        await env.run(events)
        await env.wait_frames_done(before + 1, FRAME_CYCLES, "frame")

    def chirps(self, profile=None):
        return frame_events(self.env.rng, profile or self.profile)

    def model_delta(self, name, before):
        return self.env.model.counters[name] - before

    async def frame_done(self):
        await self.use(TINY)
        await self.frame(self.chirps())
        return 1

    async def chirp_drop(self):
        await self.use(TINY)
        before = self.env.model.counters["chirps_dropped"]
        events = self.chirps()
        events[5].chirp.tx_slot = TINY.tx_slots
        await self.frame(events)
        return self.model_delta("chirps_dropped", before)

    async def write_error(self):
        await self.use(TINY)
        self.env.memory.error_addresses = {rp.tile_address(TINY, base, 0, 0, 3) for base in CUBE_BASES}
        await self.frame(self.chirps())
        self.env.memory.error_addresses = set()
        return 1

    async def read_error(self):
        await self.use(TINY_POST)
        beats = {int(fm.beat_addresses(TINY_POST, base)[2, 0, 5]) for base in CUBE_BASES}
        self.env.reader.error_addresses = beats
        await self.frame(scene_events(self.env.rng, TINY_POST, []))
        self.env.reader.error_addresses = set()
        return 1

    async def ecc(self, code):
        await self.use(TINY)
        await self.env.write(rp.REG_ERR_INJECT, code | INJECT_CHIRP_BUFFER)
        await self.frame(self.chirps())
        return 1

    async def ecc_double(self):
        return await self.ecc(INJECT_DOUBLE)

    async def ecc_single(self):
        return await self.ecc(INJECT_SINGLE)

    async def config_error(self):
        await self.use(TINY)
        await self.env.set_profile(replace(TINY, bin_start=8))
        await self.frame(self.chirps())
        return 1

    async def fft_overflow(self):
        await self.use(CLAMPING)
        before = self.env.model.counters["fft_overflows"]
        points = CLAMPING.points
        full = np.full((ingest.NUM_LANES, points), FULL_SCALE, dtype=np.int64)
        gaps = np.array([4] + [ingest.MIN_VALID_SPACING] * (points - 1), dtype=np.int64)
        chirp = ingest.Chirp(tx_slot=0, i=full, q=full.copy(), gaps=gaps)
        await self.frame([FrameStart(), ChirpStart(chirp, 40), EndFrame()])
        return self.model_delta("fft_overflows", before)

    async def extra_samples(self):
        await self.use(TINY)
        before = self.env.model.counters["extra_samples"]
        events = self.chirps()
        events[3] = ChirpStart(radar_chirp(self.env.rng, 0, TINY.points, valids=TINY.points + 3), 40)
        await self.frame(events)
        return self.model_delta("extra_samples", before)


# Bit, counter, source
SOURCES = (
    ("FRAME_DONE", rp.IRQ_FRAME_DONE, rp.REG_FRAMES_DONE, "frame_done"),
    ("CHIRP_DROP", rp.IRQ_CHIRP_DROP, rp.REG_CHIRPS_DROPPED, "chirp_drop"),
    ("AXI_WRITE_ERROR", rp.IRQ_AXI_WRITE_ERROR, rp.REG_AXI_WRITE_ERRORS, "write_error"),
    ("AXI_READ_ERROR", rp.IRQ_AXI_READ_ERROR, fm.REG_AXI_READ_ERRORS, "read_error"),
    ("ECC_DOUBLE", rp.IRQ_ECC_DOUBLE, REG_ECC_DOUBLE, "ecc_double"),
    ("CONFIG_ERROR", rp.IRQ_CONFIG_ERROR, rp.REG_CONFIG_ERRORS, "config_error"),
    ("ECC_SINGLE", rp.IRQ_ECC_SINGLE, REG_ECC_SINGLE, "ecc_single"),
    ("FFT_OVERFLOW", rp.IRQ_FFT_OVERFLOW, rp.REG_FFT_OVERFLOWS, "fft_overflow"),
    ("EXTRA_SAMPLES", rp.IRQ_EXTRA_SAMPLES, rp.REG_EXTRA_SAMPLES, "extra_samples"),
)


async def irq_after_settle(env):
    await env.clock_cycles(IRQ_SETTLE_CYCLES)
    return int(env.dut.irq.value)


async def exercise(env, name, bit, counter, trigger, errors):
    """Set a source with its enable off, enable it, clear it by W1C and set it again."""
    def fail(message):
        errors.append(f"{name}: {message}")

    await env.write(rp.REG_IRQ_ENABLE, 0)
    await env.write(rp.REG_IRQ_STATUS, ALL_BITS)
    await env.write(counter, 0)

    # First event with the enable off
    env.progress(f"{name}: first event, enable off")
    first = await trigger()
    status = await env.read(rp.REG_IRQ_STATUS)
    if not status & bit:
        fail(f"IRQ_STATUS {status:#x} lacks the bit after its event")
    if await irq_after_settle(env):
        fail(f"irq high with every enable off (IRQ_STATUS {status:#x})")
    count = await env.read(counter)
    if count != first:
        fail(f"counter {counter:#05x} reads {count} after the first event, expected {first}")

    # Enable, then clear by W1C
    await env.write(rp.REG_IRQ_ENABLE, bit)
    if not await irq_after_settle(env):
        fail("irq low with the bit set and enabled")
    await env.write(rp.REG_IRQ_STATUS, ~bit & ALL_BITS)
    if not await env.read(rp.REG_IRQ_STATUS) & bit:
        fail("bit cleared by a W1C write of the other bits")
    await env.write(rp.REG_IRQ_STATUS, bit)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status & bit:
        fail(f"bit still set after its W1C write (IRQ_STATUS {status:#x})")
    if await irq_after_settle(env):
        fail("irq high after the W1C write of the only enabled bit")

    # Second event with the enable on
    env.progress(f"{name}: second event, enable on")
    second = await trigger()
    status = await env.read(rp.REG_IRQ_STATUS)
    if not status & bit:
        fail(f"IRQ_STATUS {status:#x} lacks the bit after the second event")
    if not await irq_after_settle(env):
        fail("irq low after the second event with the bit enabled")
    count = await env.read(counter)
    if count != first + second:
        fail(f"counter {counter:#05x} reads {count} after the second event, expected {first + second}")
    await env.write(rp.REG_IRQ_ENABLE, 0)
    if await irq_after_settle(env):
        fail("irq high after the enable was cleared")
    env.progress(f"{name}: counter {count}, IRQ_STATUS {status:#x}")


@cocotb.test()
async def test_irq_sources(dut):
    """Each interrupt source set by its own event, masked, cleared by W1C and set again, with its counter."""
    env = FrameEnv(dut, seed_for("irq_sources"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "interrupt sources")
    sources = Sources(env)
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    errors = []
    for name, bit, counter, method in SOURCES:
        await exercise(env, name, bit, counter, getattr(sources, method), errors)

    # First error addresses, captured in response order
    first_write = await env.read(rp.REG_FIRST_WRITE_ERROR_LO) | await env.read(rp.REG_FIRST_WRITE_ERROR_HI) << 32
    if env.memory.errors_sent and first_write != env.memory.errors_sent[0]:
        errors.append(f"FIRST_WRITE_ERROR_ADDR {first_write:#x}, first failing burst {env.memory.errors_sent[0]:#x}")
    first_read = await env.read(fm.REG_FIRST_READ_ERROR_LO) | await env.read(fm.REG_FIRST_READ_ERROR_HI) << 32
    if env.reader.errors_sent and first_read != env.reader.errors_sent[0][1]:
        errors.append(f"FIRST_READ_ERROR_ADDR {first_read:#x}, first failing burst {env.reader.errors_sent[0][1]:#x}")
    env.stop_watchdog()
    report(errors, "interrupt sources")


@cocotb.test()
async def test_irq_overrun(dut):
    """FRAME_OVERRUN: reads held while four frames arrive, twice, with the enable, W1C and FRAMES_ABORTED.

    The first frame is held in its Doppler pass and the next two wait, so the
    fourth frame-start aborts the older waiting frame and takes its slot.
    """
    env = FrameEnv(dut, seed_for("irq_overrun"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "frame overrun")
    await env.start_frames(TINY_POST, irq_enable=0)
    hold = {"on": False}

    def held():
        while True:
            yield hold["on"]

    env.reader.ar_channel.set_pause_generator(held())

    async def overrun():
        before = await env.read(REG_FRAMES_ABORTED)
        dropped = await env.read(rp.REG_CHIRPS_DROPPED)
        waiting = len(env.frame_starts) + 1
        hold["on"] = True
        events = []
        for index in range(4):
            events += scene_events(env.rng, TINY_POST, [], first_delay=WAIT_GAP if index else 64)
        await env.run(events)
        hold["on"] = False
        done = await env.read(rp.REG_FRAMES_DONE)
        await env.wait_frames_done(done + 3, 4 * FRAME_CYCLES, "frames after the hold")
        await env.clock_cycles(2000)

        # The second frame of the four is the older waiting one, and every frame-start finds a slot
        aborted = await env.read(REG_ABORTED_FRAME)
        if aborted != waiting:
            errors.append(f"FRAME_OVERRUN: ABORTED_FRAME {aborted}, expected frame {waiting}")
        if await env.read(rp.REG_CHIRPS_DROPPED) != dropped:
            errors.append("FRAME_OVERRUN: chirps dropped, so a frame-start found no slot")
        return await env.read(REG_FRAMES_ABORTED) - before

    errors = []

    # Every overrun aborts exactly one waiting frame
    async def counted():
        count = await overrun()
        if count != 1:
            errors.append(f"FRAME_OVERRUN: {count} frames aborted by one overrun, expected 1")
        return 1

    await exercise(env, "FRAME_OVERRUN", rp.IRQ_FRAME_OVERRUN, REG_FRAMES_ABORTED, counted, errors)
    env.stop_watchdog()
    report(errors, "frame overrun")


@cocotb.test()
async def test_irq_counters(dut):
    """Every range counter against the model after frames with saturating outputs and a stray chirp."""
    env = FrameEnv(dut, seed_for("irq_counters"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "counters")
    saturating = replace(TINY, range_out_shift=0)
    await start_range(env, saturating, irq_enable=0)
    errors = []

    # A frame whose outputs clamp, then a stray chirp outside any frame
    events = frame_events(env.rng, saturating)
    await env.run(events)
    await env.wait_frames_done(1, FRAME_CYCLES, "saturating frame")
    await env.run([ChirpStart(radar_chirp(env.rng, 0, TINY.points), 40)])
    await env.clock_cycles(200)
    expected = {"frames_done": env.model.counters["frames_done"]}
    errors += await env.check_counters(expected)
    if env.model.counters["output_saturations"] == 0:
        errors.append("the stimulus clamped no output, so OUTPUT_SATURATIONS is not exercised")
    if env.model.counters["extra_chirps"] != 1:
        errors.append(f"model counts {env.model.counters['extra_chirps']} stray chirps, expected 1")
    env.stop_watchdog()
    report(errors, "counters")
