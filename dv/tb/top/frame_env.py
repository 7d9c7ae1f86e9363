"""Full-frame testbench environment"""

import random
from collections import Counter, deque
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotbext.axi.constants import AxiBurstType, AxiResp

from attribution import Burst, frame_list_base, words_to_beats
from mrs_model import angle as angle_model
from mrs_model import ddm
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import (AXI_BEAT_BYTES, AXI_CACHE, AXI_SIZE_CODE, CLOCK_PERIOD_PS, CUBE_BASES, MAX_LATENCY_CYCLES,
                     POLL_CYCLES, SPACING, ChirpStart, CountingRamRead, FrameStart, TopEnv, frame_budget, log,
                     window_table)

DOPPLER_CUBE_BASE = 0x00C0_0000
LIST_BASES = (0x00D0_0000, 0x00D8_0000)
MAX_READ_BURSTS = 32
DOPPLER_WINDOW_ENTRIES = 256
POST_CYCLES = 60_000


def doppler_window_address(bank, index):
    return 0x8000 + 0x400 * bank + 4 * index


def post_budget(profile, frames=1) -> int:
    """Cycle budget of frames with post-processing."""
    return frame_budget(profile, frames) + frames * POST_CYCLES


def hold_reads(bursts, count, state):
    """Let count read bursts through, then hold arready low until released."""
    while len(bursts) < count:
        yield False
    while state["hold"]:
        yield True
    while True:
        yield False


def long_stalls(rng, stall=(100, 250), opening=(20, 60)):
    """Yield long runs of pauses with short openings between them."""
    while True:
        for _ in range(rng.randint(*stall)):
            yield True
        for _ in range(rng.randint(*opening)):
            yield False


# ---------------------------------------------------------------------------
# Memory read side


class LatencyRead(CountingRamRead):
    """AXI read slave with per-burst latency, error beats and a burst log.

    Bursts are answered in order, each no earlier than its latency after its
    AR handshake. A beat whose address is in error_addresses returns SLVERR
    with the memory contents, so a block that ignores RRESP shows in the data.
    """

    def adopt(self, rng, cycle_signal):
        self.rng = rng
        self.cycle_signal = cycle_signal
        self.latency = (0, 0)
        self.error_addresses = set()
        self.errors_sent = []
        self.bursts = []
        self.violations = []
        self._queue = deque()
        self._queued = Event()
        self._server = None
        self._last_due = 0
        self.resets = 0

    def _now(self) -> int:
        return int(self.cycle_signal.value)

    def _check(self, condition, message):
        if not condition and len(self.violations) < 20:
            self.violations.append(message)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            self.resets += 1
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
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1

            # Check the fixed burst attributes
            self._check(int(ar.arsize) == AXI_SIZE_CODE, f"arsize {int(ar.arsize)} at {address:#x}")
            self._check(int(ar.arburst) == AxiBurstType.INCR, f"arburst {int(ar.arburst)} at {address:#x}")
            self._check(int(ar.arid) == 0, f"arid {int(ar.arid)} at {address:#x}")
            self._check(int(ar.arcache) == AXI_CACHE, f"arcache {int(ar.arcache)} at {address:#x}")
            self._check(int(ar.arlock) == 0 and int(ar.arprot) == 0 and int(ar.arqos) == 0,
                        f"arlock, arprot or arqos set at {address:#x}")
            self._check(address % AXI_BEAT_BYTES == 0, f"unaligned read burst {address:#x}")
            self._check(address // 4096 == (address + beats * AXI_BEAT_BYTES - 1) // 4096,
                        f"read burst crosses 4 KiB at {address:#x}")
            self.bursts.append(Burst(address, beats, self._now(), epoch=self.resets))

            # Queue the burst behind the earlier ones
            low, high = self.latency
            due = max(self._last_due, self._now() + self.rng.randint(low, high))
            self._last_due = due
            self._queue.append((due, int(ar.arid), address, beats))
            self._queued.set()

    async def _serve(self):
        while True:
            if not self._queue:
                self._queued.clear()
                await self._queued.wait()
                continue
            due, arid, address, beats = self._queue[0]
            wait = due - self._now()
            if wait > 0:
                await Timer(wait * CLOCK_PERIOD_PS, unit="ps")
                await RisingEdge(self.clock)
                continue
            self._queue.popleft()
            for beat in range(beats):
                beat_address = address + beat * AXI_BEAT_BYTES
                r = self.r_channel._transaction_obj()
                r.rid = arid
                r.rlast = beat == beats - 1
                r.rdata = int.from_bytes(self.read(beat_address % self.size, AXI_BEAT_BYTES), "little")
                failing = beat_address in self.error_addresses
                r.rresp = AxiResp.SLVERR if failing else AxiResp.OKAY
                self.beats += 1
                await self.r_channel.send(r)
                if failing:
                    self.errors_sent.append((beat_address, address, self._now()))


# ---------------------------------------------------------------------------
# Bus monitor


class BusMonitor:
    """Handshake times of AW, B, AR and R, the irq edges and the rready rule."""

    def __init__(self, dut):
        self.dut = dut
        self.aw = []
        self.b = []
        self.ar = 0
        self.ar_log = []
        self.r_last = 0
        self.max_reads = 0
        self.irq_rises = []
        self.violations = []
        self._task = None

    def start(self):
        self.stop()
        self.__init__(self.dut)
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def _violation(self, message):
        if len(self.violations) < 20:
            self.violations.append(message)

    async def _run(self):
        dut = self.dut
        irq_before = 0
        ar_since = None
        while True:
            await FallingEdge(dut.clk)
            cycle = int(dut.cycle_count.value)
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self.aw.append((cycle, int(dut.axi_awaddr.value)))
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                self.b.append(cycle)
            outstanding = self.ar - self.r_last
            if outstanding and not int(dut.axi_rready.value):
                self._violation(f"rready low with {outstanding} read bursts outstanding at cycle {cycle}")
            # Keep the cycle each read burst was first offered and the cycle it was taken
            if int(dut.axi_arvalid.value):
                if ar_since is None:
                    ar_since = cycle
                if int(dut.axi_arready.value):
                    self.ar += 1
                    self.ar_log.append((ar_since, cycle, int(dut.axi_araddr.value)))
                    ar_since = None
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rlast.value):
                self.r_last += 1
            self.max_reads = max(self.max_reads, self.ar - self.r_last)
            if self.ar - self.r_last > MAX_READ_BURSTS:
                self._violation(f"{self.ar - self.r_last} read bursts outstanding at cycle {cycle}")
            irq = int(dut.irq.value)
            if irq and not irq_before:
                self.irq_rises.append(cycle)
            irq_before = irq

    def response_cycle(self, index):
        """Return the cycle of the write response of the index-th AW, or None."""
        return self.b[index] if index < len(self.b) else None


# ---------------------------------------------------------------------------
# Scenes


@dataclass
class Target:
    """Point target at kept range bin k, Doppler bin d and, with an array, azimuth bin a."""

    k: int
    d: int
    snr_db: float
    range_offset: float = 0.0
    doppler_offset: float = 0.0
    azimuth: int | None = None
    azimuth_offset: float = 0.0
    elevation: float = 0.0


def window_weights(table, size):
    """Return the window of a size as floats, or ones when there is no table."""
    if table is None:
        return np.ones(size)
    index = np.arange(size)
    return np.asarray(table, dtype=float)[np.minimum(index, size - 1 - index)] / ingest.WINDOW_UNITY


def window_gain(weights, offset):
    """Return the power gain of a tone offset from its bin, over the noise gain of the window."""
    n = np.arange(len(weights))
    coherent = abs(np.sum(weights * np.exp(2j * np.pi * offset * n / len(weights)))) ** 2
    return coherent / np.sum(weights**2)


def target_amplitude(profile, snr_db, noise, target=None, range_table=None, doppler_table=None):
    """Return the tone amplitude per channel of a post-integration SNR.

    The SNR is the target's power in its detection-map cell (k, d) over the
    mean noise power in that cell, both per channel, so the NCI leaves it
    unchanged. It includes the windows and the loss of a tone offset from
    the centre of its cell, and is A^2 Gr Gd / (2 noise^2), where
    G = |sum w[n] exp(j 2 pi delta n / M)|^2 / sum w[n]^2 in each direction.
    Without windows and offsets it is N x L x A^2 / (2 noise^2).
    """
    range_offset = target.range_offset if target is not None else 0.0
    doppler_offset = target.doppler_offset if target is not None else 0.0
    gain = window_gain(window_weights(range_table, profile.points), range_offset)
    gain *= window_gain(window_weights(doppler_table, profile.loops), doppler_offset)
    return float(np.sqrt(10 ** (snr_db / 10) * 2 * noise**2 / gain))


def array_positions(array_map, channels):
    """Return (azimuth position, row) of each channel, (0, 0) where the entry is disabled."""
    positions = []
    for word in list(array_map)[:channels]:
        enable, azimuth, row = angle_model.array_map_entry(word)
        positions.append((azimuth, row) if enable else (0, 0))
    return positions


def steering(profile, target, positions):
    """Return the phase of each channel of a target that lies at a continuous azimuth and elevation bin."""
    azimuth = (target.azimuth + target.azimuth_offset) / (1 << profile.azimuth_log_size)
    elevation = target.elevation / (1 << profile.elevation_log_size)
    return np.array([2 * np.pi * (azimuth * column + elevation * row) for column, row in positions])


def virtual_channels(profile) -> int:
    """Return V, T x R in a DDM frame."""
    return profile.ddm.tx_count * profile.lanes if profile.ddm_enabled else profile.channels


def scene_chirps(rng, profile, targets, noise=300.0, dc=2000, array_map=None, range_table=None,
                 doppler_table=None):
    """Return the chirps of every position of a frame with point targets, TX slots in turn.

    With an array map every target has one phase plus its steering phase per
    channel, and its Doppler phase advances with the chirp position, so each
    TX slot carries the TDM phase that the angle pass removes. Without one
    every channel has a random phase and the phase advances per loop. A DDM
    frame takes the scene of the DDM model, every transmitter in every chirp.
    """
    if profile.ddm_enabled:
        return ddm.scene_chirps(rng, profile, targets, noise=noise, dc=dc, array_map=array_map,
                                range_table=range_table, doppler_table=doppler_table)
    points, lanes = profile.points, ingest.NUM_LANES
    ranks = ingest.lane_ranks(profile.lane_mask)
    lane_dc = rng.integers(-dc, dc + 1, (2, lanes))
    phases = rng.uniform(0, 2 * np.pi, (len(targets), profile.channels))
    if array_map is not None:
        positions = array_positions(array_map, profile.channels)
        phases = np.array([phases[index, 0] + steering(profile, target, positions)
                           for index, target in enumerate(targets)]).reshape(len(targets), profile.channels)
    amplitudes = [target_amplitude(profile, target.snr_db, noise, target, range_table, doppler_table)
                  for target in targets]
    n = np.arange(points)
    chirps = []
    for position in range(profile.positions):
        loop, slot = divmod(position, profile.tx_slots)
        signal = rng.normal(0, noise, (lanes, points)) + 1j * rng.normal(0, noise, (lanes, points))
        signal += lane_dc[0][:, None] + 1j * lane_dc[1][:, None]
        for index, target in enumerate(targets):
            amplitude = amplitudes[index]
            cycles = (profile.bin_start + target.k + target.range_offset) / points
            if array_map is None:
                doppler = (target.d + target.doppler_offset) / profile.loops * loop
            else:
                signed = target.d if target.d < profile.loops // 2 else target.d - profile.loops
                doppler = (signed + target.doppler_offset) * position / profile.positions
            for rank, lane in enumerate(ranks):
                phase = 2 * np.pi * (cycles * n + doppler) + phases[index, slot * profile.lanes + rank]
                signal[lane] += amplitude * np.exp(1j * phase)
        parts = [np.clip(np.rint(part), -30000, 30000).astype(np.int64) for part in (signal.real, signal.imag)]
        gaps = np.concatenate([[rng.integers(2, 6)], rng.integers(SPACING, SPACING + 4, points - 1)])
        chirps.append(ingest.Chirp(tx_slot=slot, i=parts[0], q=parts[1], gaps=gaps.astype(np.int64)))
    return chirps


def scene_events(rng, profile, targets, noise=300.0, chirp_gap=(20, 60), first_delay=64, array_map=None,
                 range_table=None, doppler_table=None):
    events = [FrameStart(first_delay)]
    for chirp in scene_chirps(rng, profile, targets, noise, array_map=array_map, range_table=range_table,
                              doppler_table=doppler_table):
        events.append(ChirpStart(chirp, int(rng.integers(*chirp_gap))))
    return events


def random_targets(rng, profile, count, snr_db=(18.0, 24.0), margin=2, spacing=3, offset=0.5):
    """Pick targets apart by more than one bin in range or Doppler, away from the range edges.

    Offsets from the bin centres are uniform up to half a bin. A profile with
    the angle pass also gives every target an azimuth bin with its offset and
    a continuous elevation bin. A DDM frame takes the targets of the DDM
    model, apart in the folded cells too.
    """
    if profile.ddm_enabled:
        return ddm.random_targets(rng, profile, count, snr_db, margin, spacing, offset,
                                  angle=getattr(profile, "angle_enable", False))
    targets = []
    while len(targets) < count:
        k = int(rng.integers(margin, profile.bin_count - margin))
        d = int(rng.integers(0, profile.loops))
        if any(abs(k - other.k) < spacing and doppler_distance(d, other.d, profile.loops) < spacing
               for other in targets):
            continue
        target = Target(k, d, float(rng.uniform(*snr_db)), float(rng.uniform(-offset, offset)),
                        float(rng.uniform(-offset, offset)))
        if getattr(profile, "angle_enable", False):
            target.azimuth = int(rng.integers(0, 1 << profile.azimuth_log_size))
            target.azimuth_offset = float(rng.uniform(-offset, offset))
            target.elevation = float(rng.uniform(0, 1 << profile.elevation_log_size))
        targets.append(target)
    return targets


def doppler_distance(first, second, loops):
    step = abs(first - second) % loops
    return min(step, loops - step)


def record_azimuths(record):
    """Return the azimuth bins of the reported peaks of a record."""
    fields = det.unpack_record(record)
    azimuths = []
    if fields["first_valid"]:
        azimuths.append(fields["first_azimuth"])
    if fields["second_valid"]:
        azimuths.append(fields["second_azimuth"])
    return azimuths


def match_targets(profile, targets, reported):
    """Split targets into found and missed, and list the records near none of them.

    reported holds 256-bit records or (range bin, Doppler bin) cells. A
    target is found when a record lies within one bin of it in range and
    Doppler and, for a target with an azimuth, one of the record's reported
    peaks lies within one azimuth bin.
    """
    def cell(record):
        return tuple(record) if isinstance(record, tuple) else (record & 0xFFFF, record >> 16 & 0xFFFF)

    def near(target, record):
        range_bin, doppler_bin = cell(record)
        if abs(range_bin - profile.bin_start - target.k) > 1:
            return False
        if doppler_distance(doppler_bin, target.d, profile.loops) > 1:
            return False
        if target.azimuth is None:
            return True
        size = 1 << profile.azimuth_log_size
        azimuths = [] if isinstance(record, tuple) else record_azimuths(record)
        return any(doppler_distance(azimuth, target.azimuth, size) <= 1 for azimuth in azimuths)

    found = [target for target in targets if any(near(target, record) for record in reported)]
    missed = [target for target in targets if target not in found]
    false = [cell(record) for record in reported if not any(near(target, record) for target in targets)]
    return found, missed, false


def describe(target):
    text = (f"k {target.k} d {target.d} at {target.snr_db:.1f} dB "
            f"(offsets {target.range_offset:+.2f}, {target.doppler_offset:+.2f}")
    if target.azimuth is not None:
        text += f", azimuth {target.azimuth} {target.azimuth_offset:+.2f}, elevation {target.elevation:.2f}"
    return text + ")"


def frame_profile(**fields):
    """Return the small full-frame profile with the given changes."""
    base = dict(
        lane_mask=0x0C03,
        log_size=6,
        tx_slots=2,
        log_loops=4,
        bin_start=4,
        bin_count=32,
        group_chirps=32,
        group_count=1,
        range_out_shift=2,
        dc_enable=True,
        range_window_enable=False,
        doppler_window_enable=False,
        range_window_bank=1,
        doppler_window_bank=1,
        doppler_out_shift=2,
        post_enable=True,
        range_cube_bases=CUBE_BASES,
        doppler_cube_base=DOPPLER_CUBE_BASE,
        list_bases=LIST_BASES,
    )
    base.update(fields)
    return fm.FrameProfile(**base)


# ---------------------------------------------------------------------------
# Environment


class FrameEnv(TopEnv):
    """TopEnv with the read side, full-frame expectations and list capture."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)

        # Swap the read model in place, because TopEnv already built one on the same bus
        self.reader.__class__ = LatencyRead
        self.reader.adopt(random.Random(seed + 1), dut.cycle_count)
        self.doppler_tables = {}
        self.angle_tables = {"calibration": {}, "array_map": {}}
        self.gather_errors = {}
        self.bus = BusMonitor(dut)
        self.error_beats = {}
        # Write beats answered with an error, which memory never takes
        self.failed_writes = set()
        self.results = {}
        self._image = None
        self._image_frames = 0
        self.range_overflow = set()

        # Note the frames whose range transforms clamp, for header bit 54
        store = self.model._store

        def tracked_store(frame, fate):
            before = self.model.counters["fft_overflows"]
            store(frame, fate)
            if self.model.counters["fft_overflows"] != before:
                self.range_overflow.add(frame.number)

        self.model._store = tracked_store

    async def reset(self, cycles=5):
        self.bus.stop()
        await super().reset(cycles)
        self.bus.start()

    def read_log(self):
        return [burst for burst in self.reader.bursts if burst.epoch == self.reader.resets]

    @property
    def lists(self):
        """Return (base, header, records up to the count, every record by index) per stored header, in write order.

        A header written where no live frame owns it is listed with no records.
        """
        owners = self.attribution()
        entries = []
        for number, header in owners.headers.items():
            _, records = owners.list_of(number)
            value = header.beat(0)
            count = fm.unpack_header(value)["count"]
            entries.append((header.cycle, header.address, value, [records.get(index) for index in range(count)],
                            records))
        bases = {frame_list_base(frame) for frame in self.model.frames if frame.profile.post_enable}
        for _, burst in owners.unowned:
            if burst.address in bases and not burst.failed:
                entries.append((burst.cycle, burst.address, burst.beat(0), [], {}))
        return [entry[1:] for entry in sorted(entries, key=lambda entry: entry[0])]

    @property
    def cubes(self):
        """Return the range-Doppler beats given to each frame, by frame number."""
        owners = self.attribution()
        return {number: owners.doppler_beats(number)[0] for number, frame in owners.frames.items()
                if frame.profile.post_enable}

    # set-up

    async def load_doppler_window(self, bank, table):
        self.progress(f"loading Doppler window bank {bank}")
        for index, value in enumerate(table):
            await self.write(doppler_window_address(bank, index), value)
        self.doppler_tables[bank] = list(table)

    async def load_angle_tables(self, bank, calibration, array_map, array_map_bank=None):
        """Write a calibration bank and an array-map bank, 192 entries each, of one bank number unless given."""
        map_bank = bank if array_map_bank is None else array_map_bank
        self.progress(f"loading calibration bank {bank} and array-map bank {map_bank}")
        for channel, word in enumerate(calibration):
            await self.write(fm.calibration_address(bank, channel), word)
        for channel, word in enumerate(array_map):
            await self.write(fm.array_map_address(map_bank, channel), word)
        self.angle_tables["calibration"][bank] = list(calibration)
        self.angle_tables["array_map"][map_bank] = list(array_map)

    async def start_frames(self, profile, irq_enable=rp.IRQ_FRAME_DONE, calibration=None, array_map=None):
        """Load the enabled windows and the angle tables, commit a profile and enable the block.

        The calibration and array-map words go to the banks that the profile
        names, and default to unity calibration and an empty map.
        """
        if profile.angle_enable:
            calibration = calibration or [angle_model.calibration_word(1 << angle_model.CALIBRATION_FRAC_BITS, 0)] * 192
            array_map = array_map or [0] * 192
            await self.load_angle_tables(profile.calibration_bank, calibration, array_map, profile.array_map_bank)
        if profile.range_window_enable:
            await self.load_window(profile.range_window_bank, window_table(self.rng, profile.points))
        if profile.doppler_window_enable:
            table = window_table(self.rng, 2 * DOPPLER_WINDOW_ENTRIES)[:DOPPLER_WINDOW_ENTRIES]
            await self.load_doppler_window(profile.doppler_window_bank, table)
        await self.set_profile(profile)
        await self.write(rp.REG_IRQ_ENABLE, irq_enable)
        await self.enable()

    def slow_memory(self, pause=0.3):
        """Random AW, W, B and R pauses with up to 400 cycles of latency on both sides."""
        self.memory.latency = (0, MAX_LATENCY_CYCLES)
        self.reader.latency = (0, MAX_LATENCY_CYCLES)
        for channel in (self.memory.aw_channel, self.memory.w_channel, self.memory.b_channel,
                        self.reader.r_channel, self.reader.ar_channel):
            channel.set_pause_generator(self.pause_gen(pause))

    # expectations

    def range_image(self, upto):
        """Return memory words after the range tiles of frames 0 to upto, built up frame by frame."""
        if self._image is None or self._image_frames > upto + 1:
            self._image = self.fill.copy()
            self._image_frames = 0
        for frame in self.model.frames[self._image_frames:upto + 1]:
            fm.overlay_range(self._image, frame)
        self._image_frames = upto + 1
        return self._image

    def place_frames(self):
        """Place the frames as TopEnv does, then give each result its slot and list base."""
        moved = super().place_frames()
        if moved:
            self._image = None
        for number, found in self.results.items():
            self.place_result(number, found)
        return moved

    def place_result(self, number, found):
        frame = self.model.frames[number]
        if getattr(frame, "slot", None) is not None:
            fm.place_list(found, frame.slot, frame_list_base(frame))
        return found

    def list_base_of(self, number):
        return frame_list_base(self.model.frames[number])

    def record_addresses(self, number):
        base = self.list_base_of(number)
        return [base + fm.BEAT_BYTES * (1 + index) for index in range(len(self.result(number).records))]

    def result(self, number) -> fm.PostResult:
        """Return the expected post-processing of a frame, computed once."""
        self.place_frames()
        if number not in self.results:
            frame = self.model.frames[number]
            self.results[number] = fm.post_process(frame, self.range_image(number), self.doppler_tables,
                                                   self.error_beats.get(number, ()),
                                                   range_overflow=number in self.range_overflow,
                                                   angle_tables=self.angle_tables,
                                                   gather_errors=self.gather_errors.get(number, ()))
            found = self.place_result(number, self.results[number])
            self.progress(f"model frame {number}: {len(found.records)} records, "
                          f"{int(found.value.max())} largest map value, {frame.dropped} chirps dropped")
        return self.results[number]

    def expected_image(self, error_tiles=()):
        self.place_frames()
        image = self.fill.copy()
        for frame in self.model.frames:
            fm.overlay_range(image, frame, error_tiles)
        for frame in self.model.frames:
            if frame.profile.post_enable:
                fm.overlay_post(image, self.result(frame.number))
        for beat in self.failed_writes:
            index = beat // rp.WORD_BYTES
            image[index:index + fm.BEAT_ELEMENTS] = self.fill[index:index + fm.BEAT_ELEMENTS]
        return image

    def locate(self, address):
        for frame in self.model.frames:
            profile = frame.profile
            if profile.post_enable:
                offset = address - profile.doppler_cube_base
                if 0 <= offset < profile.doppler_cube_bytes():
                    group, d = divmod(offset // rp.WORD_BYTES, fm.DOPPLER_GROUP)
                    column, v = divmod(group, profile.channels)
                    k, block = divmod(column, profile.loops // fm.DOPPLER_GROUP)
                    return f"range-Doppler k {k} v {v} d {block * fm.DOPPLER_GROUP + d}"
                for base in profile.list_bases:
                    offset = address - base
                    if 0 <= offset < (det.MAX_DETECTIONS + 1) * fm.BEAT_BYTES:
                        beat = offset // fm.BEAT_BYTES
                        return f"list {base:#x} " + (f"record {beat - 1}" if beat else "header")
        return super().locate(address)

    def expected_bursts(self) -> Counter:
        """Return every expected write burst as (address, beats) with its count."""
        self.place_frames()
        bursts = Counter()
        for frame in self.model.frames:
            bursts.update((address, 2) for address in frame.tiles)
            if frame.profile.post_enable:
                found = self.result(frame.number)
                bursts.update((address, 1) for address in found.words if address % fm.BEAT_BYTES == 0)
                bursts.update((address, 1) for address in found.beats)
        return bursts

    # checks

    def check_memory(self, error_tiles=()):
        """Compare the whole memory and the write bursts with the model."""
        errors = []
        expected = self.expected_image(error_tiles)
        actual = self.memory.words()
        wrong = np.flatnonzero(expected != actual)
        self.progress(f"comparing {actual.size} memory words, {wrong.size} differ")
        for index in wrong[:12]:
            address = int(index) * 4
            errors.append(f"word {address:#x} ({self.locate(address)}): expected {int(expected[index]):#010x}, "
                          f"seen {int(actual[index]):#010x}, fill {int(self.fill[index]):#010x}")
        if wrong.size > 12:
            errors.append(f"... {wrong.size} words differ in all")

        # Check every burst once with its length
        return errors + write_burst_errors(self, self.expected_bursts(), []) + self.range_tile_errors()

    def check_reads(self, numbers):
        """Compare the read bursts with those of the Doppler passes of the given frames."""
        self.place_frames()
        expected = Counter()
        for number in numbers:
            frame = self.model.frames[number]
            expected.update((address, fm.READ_BURST_BEATS) for address in fm.read_bursts(frame.profile, frame.base))
            expected.update(self.result(number).gather_bursts)
        seen = Counter(self.reader.bursts)
        errors = []
        for (address, beats), count in sorted((seen - expected).items())[:6]:
            errors.append(f"unexpected read burst of {beats} beats at {address:#x}, {count} times")
        for (address, beats), count in sorted((expected - seen).items())[:6]:
            errors.append(f"missing read burst of {beats} beats at {address:#x}, {count} times")
        self.progress(f"{sum(seen.values())} read bursts seen, {sum(expected.values())} expected, "
                      f"at most {self.bus.max_reads} outstanding")
        return errors

    def check_list_order(self, number, since_cycle):
        """Check that the header follows every record response and FRAME_DONE follows the header.

        The frame's header is the one given to it by address, and its records are the writes to its record
        addresses from since_cycle up to the header's AW.
        """
        errors = []
        found = self.result(number)
        header = self.attribution().headers.get(number)
        if header is None:
            return [f"frame {number}: no header write seen"]
        header_index = None
        for index, (cycle, address) in enumerate(self.bus.aw):
            if cycle > header.cycle:
                break
            if address == self.list_base_of(number) and cycle >= since_cycle:
                header_index = index
        if header_index is None:
            return [f"frame {number}: no header AW seen from cycle {since_cycle} to {header.cycle}"]
        records = set(self.record_addresses(number))
        record_responses = [self.bus.response_cycle(index) for index, (cycle, address) in enumerate(self.bus.aw)
                            if since_cycle <= cycle and index < header_index and address in records]
        header_cycle = self.bus.aw[header_index][0]
        last_record = max((cycle for cycle in record_responses if cycle is not None), default=None)
        if None in record_responses:
            errors.append(f"frame {number}: a record write has no response")
        if last_record is not None and header_cycle <= last_record:
            errors.append(f"frame {number}: header AW at cycle {header_cycle}, last record response at {last_record}")
        header_response = self.bus.response_cycle(header_index)
        rises = [cycle for cycle in self.bus.irq_rises if cycle >= since_cycle]
        if header_response is None:
            errors.append(f"frame {number}: header write has no response")
        elif not rises:
            errors.append(f"frame {number}: irq never rose for FRAME_DONE")
        elif rises[0] <= header_response:
            errors.append(f"frame {number}: irq rose at cycle {rises[0]}, header response at {header_response}")
        self.progress(f"frame {number}: {len(record_responses)} records, last response at cycle {last_record}, "
                      f"header AW at {header_cycle}, response at {header_response}, irq at {rises[:1]}")
        return errors

    def check_cube(self, number, owners=None):
        """Compare the range-Doppler cube written by the number-th frame with post-processing."""
        found = self.result(number)
        seen, repeated = (owners or self.attribution()).doppler_beats(number)
        if not seen:
            return [f"frame {number}: no range-Doppler cube written"]
        beats = {address: beat for address, beat in words_to_beats(found.words).items()
                 if address not in self.failed_writes}
        wrong = sorted(address for address in beats if seen.get(address) != beats[address])
        errors = [f"frame {number}: range-Doppler beat {address:#x} ({self.locate(address)}): expected "
                  f"{beats[address]:#066x}, seen {seen.get(address, 0):#066x}" for address in wrong[:4]]
        if len(wrong) > 4:
            errors.append(f"frame {number}: {len(wrong)} range-Doppler beats differ")
        extra = set(seen) - set(beats)
        if extra:
            errors.append(f"frame {number}: {len(extra)} range-Doppler beats outside the cube, first {min(extra):#x}")
        if repeated:
            errors.append(f"frame {number}: {len(repeated)} range-Doppler beats written more than once, first "
                          f"{repeated[0]:#x}")
        return errors

    def check_captured(self, number):
        """Compare the list captured for a frame with the model, field by field."""
        found = self.result(number)
        header_burst, written = self.attribution().list_of(number)
        if header_burst is None:
            return [f"frame {number}: no list header was written"]
        header = header_burst.beat(0)
        records = [written.get(index) for index in range(fm.unpack_header(header)["count"])]
        errors = []
        beyond = sorted(index for index in written if not 0 <= index < len(found.records))
        if beyond:
            errors.append(f"frame {number}: {len(beyond)} records written beyond the expected {len(found.records)}, "
                          f"first at index {beyond[0]}")
        if header != found.header:
            seen, expected = fm.unpack_header(header), fm.unpack_header(found.header)
            changed = {name: (expected[name], seen[name]) for name in seen if seen[name] != expected[name]}
            errors.append(f"frame {number}: header fields (expected, seen) {changed}")
        for index, expected in enumerate(found.records):
            seen = records[index] if index < len(records) else None
            if seen != expected:
                errors.append(f"frame {number} record {index}: expected {det.unpack_record(expected)}, seen "
                              f"{None if seen is None else det.unpack_record(seen)}")
                if len(errors) > 8:
                    break
        return errors

    async def wait_frames_done(self, count, cycles, label):
        """Poll FRAMES_DONE until it reaches count."""
        start = self.cycles()
        while True:
            done = await self.read(fm.REG_FRAMES_DONE)
            if done >= count:
                self.progress(f"{label}: FRAMES_DONE {done} after {self.cycles() - start} cycles")
                return done
            if self.cycles() - start > cycles:
                status = await self.read(rp.REG_STATUS)
                raise AssertionError(f"{label}: FRAMES_DONE {done}, expected {count} within {cycles} cycles "
                                     f"(STATUS {status:#x}, {len(self.bus.aw)} write and {self.bus.ar} read bursts, "
                                     f"{len(self.lists)} list headers seen)")
            await self.clock_cycles(POLL_CYCLES)

    def captured_records(self, number):
        """Return the records up to the header's count that the block wrote for a frame, or None."""
        header, written = self.attribution().list_of(number)
        if header is None:
            return None
        count = fm.unpack_header(header.beat(0))["count"]
        return [written[index] for index in range(count) if index in written]

    def captured_cells(self, number):
        """Return (range bin, Doppler bin) of every record that the block wrote for a frame, or None."""
        records = self.captured_records(number)
        if records is None:
            return None
        return [(record & 0xFFFF, record >> 16 & 0xFFFF) for record in records]

    def report_targets(self, number, targets):
        """Match the records that the block wrote with the targets and print the misses."""
        found = self.result(number)
        profile = found.profile
        reported = self.captured_records(number)
        if reported is None:
            log(f"frame {number}: no list written, every target counts as missed")
            reported = []
        hits, missed, false = match_targets(profile, targets, reported)
        for target in missed:
            near = [(record & 0xFFFF, record >> 16 & 0xFFFF, record_azimuths(record)) for record in reported
                    if abs((record & 0xFFFF) - profile.bin_start - target.k) <= 1
                    and doppler_distance(record >> 16 & 0xFFFF, target.d, profile.loops) <= 1]
            cell = (target.k, target.d % found.value.shape[1])
            log(f"frame {number} miss: {describe(target)}, map value {int(found.value[cell])}, "
                f"records in range and Doppler (bin, bin, azimuths) {near}")
        if false:
            log(f"frame {number}: {len(false)} records near no target, first {false[:4]}")
        return len(hits), missed, false


# ---------------------------------------------------------------------------
# Whole-frame checks


def write_burst_errors(env, expected, numbers):
    """Add the list bursts of the frames in numbers to expected and compare every write burst seen."""
    errors = []
    for number in numbers:
        found = env.result(number)
        expected.update((address, 1) for address in found.words if address % fm.BEAT_BYTES == 0)
        expected.update((address, 1) for address in found.beats)
    seen = Counter(env.memory.log_entries)
    env.progress(f"{sum(seen.values())} write bursts seen, {sum(expected.values())} expected")
    for (address, beats), count in sorted((seen - expected).items())[:6]:
        errors.append(f"unexpected burst of {beats} beats at {address:#x} ({env.locate(address)}), {count} times")
    for (address, beats), count in sorted((expected - seen).items())[:6]:
        errors.append(f"missing burst of {beats} beats at {address:#x} ({env.locate(address)}), {count} times")
    errors += env.owner_errors()
    errors += [f"AXI write rule: {message}" for message in env.memory.violations]
    errors += [f"AXI read rule: {message}" for message in env.reader.violations]
    errors += [f"AXI bus: {message}" for message in env.bus.violations]
    return errors


def post_numbers(env):
    return [frame.number for frame in env.model.frames if frame.profile.post_enable]


def expected_irq(env, numbers, read_error=False):
    """Return IRQ_STATUS after the given frames, on top of the range model's bits."""
    status = env.model.irq_status | rp.IRQ_FRAME_DONE
    if any(env.result(number).overflow.any() or env.result(number).angle_overflows for number in numbers):
        status |= rp.IRQ_FFT_OVERFLOW
    if read_error:
        status |= rp.IRQ_AXI_READ_ERROR
    return status


async def check_frames(env, numbers, since_cycle, irq_numbers=None, empty_lists=False):
    """Check memory, reads, list order, captured lists and counters after the given frames.

    An empty list is an error unless empty_lists is set, because most tests
    need detections to check anything.
    """
    done = post_numbers(env)
    errors = env.check_memory()
    errors += env.check_reads(done)
    for number in numbers:
        if irq_numbers is None or number in irq_numbers:
            errors += env.check_list_order(number, since_cycle)
        errors += env.check_captured(number)
        errors += env.check_cube(number)
        found = env.result(number)
        header = fm.unpack_header(found.header)
        env.progress(f"frame {number}: {header['count']} records expected, header {found.header:#x}")
        if not found.records and not empty_lists:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")

    # Count the Doppler transforms and their clamps on top of the range model
    results = [env.result(number) for number in done]
    extra = {
        "frames_done": len(env.model.frames),
        "busy_cycles": env.model.counters["busy_cycles"]
        + sum(found.profile.bin_count * found.profile.channels * found.profile.loops + sum(found.angle_busy)
              for found in results),
        "fft_overflows": env.model.counters["fft_overflows"]
        + sum(int(found.overflow.sum()) + found.angle_overflows for found in results),
        "output_saturations": env.model.counters["output_saturations"]
        + sum(found.saturations + found.angle_saturations for found in results),
    }
    errors += await env.check_counters(extra)
    return errors


async def run_refusals(env, profile, refused, play, check=None, first_label="accepted profile"):
    """Play a frame with profile, then one frame after each refused set, and return the mismatches.

    refused holds (label, profile) pairs, and each set must be refused at its
    frame-start: COMMIT.PENDING set by the commit and clear after the
    frame-start, the set counted by CONFIG_ERRORS and CONFIG_ERROR, and the
    frame exact with profile. play(number) returns the events of a frame, and
    check(number) any further errors of it.
    """
    since = 0
    failures = []
    for number in range(1 + len(refused)):
        errors = []
        label = first_label
        if number:
            label, wrong = refused[number - 1]
            if not wrong.violations():
                errors.append("the model takes the set")
            await env.set_profile(wrong)
            env.progress(f"frame {number}: committed {label}, window words "
                         f"{fm.window_register(wrong.cfar.range_window):#010x} (range) and "
                         f"{fm.window_register(wrong.cfar.doppler_window):#010x} (Doppler)")
            if not await env.read(rp.REG_COMMIT) & 1:
                errors.append("COMMIT.PENDING reads 0 after the commit")

        # Play the frame and wait for its list
        await env.run(play(number))
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
        if env.model.frames[number].profile != profile:
            errors.append("the model took the refused set")

        # Check the list, both cubes, the counters and the refusal
        if check is not None:
            errors += check(number)
        errors += await check_frames(env, [number], since)
        pending = await env.read(rp.REG_COMMIT) & 1
        config_errors = await env.read(rp.REG_CONFIG_ERRORS)
        status = await env.read(rp.REG_IRQ_STATUS)
        env.progress(f"frame {number}: {label}, COMMIT.PENDING {pending}, CONFIG_ERRORS {config_errors}, "
                     f"IRQ_STATUS {status:#x}")
        if pending:
            errors.append("COMMIT.PENDING still set after the frame-start")
        if config_errors != number:
            errors.append(f"CONFIG_ERRORS {config_errors}, expected {number}")
        if bool(status & rp.IRQ_CONFIG_ERROR) != bool(number):
            errors.append(f"IRQ_STATUS {status:#x}, CONFIG_ERROR expected {int(bool(number))}")
        if status != expected_irq(env, [number]):
            errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        since = env.cycles()
        failures += [f"frame {number}, {label}: {line}" for line in errors]
        env.progress(f"frame {number}: {len(errors)} mismatches")
    return failures


# ---------------------------------------------------------------------------
# Scene runs


async def run_scenes(env, profile, scenes, batch, snr_db=(18.0, 24.0), max_targets=3, array_map=None,
                     pick=random_targets):
    """Play scenes back to back in batches and check every list against the model.

    A profile with the angle pass needs the array map that its bank holds,
    which places the targets' channels. pick(rng, profile, count, snr_db)
    gives the targets of a scene. Returns the bit-exact mismatches, the
    number of targets and the missed targets.
    """
    errors, total, misses, false = [], 0, [], 0
    range_table = env.tables.get(profile.range_window_bank) if profile.range_window_enable else None
    doppler_table = env.doppler_tables.get(profile.doppler_window_bank) if profile.doppler_window_enable else None
    for first in range(0, scenes, batch):
        numbers = list(range(first, min(first + batch, scenes)))
        events, targets = [], {}
        for number in numbers:
            targets[number] = pick(env.rng, profile, int(env.rng.integers(1, max_targets + 1)), snr_db)
            events += scene_events(env.rng, profile, targets[number], array_map=array_map, range_table=range_table,
                                   doppler_table=doppler_table)
        env.progress(f"scenes {numbers[0]} to {numbers[-1]}: {sum(map(len, targets.values()))} targets")
        await env.run(events)
        await env.wait_frames_done(numbers[-1] + 1, len(numbers) * POST_CYCLES, f"scenes to {numbers[-1]}")

        # Compare each list with the model, then match the written records with the targets
        for number in numbers:
            errors += env.check_captured(number)
            errors += env.check_cube(number)
            hits, missed, extra = env.report_targets(number, targets[number])
            total += len(targets[number])
            misses += [(number, target) for target in missed]
            false += len(extra)
        env.progress(f"after scene {numbers[-1]}: {total - len(misses)} of {total} targets found, "
                     f"{false} records near no target, {len(errors)} list mismatches")
    return errors, total, misses


def miss_report(total, misses):
    """Print the misses and return the fraction found."""
    for number, target in misses:
        log(f"missed in scene {number}: {describe(target)}")
    fraction = (total - len(misses)) / total if total else 0.0
    log(f"{total - len(misses)} of {total} targets found ({100 * fraction:.1f} %), {len(misses)} missed")
    return fraction
