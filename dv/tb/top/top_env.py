"""Top-level testbench environment, range path"""

import logging
import os
import random
import time
from collections import deque
from dataclasses import dataclass, replace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiRamRead
from cocotbext.axi.axi_slave import AxiSlaveWrite
from cocotbext.axi.constants import AxiBurstType, AxiResp
from cocotbext.axi.memory import Memory

from attribution import Attribution, Burst
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 5
MEMORY_BYTES = 16 << 20
CUBE_BASES = (0x0010_0000, 0x0050_0000, 0x0090_0000)
UNUSED_BASE = 0x00F0_0000
AXI_BEAT_BYTES = 32
AXI_SIZE_CODE = 5
AXI_CACHE = 0b0011
MAX_WRITE_BURSTS = 128
MAX_LATENCY_CYCLES = 400
POLL_CYCLES = 256

# Cycles around a frame-start in which a slot seen released may still count as held
SLOT_MARGIN = 16

# Player record layout, see mrs_top_tb
DELAY_SHIFT = 12
FRAME_START_BIT = 1 << 11
CHIRP_START_BIT = 1 << 10
VALID_BIT = 1 << 9
MAX_DELAY = (1 << 20) - 1
PLAYER_DEPTH = 1 << 18

SPACING = ingest.MIN_VALID_SPACING

# Register values after reset, the shadow sizes follow the build under test
RESET_VALUES = {
    0x000: 0x4D52_5350,
    0x004: 0x0001_0000,
    0x008: 0,
    0x00C: 0,
    0x010: 0,
    0x014: 0,
    0x018: 0,
    0x01C: 0x0000_1111,
    0x020: 0,
    0x024: 0,
    **rp.reset_registers(),
    **{address: 0 for address in range(0x200, 0x258, 4)},
}

COUNTER_REGISTERS = {
    "chirps_stored": rp.REG_CHIRPS_STORED,
    "chirps_dropped": rp.REG_CHIRPS_DROPPED,
    "drop_cause": rp.REG_DROP_CAUSE,
    "extra_samples": rp.REG_EXTRA_SAMPLES,
    "extra_chirps": rp.REG_EXTRA_CHIRPS,
    "fft_overflows": rp.REG_FFT_OVERFLOWS,
    "output_saturations": rp.REG_OUTPUT_SATURATIONS,
    "config_errors": rp.REG_CONFIG_ERRORS,
    "frames_done": rp.REG_FRAMES_DONE,
}


def seed_for(name: str) -> int:
    """Return a per-test seed that follows the make SEED."""
    return int(os.environ.get("TB_SEED", "7")) * 1000 + sum(name.encode())


def log(message: str):
    cocotb.log.info(message)


# ---------------------------------------------------------------------------
# Stimulus


@dataclass
class FrameStart:
    delay: int = 64
    # False when the block is expected to find no descriptor slot for the frame
    taken: bool = True


@dataclass
class ChirpStart:
    chirp: ingest.Chirp
    delay: int = 40
    no_buffer: bool = False


@dataclass
class EndFrame:
    """CTRL.END_FRAME, written once the player has finished the events before it."""


def radar_chirp(rng, tx_slot, points, valids=None, lane_dc=None, exact_mean=None, tone_scale=1.0, slack=3):
    """Return a chirp of tones, noise and a DC offset per lane.

    exact_mean forces rhe(sum, n) of the first N samples of every lane to the
    given (I, Q) arrays.
    """
    valids = points if valids is None else valids
    lanes = ingest.NUM_LANES
    if lane_dc is None:
        lane_dc = rng.integers(-4000, 4000, (2, lanes))
    n = np.arange(valids)
    parts = []
    for part in range(2):
        signal = np.zeros((lanes, valids))
        for _ in range(2):
            frequency = rng.uniform(0.02, 0.45, (lanes, 1))
            amplitude = rng.uniform(500, 6000, (lanes, 1)) * tone_scale
            phase = rng.uniform(0, 2 * np.pi, (lanes, 1))
            signal += amplitude * np.cos(2 * np.pi * frequency * n + phase + part * np.pi / 2)
        signal += rng.normal(0, 300, (lanes, valids)) + lane_dc[part][:, None] + rng.integers(-200, 200, (lanes, 1))
        parts.append(np.clip(np.rint(signal), -30000, 30000).astype(np.int64))
    if exact_mean is not None:
        for part in range(2):
            delta = np.asarray(exact_mean[part], dtype=np.int64) * points - parts[part][:, :points].sum(axis=1)

            # Spread the correction over the chirp
            for lane in range(lanes):
                step, remainder = divmod(int(delta[lane]), points)
                parts[part][lane, :points] += step
                parts[part][lane, :remainder] += 1
            if np.abs(parts[part]).max() > 32767:
                raise ValueError("exact mean pushed a sample beyond 16 bits")
    gaps = np.concatenate([[rng.integers(2, 6)], rng.integers(SPACING, SPACING + slack + 1, valids - 1)])
    return ingest.Chirp(tx_slot=tx_slot, i=parts[0], q=parts[1], gaps=gaps.astype(np.int64))


def frame_events(rng, profile, chirp_gap=(20, 60), first_delay=64, **chirp_args):
    """Return a frame-start and T x L ordinary chirps, TX slots in turn."""
    events = [FrameStart(first_delay)]
    for position in range(profile.positions):
        chirp = radar_chirp(rng, position % profile.tx_slots, profile.points, **chirp_args)
        events.append(ChirpStart(chirp, int(rng.integers(*chirp_gap))))
    return events


def window_table(rng, points):
    """Return a tapered window with a few coefficients above 1.0."""
    table = np.zeros(ingest.WINDOW_ENTRIES, dtype=np.int64)
    half = points // 2
    taper = 0.54 - 0.46 * np.cos(np.pi * (np.arange(half) + 0.5) / half)
    values = np.rint(taper * ingest.WINDOW_UNITY * rng.uniform(0.95, 1.25, half)).astype(np.int64)
    table[:half] = np.clip(values, 0, (1 << 18) - 1)
    table[half:] = rng.integers(0, 1 << 18, ingest.WINDOW_ENTRIES - half)
    return [int(value) for value in table]


def player_records(events):
    """Turn front-end events into player records, one row of 17 words each."""
    rows = []
    for event in events:
        if isinstance(event, FrameStart):
            # Raise a frame-start without delay in the cycle of the record before it
            if event.delay == 0 and rows:
                rows[-1][-1, 0] |= np.uint64(FRAME_START_BIT)
                continue
            header = np.zeros((1, 17), dtype=np.uint64)
            header[0, 0] = min(event.delay, MAX_DELAY) << DELAY_SHIFT | FRAME_START_BIT
            rows.append(header)
        elif isinstance(event, ChirpStart):
            chirp = event.chirp
            start = np.zeros((1, 17), dtype=np.uint64)
            start[0, 0] = min(event.delay, MAX_DELAY) << DELAY_SHIFT | CHIRP_START_BIT | chirp.tx_slot
            valid = np.zeros((chirp.valids, 17), dtype=np.uint64)
            valid[:, 0] = (chirp.gaps.astype(np.uint64) << np.uint64(DELAY_SHIFT)) | np.uint64(VALID_BIT)
            words = (chirp.q.astype(np.int64) & 0xFFFF) << 16 | (chirp.i.astype(np.int64) & 0xFFFF)
            # Put lane 15 first, so lane 0 lands in the low bits
            valid[:, 1:] = words[::-1, :].T.astype(np.uint64)
            rows.extend([start, valid])
        else:
            raise TypeError(f"player cannot replay {event!r}")
    return np.concatenate(rows) if rows else np.zeros((0, 17), dtype=np.uint64)


def event_cycles(events) -> int:
    """Return the cycles that the player needs for a list of events."""
    total = 0
    for event in events:
        if isinstance(event, FrameStart):
            total += event.delay
        elif isinstance(event, ChirpStart):
            total += event.delay + int(event.chirp.gaps.sum())
    return total


def apply_events(model, events):
    """Feed events to the range path model in order."""
    for event in events:
        if isinstance(event, FrameStart):
            model.frame_start(taken=event.taken)
        elif isinstance(event, ChirpStart):
            model.chirp(event.chirp, no_buffer=event.no_buffer)
        elif isinstance(event, EndFrame):
            model.end_frame()


# ---------------------------------------------------------------------------
# Memory


class TileMemory(AxiSlaveWrite, Memory):
    """AXI write slave with response latency, error responses and a write log."""

    def __init__(self, bus, clock, reset, cycle_signal, size, rng):
        self.rng = rng
        self.cycle_signal = cycle_signal
        self.latency = (0, 0)
        self.back_to_back = False
        self.slow_addresses = {}
        self.error_addresses = set()
        self.log_entries = []
        self.errors_sent = []
        self.violations = []
        self.outstanding = 0
        self.max_outstanding = 0
        self._responses = deque()
        self._response_event = Event()
        self._responder = None
        self._last_due = 0
        self.resets = 0
        super().__init__(bus, clock, reset, reset_active_level=False, size=size, mem=bytearray(size))
        logging.getLogger(self.log.name).setLevel(logging.WARNING)

    def words(self) -> np.ndarray:
        return np.frombuffer(self.mem, dtype=np.uint32)

    def fill(self, rng):
        """Fill every byte with random data and forget the write log."""
        self.mem[:] = rng.integers(0, 256, self.size, dtype=np.uint8).tobytes()
        self.log_entries.clear()
        self.errors_sent.clear()
        self.violations.clear()
        self.max_outstanding = 0

    def _now(self) -> int:
        return int(self.cycle_signal.value)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self.resets += 1
            if self._responder is not None:
                self._responder.cancel()
                self._responder = None
            self._responses.clear()
            self.outstanding = 0
            self._last_due = 0
        elif self._responder is None:
            self._responder = cocotb.start_soon(self._respond())

    def _check(self, condition, message):
        if not condition and len(self.violations) < 20:
            self.violations.append(message)

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)

            # Check the fixed burst attributes
            self._check(int(aw.awsize) == AXI_SIZE_CODE, f"awsize {int(aw.awsize)} at {address:#x}")
            self._check(int(aw.awburst) == AxiBurstType.INCR, f"awburst {int(aw.awburst)} at {address:#x}")
            self._check(int(aw.awid) == 0, f"awid {int(aw.awid)} at {address:#x}")
            self._check(int(aw.awcache) == AXI_CACHE, f"awcache {int(aw.awcache)} at {address:#x}")
            self._check(int(aw.awlock) == 0 and int(aw.awprot) == 0 and int(aw.awqos) == 0,
                        f"awlock, awprot or awqos set at {address:#x}")
            self._check(address % AXI_BEAT_BYTES == 0, f"unaligned burst {address:#x}")
            self._check(address // 4096 == (address + beats * AXI_BEAT_BYTES - 1) // 4096,
                        f"burst crosses 4 KiB at {address:#x}")
            self._check(self.outstanding <= MAX_WRITE_BURSTS + 2, f"{self.outstanding} bursts outstanding")

            # Take the beats, write unless the burst fails
            failing = address in self.error_addresses
            data = []
            for beat in range(beats):
                w = await self.w_channel.recv()
                strobes = int(w.wstrb)
                self._check(strobes == (1 << AXI_BEAT_BYTES) - 1, f"wstrb {strobes:#x} at {address:#x}")
                self._check(int(w.wlast) == (beat == beats - 1), f"wlast wrong on beat {beat} at {address:#x}")
                data.append(int(w.wdata).to_bytes(AXI_BEAT_BYTES, "little"))
                if not failing and address + (beat + 1) * AXI_BEAT_BYTES <= self.size:
                    self.write(address + beat * AXI_BEAT_BYTES, data[-1])
            burst = Burst(address, beats, self._now(), b"".join(data), self.resets, failing)
            self.log_entries.append(burst)

            # Queue the response behind the earlier ones
            low, high = self.slow_addresses.get(address, self.latency)
            due = max(self._last_due, self._now() + int(self.rng.integers(low, high + 1)))
            self._last_due = due
            self._responses.append((due, int(aw.awid), failing, address, burst))
            self._response_event.set()

    async def _respond(self):
        while True:
            if not self._responses:
                self._response_event.clear()
                await self._response_event.wait()
                continue
            due, bid, failing, address, burst = self._responses[0]
            wait = due - self._now()
            if wait > 0:
                await Timer(wait * CLOCK_PERIOD_PS, unit="ps")
                await RisingEdge(self.clock)
                continue
            self._responses.popleft()
            b = self.b_channel._transaction_obj()
            b.bid = bid
            b.bresp = AxiResp.SLVERR if failing else AxiResp.OKAY
            if self.back_to_back:
                # Queue the next response as soon as this one is driven, so that
                # responses can follow in consecutive cycles. Waiting for the
                # channel to go idle gives one every other cycle. The handshake
                # is taken to come in the next cycle, because axi_bready is high
                # while the block is out of reset.
                self.b_channel.dequeue_event.clear()
                await self.b_channel.send(b)
                await self.b_channel.dequeue_event.wait()
                burst.response = self._now() + 1
            else:
                await self.b_channel.send(b)
                await self.b_channel.wait()
                burst.response = self._now()
            self.outstanding -= 1
            if failing:
                self.errors_sent.append(address)


class CountingRamRead(AxiRamRead):
    """AXI read slave that counts its beats."""

    beats = 0

    async def _read(self, address, length):
        self.beats += 1
        return await super()._read(address, length)


def random_pause(rng, probability):
    """Yield a pause flag per cycle."""
    while True:
        yield rng.random() < probability


# ---------------------------------------------------------------------------
# Environment


class TopEnv:
    """mrs_top with its player, APB host and AXI memory."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.pause_rng = random.Random(seed)
        self.started = time.time()
        self.tables = {}
        self.model = rp.RangePathModel(self.tables)

        # Stop at once when the model sizes are not those of the build
        built = (int(dut.FftLogMaxSize.value), int(dut.AngleLogMaxAzimuth.value))
        expected = (rp.FFT_LOG_MAX_SIZE, rp.ANGLE_LOG_MAX_AZIMUTH)
        if built != expected:
            raise RuntimeError(f"mrs_top_tb is built with FftLogMaxSize, AngleLogMaxAzimuth {built}, the model "
                               f"expects {expected}: give FFT_LOG_MAX_SIZE and ANGLE_LOG_MAX_AZIMUTH to make")

        dut.rst_n.value = 0
        dut.player_load.value = 0
        dut.player_length.value = 0
        self.clock = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps")
        self.clock_running = False

        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, timeout_max=2000)
        logging.getLogger(self.apb.log.name).setLevel(logging.WARNING)
        # Sample PSLVERR here instead, because the host raises a mismatch in its own task.
        self.apb.pslverr_present = False
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0
        bus = AxiBus.from_prefix(dut, "axi")
        self.memory = TileMemory(bus.write, dut.clk, dut.rst_n, dut.cycle_count, MEMORY_BYTES, self.rng)
        self.reader = CountingRamRead(bus.read, dut.clk, dut.rst_n, reset_active_level=False, mem=self.memory.mem)
        logging.getLogger(self.reader.log.name).setLevel(logging.WARNING)
        self.memory.fill(self.rng)
        self.fill = self.memory.words().copy()
        self.watchdog = None
        self.player_file = cocotb.plusargs.get("player_file", "player.hex")
        self.frame_starts = []
        self.known_slots = {}
        self.waiting_aborts = {}
        self.slot_choices = {}
        self.slot_errors = []
        self._placed = None
        self._owners = (None, None)
        cocotb.start_soon(self._watch_frame_starts())
        cocotb.start_soon(self._forget_frame_starts())

    # time and reset

    async def _watch_frame_starts(self):
        """Keep the cycle of every fe_frame_start since the last reset, one per high cycle."""
        dut = self.dut
        while True:
            await RisingEdge(dut.fe_frame_start)
            await FallingEdge(dut.clk)
            while int(dut.fe_frame_start.value):
                if int(dut.rst_n.value):
                    self.frame_starts.append(self.cycles())
                await FallingEdge(dut.clk)

    async def _forget_frame_starts(self):
        """Restart the frame numbers at each reset, as the block does."""
        while True:
            await FallingEdge(self.dut.rst_n)
            self.frame_starts.clear()

    def cycles(self) -> int:
        return int(self.dut.cycle_count.value)

    @property
    def lanes(self) -> int:
        """Lane count of the ingest, fewer than 16 in a reduced build."""
        return int(self.dut.lane_count.value)

    @property
    def read_beats(self) -> int:
        return self.reader.beats

    def pause_gen(self, probability):
        return random_pause(self.pause_rng, probability)

    def progress(self, message):
        log(f"[{time.time() - self.started:7.1f} s] {message}")

    async def clock_cycles(self, count):
        if count > 0:
            await Timer(count * CLOCK_PERIOD_PS, unit="ps")
        await RisingEdge(self.dut.clk)

    def start_watchdog(self, cycles, label):
        """Fail the test when it runs longer than its cycle budget."""
        if self.watchdog is not None:
            self.watchdog.cancel()

        async def expire():
            await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")
            raise AssertionError(f"cycle watchdog: {label} still running after {cycles} cycles")

        self.watchdog = cocotb.start_soon(expire())

    def stop_watchdog(self):
        if self.watchdog is not None:
            self.watchdog.cancel()
            self.watchdog = None

    async def reset(self, cycles=RESET_CYCLES):
        """Reset the block and the memory model, then refill memory."""
        self.dut.rst_n.value = 0
        self.dut.player_load.value = 0

        # Start the clock only after a falling rst_n edge, so no flop leaves its random initial
        # state on a clock edge and no clocked assertion samples it.
        if not self.clock_running:
            self.dut.rst_n.value = 1
            await Timer(CLOCK_PERIOD_PS, unit="ps")
            self.dut.rst_n.value = 0
            await Timer(CLOCK_PERIOD_PS, unit="ps")
            self.clock.start()
            self.clock_running = True
        await self.clock_cycles(cycles)
        self.dut.rst_n.value = 1
        self.model.ingest.lanes = self.lanes
        self.model.reset()
        self.known_slots.clear()
        self.waiting_aborts.clear()
        self._placed = None
        await self.clock_cycles(4)

    # host port

    async def access(self, address, value=None):
        """Run one APB access and return its read data and PSLVERR."""
        if value is None:
            data = int.from_bytes(await self.apb.read(address), "little")
        else:
            await self.apb.write(address, value)
            data = 0

        # Read PSLVERR at the falling edge where the host saw pready
        return data, int(self.dut.apb_pslverr.value)

    async def read(self, address, error=False) -> int:
        data, slave_error = await self.access(address)
        if slave_error != error:
            raise AssertionError(f"read of {address:#06x}: PSLVERR {slave_error}, expected {int(error)}")
        return data

    async def write(self, address, value, error=False):
        _, slave_error = await self.access(address, value)
        if slave_error != error:
            raise AssertionError(f"write of {address:#06x}: PSLVERR {slave_error}, expected {int(error)}")

    async def enable(self):
        await self.write(rp.REG_CTRL, rp.CTRL_ENABLE)

    async def load_window(self, bank, table):
        """Write a range window bank and remember it for the model."""
        self.progress(f"loading range window bank {bank}")
        for index, value in enumerate(table):
            await self.write(0x4000 + 0x2000 * bank + 4 * index, value)
        self.tables[bank] = list(table)

    async def set_profile(self, profile, commit=True):
        """Write every range shadow register, then commit."""
        for address, value in profile.registers():
            await self.write(address, value)
        self.model.shadow_write()
        if commit:
            await self.write(rp.REG_COMMIT, 1)
            self.model.commit(profile)

    async def read_counters(self) -> dict:
        values = {name: await self.read(address) for name, address in COUNTER_REGISTERS.items()}
        values["busy_cycles"] = await self.read(rp.REG_BUSY_CYCLES_0) + await self.read(rp.REG_BUSY_CYCLES_1)
        return values

    # front end

    async def play_segment(self, segment):
        records = player_records(segment)
        if len(records) > PLAYER_DEPTH:
            raise ValueError(f"{len(records)} records exceed the player depth")
        path = self.player_file
        os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
        np.savetxt(path, records, fmt="%08x", delimiter="")
        expected = event_cycles(segment)
        self.progress(f"playing {len(records)} records, about {expected} cycles")
        self.dut.player_length.value = len(records)
        self.dut.player_load.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.player_load.value = 0
        await self.clock_cycles(2)
        limit = expected + 1000
        start = self.cycles()
        while int(self.dut.player_busy.value):
            if self.cycles() - start > limit:
                raise AssertionError(f"player still busy after {limit} cycles")
            await First(FallingEdge(self.dut.player_busy), Timer(limit * CLOCK_PERIOD_PS, unit="ps"))
        self.progress(f"player done after {self.cycles() - start} cycles")

    async def run(self, events):
        """Play events and END_FRAME commands in order and update the model."""
        segment = []
        for event in events:
            if isinstance(event, EndFrame):
                if segment:
                    await self.play_segment(segment)
                    segment = []
                await self.clock_cycles(16)
                await self.write(rp.REG_CTRL, rp.CTRL_ENABLE | rp.CTRL_END_FRAME)
                self.progress("END_FRAME written")
            else:
                segment.append(event)
        if segment:
            await self.play_segment(segment)
        apply_events(self.model, events)

    async def wait_irq(self, mask, cycles, label):
        """Poll IRQ_STATUS until every bit of mask is set."""
        start = self.cycles()
        while True:
            status = await self.read(rp.REG_IRQ_STATUS)
            if status & mask == mask:
                self.progress(f"{label} after {self.cycles() - start} cycles, IRQ_STATUS {status:#x}")
                return status
            if self.cycles() - start > cycles:
                raise AssertionError(f"{label}: IRQ_STATUS {status:#x} lacks {mask:#x} after {cycles} cycles")
            await self.clock_cycles(POLL_CYCLES)

    # checks

    def expected_image(self, error_tiles=()):
        """Return the expected memory words after every modelled frame.

        error_tiles holds the tile addresses that failed in every frame, or a
        dict of them by frame number, because a later frame in the same slot
        writes over the tiles that failed in an earlier one.
        """
        self.place_frames()
        image = self.fill.copy()
        for frame in self.model.frames:
            failed = set(error_tiles.get(frame.number, ()) if isinstance(error_tiles, dict) else error_tiles)
            addresses = np.fromiter(frame.words.keys(), dtype=np.int64, count=len(frame.words))
            values = np.fromiter(frame.words.values(), dtype=np.uint32, count=len(frame.words))
            if failed:
                keep = np.array([address - (address - frame.base) % rp.TILE_BYTES not in failed for address in addresses],
                                dtype=bool)
                addresses, values = addresses[keep], values[keep]
            image[addresses // 4] = values
        return image

    def locate(self, address):
        """Describe a byte address as a cube element when it is in one."""
        for frame in self.model.frames:
            profile = frame.profile
            offset = address - frame.base
            if 0 <= offset < profile.cube_bytes():
                word = offset // 4
                kept = word // 16 // (profile.channels * profile.loops) * 16 + word % 16
                tile = word // 16
                loop = tile % profile.loops
                channel = tile // profile.loops % profile.channels
                return f"frame {frame.number} bin {kept} channel {channel} loop {loop}"
        return "outside every cube"

    def read_log(self):
        """Return the read bursts since the last reset, none on this read side."""
        return []

    def write_log(self):
        """Return the write bursts since the last reset, in bus order."""
        return [burst for burst in self.memory.log_entries if burst.epoch == self.memory.resets]

    def frame_release(self, frame, writes):
        """Return the cycle at which a frame was seen done, or None while it is live.

        A frame with post-processing is done at the response of its list
        header, a range-only frame at the last response of its tiles. A frame
        aborted while waiting is never seen done, because the frame-start
        that aborts it frees its slot.
        """
        number = frame.number
        if number in self.waiting_aborts:
            return None
        start = self.frame_starts[number]
        if frame.profile.post_enable:
            bases = set(getattr(frame.profile, "list_bases", ()))
            for burst in writes:
                if burst.cycle >= start and burst.address in bases and burst.beats == 1 and not burst.failed \
                        and burst.beat(0) & 0xFFFF_FFFF == number:
                    return burst.response
            return None
        low, high = frame.base, frame.base + frame.profile.cube_bytes()
        tiles = [burst for burst in writes if burst.cycle >= start and low <= burst.address < high][:len(frame.tiles)]
        if len(tiles) < len(frame.tiles) or any(burst.response is None for burst in tiles):
            return None
        return max((burst.response for burst in tiles), default=start)

    def place_frames(self):
        """Move every taken frame's range cube to the slot that the rule gives, and number its list base.

        The slot model runs on the frame-starts and the releases seen on the
        bus. When a release falls within SLOT_MARGIN cycles of a frame-start,
        the first range write after it picks among the slots that the rule
        allows. known_slots fixes the slot of a frame, and waiting_aborts names
        the frame-start that aborted a waiting frame.
        """
        frames = self.model.frames
        writes = self.write_log()
        key = (len(frames), len(self.frame_starts), len(writes), sum(burst.response is not None for burst in writes),
               tuple(sorted(self.known_slots.items())), tuple(sorted(self.waiting_aborts.items())))
        if self._placed == key:
            return False
        self._placed = key
        by_number = {frame.number: frame for frame in frames}
        victims = {aborter: victim for victim, aborter in self.waiting_aborts.items()}
        replay = fm.SlotReplay(lambda number: self.frame_release(by_number[number], writes), SLOT_MARGIN)
        moved = False
        self.slot_choices, self.slot_errors = {}, []

        for frame in frames:
            if not frame.taken or frame.number >= len(self.frame_starts):
                continue
            start = self.frame_starts[frame.number]

            # Pick by the cube that the first range write after the margin falls in
            def first_write(candidates, frame=frame, start=start):
                size = frame.profile.cube_bytes()
                for burst in writes:
                    if burst.cycle > start + SLOT_MARGIN:
                        hits = [slot for slot in candidates
                                if 0 <= burst.address - frame.profile.range_cube_bases[slot] < size]
                        if len(hits) == 1:
                            return hits[0]
                return None

            choice = replay.frame_start(frame.number, start, frame.profile.post_enable,
                                        self.known_slots.get(frame.number), victims.get(frame.number), first_write)
            self.slot_choices[frame.number] = choice
            if choice.slot is None:
                self.slot_errors.append(f"frame {frame.number}: no free slot at its frame-start (cycle {start}), "
                                        f"slots {choice.held} held")
                continue
            moved |= fm.place_range_cube(frame, frame.profile.range_cube_bases[choice.slot])
            frame.slot = choice.slot
        replay.drain()
        self.slot_errors += replay.errors

        # Number the list bases in the order of the Doppler passes
        for number, placed in replay.slots.frames.items():
            by_number[number].list_index = placed.list_index
        return moved

    def attribution(self) -> Attribution:
        """Give every write burst so far to its frame, computed again only when something was added."""
        self.place_frames()
        frames = self.model.frames
        writes, reads = self.write_log(), self.read_log()
        key = (len(frames), frames[0].number if frames else None, len(self.frame_starts), len(writes), len(reads),
               self._placed)
        if self._owners[0] != key:
            self._owners = (key, Attribution(frames, self.frame_starts, writes, reads))
        return self._owners[1]

    def owner_errors(self):
        """Return the writes with no owner or with two."""
        owners = self.attribution()
        self.progress(f"write owners: {owners.summary()}, slots "
                      + ", ".join(f"{number}:{choice.slot}" for number, choice in sorted(self.slot_choices.items())))
        return [f"slot: {message}" for message in self.slot_errors] + [f"owner: {message}" for message in owners.errors]

    def range_tile_errors(self):
        """Compare the range tiles given to each frame with the model, tile by tile."""
        owners = self.attribution()
        errors = []
        for number in sorted(owners.frames):
            errors += owners.range_errors(number)
        return errors

    def check_memory(self, error_tiles=()):
        """Compare the whole memory with the model and the write log with the tiles."""
        errors = []
        expected = self.expected_image(error_tiles)
        actual = self.memory.words()
        wrong = np.flatnonzero(expected != actual)
        words = sum(len(frame.words) for frame in self.model.frames)
        self.progress(f"comparing {actual.size} memory words, {words} written by the model, {wrong.size} differ")
        for index in wrong[:12]:
            address = int(index) * 4
            errors.append(
                f"word {address:#x} ({self.locate(address)}): expected {int(expected[index]):#010x}, "
                f"seen {int(actual[index]):#010x}, fill {int(self.fill[index]):#010x}")
        if wrong.size > 12:
            errors.append(f"... {wrong.size} words differ in all")

        # Give every burst to its frame and check each frame's tiles
        self.progress(f"{len(self.memory.log_entries)} write bursts seen, "
                      f"{sum(len(frame.tiles) for frame in self.model.frames)} tiles expected")
        errors += self.owner_errors()
        errors += self.range_tile_errors()
        errors.extend(f"AXI rule: {message}" for message in self.memory.violations)
        return errors

    async def check_counters(self, extra_expected=None):
        """Compare the counters and IRQ_STATUS with the model."""
        errors = []
        expected = dict(self.model.counters)
        expected.update(extra_expected or {})
        seen = await self.read_counters()
        for name, value in expected.items():
            if name in seen and seen[name] != value:
                errors.append(f"{name}: expected {value}, seen {seen[name]}")
        self.progress("counters " + ", ".join(f"{name} {seen[name]}" for name in seen))
        return errors


def report(errors, label):
    """Fail with every collected mismatch."""
    if errors:
        for line in errors:
            cocotb.log.error(f"{label}: {line}")
        raise AssertionError(f"{label}: {len(errors)} mismatches, first: {errors[0]}")
    log(f"{label}: passed")


def fit_lanes(profile, lanes):
    """Move the receivers of a profile to the lowest lanes when it uses a lane beyond the ingest."""
    if profile.lane_mask >> lanes == 0:
        return profile
    if profile.lanes > lanes:
        raise ValueError(f"{profile.lanes} receivers do not fit an ingest of {lanes} lanes")
    return replace(profile, lane_mask=(1 << profile.lanes) - 1)


async def start_range(env, profile, bank=1, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_AXI_WRITE_ERROR):
    """Load a window, commit a profile and enable the block."""
    if profile.range_window_enable:
        await env.load_window(bank, window_table(env.rng, profile.points))
    await env.set_profile(profile)
    await env.write(rp.REG_IRQ_ENABLE, irq_enable)
    env.model_irq_enable = irq_enable
    await env.enable()


def frame_budget(profile, frames=1) -> int:
    """Cycle budget of a test: chirps at up to 11 cycles a valid, plus drain."""
    chirp = profile.points * (SPACING + 3) + 80
    return frames * (profile.positions * chirp + 40 * profile.points + 60_000) + 4 * ingest.WINDOW_ENTRIES
