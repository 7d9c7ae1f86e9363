"""Doppler reader gathers, abort and transform stream against the memory contents"""

import os
import random
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiRamRead, AxiReadBus
from cocotbext.axi.constants import AxiResp

from mrs_model import detection as det
from unit_bench import load_package

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 5
MEMORY_BYTES = 1 << 22
BEAT_BYTES = 32
ELEMENT_BYTES = 4
BLOCK_BYTES = 512
TILE_BINS = 16
TILE_BYTES = TILE_BINS * ELEMENT_BYTES
BURST_BEATS = 16
BEAT_ELEMENTS = BEAT_BYTES // ELEMENT_BYTES
ONE_US_CYCLES = 400
WINDOW_ENTRIES = 256
WINDOW_BANKS = 4
WINDOW_UNITY = 1 << 17

# Read bursts in flight against a slow memory, from Interface, Ports
READ_BURSTS_IN_FLIGHT = 32

# Cycles after the abort in which a burst of the pass may still be offered
ABORT_ISSUE_CYCLES = 2

# The next transform follows at once when its block was complete this many cycles earlier
STREAM_READY_CYCLES = 8

# Gathers live above the range cubes
GATHER_BASE = 0x0020_0000


PKG = load_package()
MAX_READ_BURSTS = PKG["MaxReadBursts"]
BASE_ALIGN = 1 << PKG["BaseAlignBits"]
TAG_COUNT = 1 << PKG["GatherTagWidth"]
JOB_DOPPLER = 1

# Descriptor fields from the least significant end
DESC_FIELDS = [
    ("bin_count", PKG["BinCountWidth"]),
    ("bin_start", PKG["BinWidth"]),
    ("out_shift", PKG["OutShiftWidth"]),
    ("fft_shift", PKG["FftShiftWidth"]),
    ("aux", PKG["AuxWidth"]),
    ("index", PKG["IndexWidth"]),
    ("channel", PKG["ChannelWidth"]),
    ("frame", PKG["FrameIdWidth"]),
    ("job", 2),
]


def seed_for(name: str) -> int:
    """Return a per-test seed that follows the make SEED."""
    return int(os.environ.get("TB_SEED", "7")) * 1000 + sum(name.encode())


def log(message: str):
    cocotb.log.info(message)


def unpack_desc(value: int) -> dict:
    fields = {}
    for name, width in DESC_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def signed16(value: int) -> int:
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def gather_bursts(address: int, beats: int) -> list:
    """Split a gather the way the specification does: up to 16 beats, never across 512 bytes."""
    bursts = []
    while beats:
        room = BURST_BEATS - (address // BEAT_BYTES) % BURST_BEATS
        count = min(room, beats)
        bursts.append((address, count))
        address += count * BEAT_BYTES
        beats -= count
    return bursts


def random_pause(rng, probability):
    while True:
        yield rng.random() < probability


# ---------------------------------------------------------------------------
# Memory


class LatencyRam(AxiRamRead):
    """AXI read memory that answers bursts in order, each no earlier than its latency after AR.

    A beat whose address is in error_addresses returns SLVERR with the memory
    contents, so a reader that ignores RRESP shows in the data.
    """

    def __init__(self, bus, clock, reset, cycle_signal, rng, contents):
        self.cycle_signal = cycle_signal
        self.rng = rng
        self.latency = (0, 0)
        self.error_addresses = set()
        self._queue = deque()
        self._queued = Event()
        self._server = None
        self._last_due = 0
        super().__init__(bus, clock, reset, reset_active_level=False, mem=bytearray(contents))

    def _now(self) -> int:
        return int(self.cycle_signal.value)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._server is not None:
                self._server.cancel()
                self._server = None
            self._queue.clear()
            self._last_due = 0
        elif self._server is None:
            self._server = cocotb.start_soon(self._serve())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            low, high = self.latency
            due = max(self._last_due, self._now() + self.rng.randint(low, high))
            self._last_due = due
            self._queue.append((due, int(ar.araddr), int(ar.arlen) + 1))
            self._queued.set()

    async def _serve(self):
        while True:
            if not self._queue:
                self._queued.clear()
                await self._queued.wait()
                continue
            due, address, beats = self._queue[0]
            wait = due - self._now()
            if wait > 0:
                await Timer(wait * CLOCK_PERIOD_PS, unit="ps")
                await RisingEdge(self.clock)
                continue
            self._queue.popleft()
            for beat in range(beats):
                beat_address = address + beat * BEAT_BYTES
                r = self.r_channel._transaction_obj()
                r.rid = 0
                r.rlast = beat == beats - 1
                r.rdata = int.from_bytes(self.read(beat_address % self.size, BEAT_BYTES), "little")
                r.rresp = AxiResp.SLVERR if beat_address in self.error_addresses else AxiResp.OKAY
                await self.r_channel.send(r)


# ---------------------------------------------------------------------------
# Stimulus descriptions


@dataclass
class Pass:
    """One Doppler pass: the frame slot, its profile and the chirps missing from its map."""

    slot: int
    rx: int
    tx: int
    log_loops: int
    bins: int
    base: int
    out_shift: int = 2
    window_enable: bool = False
    window_bank: int = 0
    missing: set = field(default_factory=set)

    @property
    def loops(self):
        return 1 << self.log_loops

    @property
    def channels(self):
        return self.rx * self.tx

    def element_address(self, k, v, loop):
        return self.base + ((k // TILE_BINS) * self.channels + v) * self.loops * TILE_BYTES + \
            loop * TILE_BYTES + (k % TILE_BINS) * ELEMENT_BYTES

    @property
    def blocks(self):
        """Blocks of 16 kept bins, the last one of 8 when K mod 16 is 8."""
        return -(-self.bins // TILE_BINS)

    def block_bins(self, block):
        return min(TILE_BINS, self.bins - block * TILE_BINS)

    def bursts(self):
        """Every tile is read whole, so a block of 8 bins reads as many bursts as one of 16."""
        span = self.loops * TILE_BYTES
        bursts = []
        for block in range(self.blocks):
            for channel in range(self.channels):
                start = self.base + (block * self.channels + channel) * span
                bursts += [(address, BURST_BEATS) for address in range(start, start + span, BURST_BEATS * BEAT_BYTES)]
        return bursts

    def transform_order(self, lane):
        """Return (k, v, block) in the order the lane offers them: bin, then channel, then block of 16 bins."""
        order = []
        for block in range(self.blocks):
            for channel in range(self.channels):
                for offset in range(lane, self.block_bins(block), 2):
                    order.append((block * TILE_BINS + offset, channel, block * self.channels + channel))
        return order


@dataclass
class Gather:
    address: int
    beats: int
    lane: int
    frame: int
    tag: int


# ---------------------------------------------------------------------------
# Environment


class ReaderEnv:
    """mrs_doppler_reader with an AXI read memory, a gather source and two transform sinks."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        seed = seed_for(name)
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        contents = self.np_rng.integers(0, 256, MEMORY_BYTES, dtype=np.uint8)
        self.words = contents.view("<u4").astype(np.int64)
        self.window_tables = self.np_rng.integers(0, WINDOW_UNITY + 1, (WINDOW_BANKS, WINDOW_ENTRIES))
        self.ram = LatencyRam(AxiReadBus.from_prefix(dut, "axi"), dut.clk, dut.rst_n, dut.cycle_count,
                              random.Random(seed + 1), contents.tobytes())
        self.gathers = deque()
        self.gathers_sent = []
        self.gather_idle = 0.0
        self.lane_ready = [1.0, 1.0]
        self.passes = {}
        self.watchdog_cycles = 0
        self.deadline = 0

        # Observed traffic
        self.ar_log = []
        self.r_last = []
        self.max_outstanding = 0
        self.violations = []
        self.transforms = [[], []]
        self.partial = [None, None]
        self.offers = [[], []]
        self.elements = []
        self.errors = []
        self.done = []
        self.abort_cycle = None
        self.block_changes = []
        self.offering = [False, False]
        self.gather_first_issue = {}
        self.gathers_done = 0
        self.max_gathers_in_flight = 0

    # Setup

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        dut.rst_n.value = 0
        for name in ("seq_dr_start", "seq_dr_frame", "seq_dr_abort", "seq_dr_open", "seq_dr_open_frame",
                     "ing_dr_chirp_stored", "ing_dr_chirp_frame", "ing_dr_chirp_loop", "ing_dr_chirp_tx",
                     "lane0_ready", "lane1_ready", "gather_valid", "gather_addr", "gather_beats", "gather_lane",
                     "gather_frame", "gather_tag", "host_dr_window_coef", "frame_rx_count", "frame_tx_slots",
                     "frame_channel_count", "frame_log_loops", "frame_bin_count", "frame_out_shift",
                     "frame_window_enable", "frame_window_bank", "frame_cube_base", "frame_cube_select"):
            getattr(dut, name).value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._drive_ready())
        cocotb.start_soon(self._drive_gathers())
        cocotb.start_soon(self._answer_window())

    def start_watchdog(self, cycles):
        self.watchdog_cycles = cycles
        self.deadline = self.cycle() + cycles

    def cycle(self) -> int:
        return int(self.dut.cycle_count.value)

    async def wait_until(self, condition, label):
        """Wait on clock edges until condition holds, failing when the watchdog runs out."""
        while not condition():
            if self.cycle() > self.deadline:
                raise AssertionError(f"{self.name}: watchdog, {label} not reached after {self.watchdog_cycles} cycles")
            await RisingEdge(self.dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def set_memory_timing(self, latency, r_gap=0.0, ar_stall=0.0):
        self.ram.latency = latency
        self.ram.r_channel.set_pause_generator(random_pause(random.Random(self.rng.random()), r_gap))
        self.ram.ar_channel.set_pause_generator(random_pause(random.Random(self.rng.random()), ar_stall))

    def load_slot(self, doppler: Pass):
        """Write the pass's descriptor fields into its slot."""
        dut = self.dut
        self.passes[doppler.slot] = doppler

        def put(name, width, value):
            signal = getattr(dut, name)
            current = int(signal.value)
            mask = ((1 << width) - 1) << (doppler.slot * width)
            signal.value = (current & ~mask) | (value << (doppler.slot * width))

        put("frame_rx_count", 5, doppler.rx)
        put("frame_tx_slots", PKG["TxSlotWidth"], doppler.tx)
        put("frame_channel_count", PKG["ChannelWidth"], doppler.channels)
        put("frame_log_loops", 4, doppler.log_loops)
        put("frame_bin_count", PKG["BinCountWidth"], doppler.bins)
        put("frame_out_shift", PKG["OutShiftWidth"], doppler.out_shift)
        put("frame_window_enable", 1, int(doppler.window_enable))
        put("frame_window_bank", 2, doppler.window_bank)
        put("frame_cube_base", PKG["AxiAddrWidth"] - PKG["BaseAlignBits"], doppler.base // BASE_ALIGN)
        put("frame_cube_select", 2, self.rng.randrange(3))

    async def open_slot(self, doppler: Pass):
        """Open the slot and store every chirp of the map except the missing ones."""
        dut = self.dut
        self.load_slot(doppler)
        await RisingEdge(dut.clk)
        dut.seq_dr_open.value = 1
        dut.seq_dr_open_frame.value = doppler.slot
        await RisingEdge(dut.clk)
        dut.seq_dr_open.value = 0
        stored = [(tx, loop) for loop in range(doppler.loops) for tx in range(doppler.tx)
                  if (tx, loop) not in doppler.missing]
        for tx, loop in stored:
            dut.ing_dr_chirp_stored.value = 1
            dut.ing_dr_chirp_frame.value = doppler.slot
            dut.ing_dr_chirp_loop.value = loop
            dut.ing_dr_chirp_tx.value = tx
            await RisingEdge(dut.clk)
            dut.ing_dr_chirp_stored.value = 0
            await self.cycles(7)
        log(f"{self.name}: slot {doppler.slot} opened, {len(stored)} chirps stored, "
            f"{len(doppler.missing)} missing")

    async def start_pass(self, doppler: Pass, abort_after_start=False):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.seq_dr_start.value = 1
        dut.seq_dr_frame.value = doppler.slot
        await RisingEdge(dut.clk)
        dut.seq_dr_start.value = 0
        if abort_after_start:
            dut.seq_dr_abort.value = 1
        log(f"{self.name}: pass on slot {doppler.slot} started, K {doppler.bins}, V {doppler.channels}, "
            f"L {doppler.loops}, window {'on' if doppler.window_enable else 'off'}")

    def send_gathers(self, gathers):
        self.gathers.extend(gathers)

    # Drivers and monitor

    async def _drive_ready(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.lane0_ready.value = int(self.rng.random() < self.lane_ready[0])
            dut.lane1_ready.value = int(self.rng.random() < self.lane_ready[1])

    async def _drive_gathers(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            while self.gathers and self.rng.random() >= self.gather_idle:
                request = self.gathers.popleft()
                dut.gather_valid.value = 1
                dut.gather_addr.value = request.address
                dut.gather_beats.value = request.beats
                dut.gather_lane.value = request.lane
                dut.gather_frame.value = request.frame
                dut.gather_tag.value = request.tag
                while True:
                    await ReadOnly()
                    taken = int(dut.gather_ready.value)
                    await RisingEdge(dut.clk)
                    if taken:
                        break
                self.gathers_sent.append(request)
            dut.gather_valid.value = 0

    async def _answer_window(self):
        """Answer each window read two cycles after its request."""
        dut = self.dut
        requests = deque([None, None])
        while True:
            await RisingEdge(dut.clk)
            answer = requests.popleft()
            if answer is not None:
                dut.host_dr_window_coef.value = int(self.window_tables[answer[0]][answer[1]])
            await ReadOnly()
            if int(dut.dr_host_window_valid.value):
                requests.append((int(dut.dr_host_window_bank.value), int(dut.dr_host_window_index.value)))
            else:
                requests.append(None)

    def _violation(self, message):
        if len(self.violations) < 20:
            self.violations.append(message)

    async def _monitor(self):
        dut = self.dut
        ar_since = None
        outstanding = 0
        pending = deque()
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = int(dut.cycle_count.value)
            written = int(dut.blocks_written.value)
            if not self.block_changes or self.block_changes[-1][1] != written:
                self.block_changes.append((cycle, written))

            # AR offers and handshakes
            if int(dut.axi_arvalid.value):
                if ar_since is None:
                    ar_since = cycle
                if int(dut.axi_arready.value):
                    address = int(dut.axi_araddr.value)
                    beats = int(dut.axi_arlen.value) + 1
                    self.ar_log.append((ar_since, cycle, address, beats))
                    pending.append(address)
                    outstanding += 1
                    ar_since = None
                    for index, first in self._gathers_of(address):
                        self.gather_first_issue.setdefault(index, cycle)
            if outstanding and not int(dut.axi_rready.value):
                self._violation(f"rready low with {outstanding} bursts outstanding at cycle {cycle}")
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rlast.value):
                self.r_last.append((cycle, pending.popleft() if pending else None))
                outstanding -= 1
            self.max_outstanding = max(self.max_outstanding, outstanding)
            if outstanding > MAX_READ_BURSTS:
                self._violation(f"{outstanding} read bursts outstanding at cycle {cycle}")

            # Transform streams
            for lane in (0, 1):
                self._watch_lane(lane, cycle)

            # Gathered elements
            if int(dut.element_valid.value):
                self.elements.append((int(dut.element_data.value), int(dut.element_error.value),
                                      int(dut.element_last.value), int(dut.element_tag.value), cycle))
                self.gathers_done += int(dut.element_last.value)
            in_flight = len(self.gather_first_issue) - self.gathers_done
            self.max_gathers_in_flight = max(self.max_gathers_in_flight, in_flight)

            # Errors and completion
            error = int(dut.dr_seq_error_valid.value)
            if error != int(dut.event_read_error.value):
                self._violation(f"read error pulse and host event differ at cycle {cycle}")
            if int(dut.event_other.value):
                self._violation(f"host event other than a read error at cycle {cycle}")
            if error:
                self.errors.append((int(dut.dr_seq_error_frame.value), int(dut.event_read_error_addr.value)))
            if int(dut.dr_seq_done.value):
                self.done.append(cycle)
            if self.abort_cycle is None and int(dut.seq_dr_abort.value):
                self.abort_cycle = cycle

    def _gathers_of(self, address):
        """Yield the index of the sent gather whose first burst starts at address."""
        for index, request in enumerate(self.gathers_sent):
            if request.address == address and index not in self.gather_first_issue:
                yield index, True
                return

    def _watch_lane(self, lane, cycle):
        dut = self.dut
        valid = int(getattr(dut, f"lane{lane}_valid").value)
        if not valid:
            return
        first = int(getattr(dut, f"lane{lane}_first").value)
        if first and self.partial[lane] is None and not self.offering[lane]:
            self.offers[lane].append(cycle)
            self.offering[lane] = True
        if not int(getattr(dut, f"lane{lane}_ready").value):
            return
        self.offering[lane] = False
        data = int(getattr(dut, f"lane{lane}_data").value)
        last = int(getattr(dut, f"lane{lane}_last").value)
        desc = int(getattr(dut, f"lane{lane}_desc").value)
        if self.partial[lane] is None:
            if not first:
                self._violation(f"pipeline {lane}: sample without first at the start of a transform, cycle {cycle}")
            self.partial[lane] = {"desc": desc, "samples": [], "start": cycle}
        current = self.partial[lane]
        if desc != current["desc"]:
            self._violation(f"pipeline {lane}: descriptor changed inside a transform at cycle {cycle}")
        if first and current["samples"]:
            self._violation(f"pipeline {lane}: first inside a transform at cycle {cycle}")
        current["samples"].append((signed16(data), signed16(data >> 16)))
        if last:
            current["end"] = cycle
            self.transforms[lane].append(current)
            self.partial[lane] = None

    # Expected values

    def word(self, address):
        return int(self.words[(address % MEMORY_BYTES) // ELEMENT_BYTES])

    def expected_elements(self, gathers, error_addresses):
        expected = []
        for request in gathers:
            for beat in range(request.beats):
                address = request.address + beat * BEAT_BYTES
                failed = address in error_addresses
                data = 0 if failed else self.word(address + request.lane * ELEMENT_BYTES)
                expected.append((data, int(failed), int(beat == request.beats - 1), request.tag))
        return expected

    def expected_transforms(self, doppler: Pass, error_addresses, lane):
        """Form the expected inputs with the model from the memory, chirp map and failed beats."""
        bins, channels, loops = doppler.bins, doppler.channels, doppler.loops
        cube_i = np.zeros((bins, channels, loops), dtype=np.int64)
        cube_q = np.zeros_like(cube_i)
        read_ok = np.ones((bins, channels, loops), dtype=bool)
        for k in range(bins):
            for v in range(channels):
                for loop in range(loops):
                    address = doppler.element_address(k, v, loop)
                    value = self.word(address)
                    cube_i[k, v, loop] = signed16(value)
                    cube_q[k, v, loop] = signed16(value >> 16)
                    read_ok[k, v, loop] = (address - address % BEAT_BYTES) not in error_addresses
        stored = np.ones((doppler.tx, loops), dtype=bool)
        for tx, loop in doppler.missing:
            stored[tx, loop] = False
        table = self.window_tables[doppler.window_bank]
        weights = det.doppler_weights(table, loops, doppler.window_enable)
        formed_i, formed_q = det.doppler_input(cube_i, cube_q, weights, stored, doppler.rx, read_ok)
        expected = []
        for k, v, block in doppler.transform_order(lane):
            desc = {"bin_count": loops, "bin_start": 0, "out_shift": doppler.out_shift, "fft_shift": 0, "aux": 0,
                    "index": k, "channel": v, "frame": doppler.slot, "job": JOB_DOPPLER}
            samples = [(int(formed_i[k, v, loop]), int(formed_q[k, v, loop])) for loop in range(loops)]
            expected.append((desc, samples, block))
        return expected

    # Checks

    def check_transforms(self, doppler: Pass, transforms, error_addresses, lane, complete=True):
        expected = self.expected_transforms(doppler, error_addresses, lane)
        errors = []
        if complete and len(transforms) != len(expected):
            errors.append(f"pipeline {lane}: {len(transforms)} transforms of slot {doppler.slot}, "
                          f"expected {len(expected)}")
        if len(transforms) > len(expected):
            errors.append(f"pipeline {lane}: {len(transforms)} transforms, more than the {len(expected)} of the pass")
        for number, (seen, (desc, samples, _)) in enumerate(zip(transforms, expected)):
            fields = unpack_desc(seen["desc"])
            if fields != desc:
                errors.append(f"pipeline {lane} transform {number}: descriptor {fields}, expected {desc}")
            if seen["samples"] != samples:
                wrong = [loop for loop, (a, b) in enumerate(zip(seen["samples"], samples)) if a != b]
                errors.append(f"pipeline {lane} transform {number} (k {desc['index']}, v {desc['channel']}): "
                              f"{len(seen['samples'])} samples, {len(wrong)} differ, first at loop "
                              f"{wrong[0] if wrong else len(samples)}")
            if len(errors) > 8:
                break
        return errors

    def check_stream_timing(self, doppler: Pass, transforms, lane):
        """Every transform follows the previous one at once when its block was complete early enough."""
        errors = []
        order = doppler.transform_order(lane)
        back_to_back = 0
        for number in range(1, len(transforms)):
            end = transforms[number - 1]["end"]
            block = order[number][2]
            ready_since = next((cycle for cycle, written in self.block_changes if written > block), None)
            if ready_since is None or ready_since > end - STREAM_READY_CYCLES:
                continue
            offered = [cycle for cycle in self.offers[lane] if cycle > end]
            if not offered or offered[0] != end + 1:
                errors.append(f"pipeline {lane}: transform {number} offered in cycle "
                              f"{offered[0] if offered else 'never'}, previous one taken in cycle {end}")
            else:
                back_to_back += 1
        log(f"{self.name}: pipeline {lane}: {back_to_back} of {len(transforms) - 1} transforms followed their "
            "predecessor in the next cycle with the block already complete")
        return errors, back_to_back

    def check_gathers(self, gathers, error_addresses):
        errors = []
        expected = self.expected_elements(gathers, error_addresses)
        seen = [element[:4] for element in self.elements]
        if len(seen) != len(expected):
            errors.append(f"{len(seen)} gathered elements, expected {len(expected)}")
        for index, (got, want) in enumerate(zip(seen, expected)):
            if got != want:
                errors.append(f"element {index}: (data, error, last, tag) {tuple(hex(x) for x in got)}, "
                              f"expected {tuple(hex(x) for x in want)}")
                if len(errors) > 8:
                    break
        return errors

    def check_bursts(self, doppler_passes, gathers):
        """Check every burst's length and boundary, and the exact burst order of each kind."""
        errors = []
        for _, _, address, beats in self.ar_log:
            if address % BEAT_BYTES or beats > BURST_BEATS or \
                    (address // BEAT_BYTES) % BURST_BEATS + beats > BURST_BEATS:
                errors.append(f"burst of {beats} beats at {address:#x} crosses 512 bytes or is too long")
        gather_expected = [burst for request in gathers for burst in gather_bursts(request.address, request.beats)]
        gather_seen = [(address, beats) for _, _, address, beats in self.ar_log if address >= GATHER_BASE]
        if gather_seen != gather_expected:
            first = next((index for index, (a, b) in enumerate(zip(gather_seen, gather_expected)) if a != b),
                         min(len(gather_seen), len(gather_expected)))
            errors.append(f"gather bursts: {len(gather_seen)} seen, {len(gather_expected)} expected, first "
                          f"difference at {first}")
        doppler_seen = [(address, beats) for _, _, address, beats in self.ar_log if address < GATHER_BASE]
        doppler_expected = [burst for doppler in doppler_passes for burst in doppler.bursts()]
        if doppler_seen != doppler_expected:
            errors.append(f"Doppler bursts: {len(doppler_seen)} seen, {len(doppler_expected)} expected")
        if len(self.r_last) != len(self.ar_log):
            errors.append(f"{len(self.ar_log)} bursts issued, {len(self.r_last)} answered")
        return errors

    def check_errors(self, error_addresses, frame_of):
        """Error pulses in read order, each with its burst's frame and address."""
        expected = []
        for _, _, address, beats in self.ar_log:
            for beat in range(beats):
                if address + beat * BEAT_BYTES in error_addresses:
                    expected.append((frame_of(address), address))
        if self.errors != expected:
            return [f"read errors (frame, burst) {[(f, hex(a)) for f, a in self.errors]}, "
                    f"expected {[(f, hex(a)) for f, a in expected]}"]
        return []

    def finish(self, errors):
        errors = errors + [f"bus: {message}" for message in self.violations]
        for message in errors[:12]:
            log(f"{self.name}: {message}")
        if errors:
            raise AssertionError(f"{self.name}: {len(errors)} mismatches, first: {errors[0]}")
        log(f"{self.name}: passed")


def gather_set(rng, sizes, starts, frame_cycle=3):
    """Return one gather per size and start beat, at fresh blocks above GATHER_BASE."""
    gathers = []
    block = GATHER_BASE // BLOCK_BYTES
    for size in sizes:
        for start in starts:
            address = block * BLOCK_BYTES + start * BEAT_BYTES
            gathers.append(Gather(address, size, rng.randrange(BEAT_ELEMENTS), len(gathers) % frame_cycle,
                                  len(gathers) % TAG_COUNT))
            block += (start + size) // BURST_BEATS + 2
    return gathers


def frame_lookup(passes, gathers):
    """Map a burst address to the frame that owns it."""
    owner = {}
    for doppler in passes:
        for address, _ in doppler.bursts():
            owner[address] = doppler.slot
    for request in gathers:
        for address, _ in gather_bursts(request.address, request.beats):
            owner[address] = request.frame
    return lambda address: owner.get(address, -1)


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_gather_sizes(dut):
    """Gathers of 1, 12, 16, 17 and 192 beats at aligned, crossing and block-end starts, 1 us latency, errors."""
    env = ReaderEnv(dut, "gather sizes")
    await env.reset()
    env.start_watchdog(60_000)
    env.set_memory_timing((0, ONE_US_CYCLES), r_gap=0.2, ar_stall=0.2)
    gathers = gather_set(env.rng, (1, 12, 16, 17, 192), (0, 4, 5, 15))

    # Cross the 4 GiB line, so the high address word takes a carry
    gathers.append(Gather(0x1_FFFF_FF00 + 3 * BEAT_BYTES, 192, 7, 2, len(gathers)))
    errors_at = {gathers[0].address, gathers[9].address + 11 * BEAT_BYTES,
                 gathers[17].address + (gathers[17].beats - 1) * BEAT_BYTES,
                 gathers[-1].address + 100 * BEAT_BYTES}
    env.ram.error_addresses = errors_at
    log(f"{env.name}: {len(gathers)} gathers, {sum(g.beats for g in gathers)} beats, latency up to "
        f"{ONE_US_CYCLES} cycles, {len(errors_at)} failing beats")
    env.send_gathers(gathers)
    total = sum(g.beats for g in gathers)
    await env.wait_until(lambda: len(env.elements) >= total and len(env.r_last) == len(env.ar_log),
                         "every gathered element")
    await env.cycles(50)

    errors = env.check_bursts([], gathers)
    errors += env.check_gathers(gathers, errors_at)
    errors += env.check_errors(errors_at, frame_lookup([], gathers))
    log(f"{env.name}: {len(env.ar_log)} bursts, at most {env.max_outstanding} outstanding, at most "
        f"{env.max_gathers_in_flight} gathers in flight")
    if env.max_gathers_in_flight < 2:
        errors.append(f"at most {env.max_gathers_in_flight} gather in flight, the reader waits for each")
    env.finish(errors)


@cocotb.test()
async def test_gather_latency_hidden(dut):
    """Many 16-beat gathers at 1 us latency keep all 32 read bursts in flight."""
    env = ReaderEnv(dut, "gather latency")
    await env.reset()
    env.start_watchdog(20_000)
    env.set_memory_timing((ONE_US_CYCLES, ONE_US_CYCLES))
    gathers = gather_set(env.rng, (16,) * 12, (0, 3, 8, 13))
    env.send_gathers(gathers)
    total = sum(g.beats for g in gathers)
    start = env.cycle()
    await env.wait_until(lambda: len(env.elements) >= total, "every gathered element")
    elapsed = env.elements[-1][4] - start
    errors = env.check_bursts([], gathers)
    errors += env.check_gathers(gathers, set())
    log(f"{env.name}: {len(gathers)} gathers, {total} beats in {elapsed} cycles at {ONE_US_CYCLES} cycles latency "
        f"({total / elapsed:.2f} beats per cycle), at most {env.max_outstanding} bursts outstanding, "
        f"{env.max_gathers_in_flight} gathers in flight")
    if env.max_outstanding != READ_BURSTS_IN_FLIGHT:
        errors.append(f"at most {env.max_outstanding} bursts outstanding, {READ_BURSTS_IN_FLIGHT} expected with "
                      f"{len(env.ar_log)} bursts queued (build of {MAX_READ_BURSTS})")
    env.finish(errors)


@cocotb.test()
async def test_doppler_with_gathers(dut):
    """A windowed Doppler pass with missing chirps and read errors, gathers interleaved, random ready."""
    env = ReaderEnv(dut, "Doppler and gathers")
    await env.reset()
    env.start_watchdog(80_000)
    env.set_memory_timing((0, 200), r_gap=0.15, ar_stall=0.15)
    env.lane_ready = [0.7, 0.8]
    env.gather_idle = 0.5
    doppler = Pass(slot=1, rx=2, tx=2, log_loops=5, bins=32, base=0x0004_0000, out_shift=3, window_enable=True,
                   window_bank=2, missing={(0, 3), (1, 30)})
    await env.open_slot(doppler)
    gathers = gather_set(env.rng, (1, 17, 12, 192, 16), (0, 9, 15))
    errors_at = {doppler.base + 5 * BEAT_BYTES, doppler.base + 3 * BLOCK_BYTES + 16 * BEAT_BYTES + 7 * BEAT_BYTES,
                 gathers[4].address, gathers[10].address + 50 * BEAT_BYTES}
    env.ram.error_addresses = errors_at
    await env.start_pass(doppler)
    env.send_gathers(gathers)
    await env.wait_until(lambda: env.done, "the end of the pass")
    total = sum(g.beats for g in gathers)
    await env.wait_until(lambda: len(env.elements) >= total, "every gathered element")
    await env.cycles(50)

    errors = []
    for lane in (0, 1):
        errors += env.check_transforms(doppler, env.transforms[lane], errors_at, lane)
        timing, _ = env.check_stream_timing(doppler, env.transforms[lane], lane)
        errors += timing
    last_taken = max(env.transforms[lane][-1]["end"] for lane in (0, 1) if env.transforms[lane])
    if len(env.done) != 1 or env.done[0] <= last_taken:
        errors.append(f"done in cycles {env.done}, last transform taken in cycle {last_taken}")
    errors += env.check_bursts([doppler], gathers)
    errors += env.check_gathers(gathers, errors_at)
    errors += env.check_errors(errors_at, frame_lookup([doppler], gathers))
    doppler_cycles = [cycle for _, cycle, address, _ in env.ar_log if address < GATHER_BASE]
    gather_cycles = [cycle for _, cycle, address, _ in env.ar_log if address >= GATHER_BASE]
    overlap = sum(1 for cycle in gather_cycles if doppler_cycles and doppler_cycles[0] < cycle < doppler_cycles[-1])
    log(f"{env.name}: {len(doppler_cycles)} Doppler and {len(gather_cycles)} gather bursts, {overlap} gather bursts "
        f"between Doppler ones, at most {env.max_outstanding} outstanding")
    if not overlap:
        errors.append("no gather burst was issued inside the Doppler pass, the stimulus missed the interleave")
    env.finish(errors)


@cocotb.test()
async def test_stream_back_to_back(dut):
    """With ready always high, each transform follows the previous one in the next cycle."""
    env = ReaderEnv(dut, "stream back to back")
    await env.reset()
    env.start_watchdog(60_000)
    env.set_memory_timing((0, 0))
    doppler = Pass(slot=0, rx=4, tx=1, log_loops=4, bins=64, base=0x0001_0000)
    await env.open_slot(doppler)
    await env.start_pass(doppler)
    await env.wait_until(lambda: env.done, "the end of the pass")
    errors = []
    for lane in (0, 1):
        errors += env.check_transforms(doppler, env.transforms[lane], set(), lane)
        timing, back_to_back = env.check_stream_timing(doppler, env.transforms[lane], lane)
        errors += timing
        if back_to_back < len(env.transforms[lane]) - 2:
            errors.append(f"pipeline {lane}: only {back_to_back} of {len(env.transforms[lane]) - 1} transforms "
                          "followed at once with ready always high")
    env.finish(errors)


@cocotb.test()
async def test_half_blocks(dut):
    """Passes with K mod 16 of 8 read every tile whole and offer only the kept bins.

    The memory holds random words in the second beat of every partial tile, and read errors fall on such a
    beat and on a first beat, so any use of the unkept elements shows in the transforms.
    """
    env = ReaderEnv(dut, "half blocks")
    await env.reset()
    env.start_watchdog(120_000)
    env.set_memory_timing((20, 300), r_gap=0.1, ar_stall=0.1)
    env.lane_ready = [0.8, 0.9]
    errors = []
    passes = [
        Pass(slot=0, rx=4, tx=1, log_loops=4, bins=8, base=0x0001_0000),
        Pass(slot=2, rx=2, tx=3, log_loops=5, bins=24, base=0x0008_0000, out_shift=1, window_enable=True,
             window_bank=1, missing={(2, 7), (0, 31)}),
    ]
    for doppler in passes:
        first_tile = doppler.element_address(0, 1, 2) - doppler.element_address(0, 1, 2) % TILE_BYTES
        half_tile = doppler.element_address(doppler.bins - 1, doppler.channels - 1, 5)
        half_tile -= half_tile % TILE_BYTES
        errors_at = {first_tile, half_tile + BEAT_BYTES}
        env.ram.error_addresses = errors_at
        await env.open_slot(doppler)
        counts = [len(env.transforms[lane]) for lane in (0, 1)]
        bursts_before = len(env.ar_log)
        errors_before = len(env.errors)
        env.done.clear()
        await env.start_pass(doppler)
        await env.wait_until(lambda: env.done, f"the end of the pass with K {doppler.bins}")
        await env.cycles(20)
        for lane in (0, 1):
            taken = env.transforms[lane][counts[lane]:]
            errors += env.check_transforms(doppler, taken, errors_at, lane)
            log(f"{env.name}: K {doppler.bins}, pipeline {lane}: {len(taken)} transforms, bins "
                f"{sorted({unpack_desc(t['desc'])['index'] for t in taken})}")
        seen = [(address, beats) for _, _, address, beats in env.ar_log[bursts_before:]]
        if seen != doppler.bursts():
            errors.append(f"K {doppler.bins}: {len(seen)} bursts, expected {len(doppler.bursts())} covering "
                          f"{doppler.blocks} whole blocks")
        reported = [address for _, address in env.errors[errors_before:]]
        expected = sorted(address - address % (BURST_BEATS * BEAT_BYTES) for address in errors_at)
        if sorted(reported) != expected:
            errors.append(f"K {doppler.bins}: read errors reported at {[hex(a) for a in reported]}, expected "
                          f"{[hex(a) for a in expected]}")
        log(f"{env.name}: K {doppler.bins} done, {len(seen)} bursts, {len(reported)} read errors reported")
    env.finish(errors)


@cocotb.test()
async def test_abort(dut):
    """Abort mid pass and at the start: no burst offered after the abort, drain, done, then a clean pass."""
    env = ReaderEnv(dut, "abort")
    await env.reset()
    env.start_watchdog(150_000)
    env.set_memory_timing((100, ONE_US_CYCLES), r_gap=0.1, ar_stall=0.1)
    env.lane_ready = [0.8, 0.8]
    errors = []

    # Abort a long pass in the middle of its transforms, with gathers around the abort
    first = Pass(slot=0, rx=4, tx=2, log_loops=6, bins=64, base=0x0008_0000)
    await env.open_slot(first)
    gathers = gather_set(env.rng, (12, 17, 16, 1), (0, 7))
    env.send_gathers(gathers[:4])
    await env.start_pass(first)
    await env.wait_until(lambda: len(env.transforms[0]) >= 12 and env.partial[0] is not None,
                         "a transform of the first pass half taken")
    dut.seq_dr_abort.value = 1
    in_flight = len(env.ar_log) - len(env.r_last)
    env.send_gathers(gathers[4:])
    await env.wait_until(lambda: env.done, "the end of the aborted pass")
    done_cycle = env.done[0]
    await env.cycles(3)
    dut.seq_dr_abort.value = 0
    abort_cycle = env.abort_cycle
    taken = [(offered, cycle, address) for offered, cycle, address, _ in env.ar_log if address < GATHER_BASE]
    late = [address for offered, _, address in taken if offered > abort_cycle + ABORT_ISSUE_CYCLES]
    after = [address for _, cycle, address in taken if cycle > abort_cycle]
    answered = [cycle for cycle, address in env.r_last if address is not None and address < GATHER_BASE]
    log(f"abort: seen in cycle {abort_cycle} with {in_flight} bursts in flight, done in cycle {done_cycle}: "
        f"{len(taken)} of {len(first.bursts())} bursts taken, {len(after)} taken after the abort, {len(late)} "
        f"offered more than {ABORT_ISSUE_CYCLES} cycles after it")
    if not in_flight:
        errors.append("stimulus: no burst in flight at the abort")
    if late:
        errors.append(f"{len(late)} bursts of the aborted pass offered after the abort, first at {late[0]:#x}")
    if len(after) > MAX_READ_BURSTS:
        errors.append(f"{len(after)} bursts taken after the abort")
    if [address for _, _, address in taken] != [address for address, _ in first.bursts()[:len(taken)]]:
        errors.append("bursts of the aborted pass out of order")
    if len(answered) != len(taken) or (answered and max(answered) >= done_cycle):
        errors.append(f"done in cycle {done_cycle} with {len(taken) - len(answered)} bursts unanswered, last answer "
                      f"in cycle {max(answered) if answered else None}")
    for lane in (0, 1):
        errors += env.check_transforms(first, env.transforms[lane], set(), lane, complete=False)
        started_after = [cycle for cycle in env.offers[lane] if cycle > abort_cycle]
        if len(started_after) > 1:
            errors.append(f"pipeline {lane}: {len(started_after)} transforms offered after the abort")
        if env.partial[lane] is not None:
            errors.append(f"pipeline {lane}: a transform left unfinished at done")
        log(f"abort: pipeline {lane}: {len(env.transforms[lane])} transforms taken, "
            f"{len(started_after)} first offered after the abort")
    aborted_transforms = [len(env.transforms[lane]) for lane in (0, 1)]

    # Abort a windowed pass in the cycle after its start
    second = Pass(slot=2, rx=2, tx=1, log_loops=7, bins=16, base=0x000C_0000, window_enable=True, window_bank=1)
    await env.open_slot(second)
    bursts_before = len(env.ar_log)
    env.done.clear()
    env.abort_cycle = None
    await env.start_pass(second, abort_after_start=True)
    await env.wait_until(lambda: env.done, "the end of the pass aborted at its start")
    await env.cycles(3)
    dut.seq_dr_abort.value = 0
    issued = [address for _, _, address, _ in env.ar_log[bursts_before:] if address < GATHER_BASE]
    offered = [len(env.transforms[lane]) - aborted_transforms[lane] for lane in (0, 1)]
    log(f"abort at start: done after {env.done[0] - env.abort_cycle} cycles, {len(issued)} bursts, "
        f"{offered} transforms")
    if issued or any(offered):
        errors.append(f"pass aborted at its start issued {len(issued)} bursts and {offered} transforms")

    # Run a full pass after both aborts
    third = Pass(slot=1, rx=2, tx=2, log_loops=5, bins=32, base=0x0010_0000, out_shift=1, window_enable=True,
                 window_bank=3)
    await env.open_slot(third)
    counts = [len(env.transforms[lane]) for lane in (0, 1)]
    bursts_before = len(env.ar_log)
    env.done.clear()
    await env.start_pass(third)
    await env.wait_until(lambda: env.done, "the end of the pass after the aborts")
    await env.wait_until(lambda: len(env.elements) >= sum(g.beats for g in gathers), "every gathered element")
    for lane in (0, 1):
        errors += env.check_transforms(third, env.transforms[lane][counts[lane]:], set(), lane)
    seen = [(address, beats) for _, _, address, beats in env.ar_log[bursts_before:] if address < GATHER_BASE]
    if seen != third.bursts():
        errors.append(f"pass after the aborts: {len(seen)} bursts, expected {len(third.bursts())}")
    errors += env.check_gathers(gathers, set())
    env.finish(errors)
