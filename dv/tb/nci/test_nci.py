"""NCI map and DDM band resolution against the project model"""

import os
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mrs_model import ddm
from mrs_model import detection as det
from unit_bench import load_package, reset_after_falling_edge

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 4

# Map read data comes this many cycles after the request
READ_LATENCY = 2

# Cycles without a further map write once a frame's cells are all written
SETTLE_CYCLES = 64

# Give up when nothing moves for this many cycles
WATCHDOG_CYCLES = 2000

# Cycles from the last Doppler sample to the last map cell, L more in a DDM frame
TDM_DRAIN_CYCLES = 7
DDM_DRAIN_CYCLES = 21

PKG = load_package()
NUM_SLOTS = PKG["NumFrameSlots"]
BAND_WIDTH = PKG["DdmBandWidth"]
SAMPLE_MASK = (1 << PKG["SampleWidth"]) - 1
SLOT_FIELDS = {
    "channel_count": PKG["ChannelWidth"],
    "log_loops": 4,
    "bin_count": PKG["BinCountWidth"],
    "ddm_enable": 1,
    "ddm_log_bands": PKG["DdmLogBandsWidth"],
    "ddm_tx_count": PKG["DdmTxWidth"],
    "ddm_bands": PKG["DdmMaxTx"] * BAND_WIDTH,
}


def clip16(values):
    return np.clip(np.rint(values), -(1 << 15), (1 << 15) - 1).astype(np.int64)


def symmetric(profile: ddm.DdmProfile) -> bool:
    """Return True when the occupancy mask equals one of its rotations."""
    bands = profile.bands_count
    mask = profile.occupancy
    return any(ddm.rotate_mask(mask, step, bands) == mask for step in range(1, bands))


# ---------------------------------------------------------------------------
# Frames


@dataclass
class Frame:
    """Doppler outputs of one frame and the map the model expects from them."""

    label: str
    bins: int
    loops: int
    channels: int
    profile: ddm.DdmProfile
    doppler_i: np.ndarray
    doppler_q: np.ndarray
    stop_rate: float = 0.0
    max_gap: int = 1
    value: np.ndarray = None
    rotation: np.ndarray = None
    ties: int = 0

    def __post_init__(self):
        acc = det.integrate(self.doppler_i, self.doppler_q)
        if self.profile.enable:
            self.value, self.rotation = ddm.fold_map(acc, self.profile)
            scores = ddm.fold_scores(acc, self.profile)
            least = scores.min(axis=1)
            self.ties = int((((scores == least[:, None, :]).sum(axis=1) > 1) & (least > 0)).sum())
        else:
            self.value = np.asarray(det.log2_q88(acc), dtype=np.int64)
            self.rotation = np.zeros(self.value.shape, dtype=np.int64)

    @property
    def columns(self):
        return self.value.shape[1]

    @property
    def cells(self):
        return self.bins * self.columns

    def describe(self):
        text = f"{self.label}: K {self.bins}, L {self.loops}, V {self.channels}"
        if self.profile.enable:
            text += (f", DDM M {self.profile.bands_count}, T {self.profile.tx_count}, "
                     f"bands {list(self.profile.bands[:self.profile.tx_count])}, {self.ties} ties")
        else:
            text += ", TDM"
        return text + f", {self.cells} cells"

    def slot_values(self):
        bands = 0
        for t, band in enumerate(self.profile.bands):
            bands |= band << (BAND_WIDTH * t)
        return {
            "channel_count": self.channels,
            "log_loops": self.loops.bit_length() - 1,
            "bin_count": self.bins,
            "ddm_enable": int(self.profile.enable),
            "ddm_log_bands": self.profile.log_bands,
            "ddm_tx_count": self.profile.tx_count,
            "ddm_bands": bands,
        }

    def pipeline_samples(self, pipeline):
        """Return (k, v, d) of one pipeline in the Doppler reader's order as three lists."""
        ks, vs, ds = [], [], []
        for block in range(-(-self.bins // 16)):
            for v in range(self.channels):
                for k in range(16 * block + pipeline, min(16 * block + 16, self.bins), 2):
                    ks += [k] * self.loops
                    vs += [v] * self.loops
                    ds += range(self.loops)
        return ks, vs, ds


# Shape of the unused slots, so a read of the wrong slot shows
DECOY = dict(channel_count=5, log_loops=7, bin_count=256, ddm_enable=1, ddm_log_bands=3, ddm_tx_count=3,
             ddm_bands=0x0000_0000_0000_0521)


def random_profile(rng, loops, log_bands=None, tx_count=None):
    """Draw a band table that the limit check takes: distinct, below M, not symmetric."""
    if log_bands is None:
        largest = min(ddm.MAX_LOG_BANDS, loops.bit_length() - 1 - 3)
        log_bands = int(rng.integers(ddm.MIN_LOG_BANDS, largest + 1))
    bands = 1 << log_bands
    while True:
        count = tx_count if tx_count is not None else int(rng.integers(1, min(bands - 1, ddm.MAX_TX) + 1))
        used = [int(band) for band in rng.permutation(bands)[:count]]

        # entries from T on are not checked and must be ignored
        spare = [int(band) for band in rng.integers(0, 16, ddm.MAX_TX - count)]
        profile = ddm.DdmProfile(log_bands=log_bands, tx_count=count, bands=tuple(used + spare))
        if not symmetric(profile):
            return profile


def noise(rng, bins, channels, loops, low=0.5, high=2.0):
    level = 10 ** rng.uniform(low, high, (bins, 1, loops))
    doppler_i = clip16(rng.normal(0, 1, (bins, channels, loops)) * level)
    doppler_q = clip16(rng.normal(0, 1, (bins, channels, loops)) * level)
    return doppler_i, doppler_q


def place(rng, doppler_i, doppler_q, k, d, amplitude):
    channels = doppler_i.shape[1]
    phase = rng.uniform(0, 2 * np.pi, channels)
    doppler_i[k, :, d] = clip16(amplitude * np.cos(phase))
    doppler_q[k, :, d] = clip16(amplitude * np.sin(phase))


def ddm_frame(rng, label, bins, loops, channels, profile, targets=None, ties=0, zeros=2, full_scale=True,
              stop_rate=0.0, max_gap=1):
    """Noise with targets at every rotation, cells of equal bands and empty cells."""
    doppler_i, doppler_q = noise(rng, bins, channels, loops)
    bands = profile.bands_count
    folded = loops >> profile.log_bands
    occupied = profile.bands[:profile.tx_count]
    if targets is None:
        targets = max(2 * bands, bins * folded // 16)

    # a target shows in the band of every transmitter, rotated by s
    for index in range(targets):
        k, j = int(rng.integers(0, bins)), int(rng.integers(0, folded))
        rotation = index % bands
        amplitude = 10 ** rng.uniform(2.5, 4.3)
        for band in occupied:
            place(rng, doppler_i, doppler_q, k, j + ((rotation + band) % bands) * folded, amplitude * rng.uniform(0.5, 1))

    # with one transmitter, two equal bands above the rest tie their rotations
    for _ in range(ties):
        k, j = int(rng.integers(0, bins)), int(rng.integers(0, folded))
        first, second = (int(n) for n in rng.choice(bands, 2, replace=False))
        place(rng, doppler_i, doppler_q, k, j + first * folded, 3000)
        doppler_i[k, :, j + second * folded] = doppler_i[k, :, j + first * folded]
        doppler_q[k, :, j + second * folded] = doppler_q[k, :, j + first * folded]

    # empty cells tie every rotation at 0, and one cell has the largest power
    for _ in range(zeros):
        k, j = int(rng.integers(0, bins)), int(rng.integers(0, folded))
        for n in range(bands):
            doppler_i[k, :, j + n * folded] = 0
            doppler_q[k, :, j + n * folded] = 0
    if full_scale:
        k, j = bins - 1, folded - 1
        for n in range(bands):
            doppler_i[k, :, j + n * folded] = -(1 << 15)
            doppler_q[k, :, j + n * folded] = -(1 << 15)
    return Frame(label, bins, loops, channels, profile, doppler_i, doppler_q, stop_rate, max_gap)


def tdm_frame(rng, label, bins, loops, channels, stop_rate=0.0, max_gap=1):
    doppler_i, doppler_q = noise(rng, bins, channels, loops, 1.0, 3.5)
    doppler_i[0, :, 0] = -(1 << 15)
    doppler_q[0, :, 0] = -(1 << 15)
    doppler_i[bins - 1, :, loops - 1] = 0
    doppler_q[bins - 1, :, loops - 1] = 0
    return Frame(label, bins, loops, channels, ddm.TDM, doppler_i, doppler_q, stop_rate, max_gap)


def random_shape(rng, ddm_mode, max_samples=24576):
    """Draw L, then V and K within the map and the run time of the test."""
    loops = 1 << int(rng.integers(4, 10))
    channels = int(rng.integers(1, 17))
    if not ddm_mode and rng.random() < 0.5:
        channels = min(192, channels * int(rng.integers(1, 13)))
    channels = max(1, min(channels, max_samples // (8 * loops)))
    largest = min(max_samples // (loops * channels), PKG["MapCells"] // loops) // 8
    bins = 8 * int(rng.integers(1, largest + 1))
    return bins, loops, channels


# ---------------------------------------------------------------------------
# Environment


@dataclass
class FrameResult:
    frame: Frame
    slot: int
    held: int = 0
    first_cycle: int = None
    input_cycles: int = 0
    map_writes: int = 0
    last_accept: int = None
    drain: int = None
    errors: list = field(default_factory=list)


class NciEnv:
    """Clock, reset, descriptor slots, Doppler outputs and the map read port of mrs_nci_tb."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.log = dut._log
        self.rng = rng
        self.slot = 0
        self.ports = [
            {name: getattr(dut, f"route{p}_{name}") for name in
             ("valid", "ready", "i", "q", "frame", "channel", "index", "bin", "size", "first", "last")}
            for p in (0, 1)
        ]

    async def reset(self):
        dut = self.dut
        for port in self.ports:
            for name, handle in port.items():
                if name != "ready":
                    handle.value = 0
        dut.read_valid.value = 0
        dut.read_k.value = 0
        dut.read_d.value = 0
        dut.post_frame.value = 0
        self.write_slots([DECOY] * NUM_SLOTS)
        await reset_after_falling_edge(dut, CLOCK_PERIOD_PS, RESET_CYCLES)
        self.log.info("reset released")

    def write_slots(self, values):
        for name, width in SLOT_FIELDS.items():
            packed = 0
            for slot in range(NUM_SLOTS):
                packed |= values[slot][name] << (slot * width)
            getattr(self.dut, f"frame_{name}").value = packed

    def counter(self, name):
        return int(getattr(self.dut, name).value)

    async def run(self, frame: Frame) -> FrameResult:
        """Feed one frame, wait for its map and read every cell back."""
        dut = self.dut
        rng = self.rng
        result = FrameResult(frame, self.slot)
        self.slot = (self.slot + 1) % NUM_SLOTS
        values = [DECOY] * NUM_SLOTS
        values[result.slot] = frame.slot_values()
        self.write_slots(values)
        dut.post_frame.value = result.slot
        self.log.info("%s, slot %d", frame.describe(), result.slot)

        streams = [frame.pipeline_samples(pipeline) for pipeline in (0, 1)]
        samples = []
        for ks, vs, ds in streams:
            samples.append(([int(x) & SAMPLE_MASK for x in frame.doppler_i[ks, vs, ds]],
                            [int(x) & SAMPLE_MASK for x in frame.doppler_q[ks, vs, ds]]))
        for port in self.ports:
            port["frame"].value = result.slot
            port["size"].value = frame.loops.bit_length() - 1
        await RisingEdge(dut.clk)

        # feed both pipelines with gaps of valid
        writes_start = self.counter("map_write_count")
        held_start = self.counter("held_count")
        position = [0, 0]
        shown = [False, False]
        gap = [0, 0]
        totals = [len(stream[0]) for stream in streams]
        step = max(sum(totals) // 4, 1)
        reported = 0
        cycle = 0
        while position[0] < totals[0] or position[1] < totals[1]:
            for pipeline in (0, 1):
                port = self.ports[pipeline]
                if shown[pipeline] or position[pipeline] >= totals[pipeline]:
                    continue
                if gap[pipeline]:
                    gap[pipeline] -= 1
                    port["valid"].value = 0
                    continue
                if frame.stop_rate and rng.random() < frame.stop_rate:
                    gap[pipeline] = int(rng.integers(0, frame.max_gap))
                    port["valid"].value = 0
                    continue
                ks, vs, ds = streams[pipeline]
                index = position[pipeline]
                port["i"].value = samples[pipeline][0][index]
                port["q"].value = samples[pipeline][1][index]
                port["channel"].value = vs[index]
                port["index"].value = ks[index]
                port["bin"].value = ds[index]
                port["first"].value = int(ds[index] == 0)
                port["last"].value = int(ds[index] == frame.loops - 1)
                port["valid"].value = 1
                shown[pipeline] = True
                if result.first_cycle is None:
                    result.first_cycle = cycle
            await ReadOnly()
            for pipeline in (0, 1):
                if shown[pipeline] and int(self.ports[pipeline]["ready"].value):
                    position[pipeline] += 1
                    shown[pipeline] = False
                    result.last_accept = self.counter("cycle_count")
            await RisingEdge(dut.clk)
            cycle += 1
            for pipeline in (0, 1):
                if not shown[pipeline]:
                    self.ports[pipeline]["valid"].value = 0
            taken = position[0] + position[1]
            if taken >= reported + step:
                reported = taken
                self.log.info("%s: %d of %d samples taken by cycle %d", frame.label, taken, sum(totals), cycle)
            if cycle > sum(totals) * (frame.max_gap + 2) + WATCHDOG_CYCLES:
                raise AssertionError(f"{frame.label}: watchdog, samples {position} of {totals} at cycle {cycle}")
        result.input_cycles = cycle - (result.first_cycle or 0)
        result.held = self.counter("held_count") - held_start

        # wait for the last cell, then make sure no more come. The write counter
        # shows a cell a cycle after its write.
        idle = 0
        last = -1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            written = self.counter("map_write_count") - writes_start
            if written != last:
                result.drain = self.counter("cycle_count") - 1 - result.last_accept
            idle = 0 if written != last else idle + 1
            last = written
            if written >= frame.cells and idle >= SETTLE_CYCLES:
                break
            if idle > WATCHDOG_CYCLES:
                raise AssertionError(f"{frame.label}: watchdog, {written} of {frame.cells} map cells written")
        await RisingEdge(dut.clk)
        result.map_writes = last
        if last != frame.cells:
            result.errors.append(f"nci_seq_map_writes counted {last} cells, expected {frame.cells}")
        drain = frame.loops + DDM_DRAIN_CYCLES if frame.profile.enable else TDM_DRAIN_CYCLES
        if result.drain != drain:
            result.errors.append(f"last map cell {result.drain} cycles after the last sample, expected {drain}")
        self.log.info("%s: %d map cells written, the last %d cycles after the last sample, input took %d cycles "
                      "with %d held", frame.label, last, result.drain, result.input_cycles, result.held)

        # read every cell back, one request per cycle
        requests = [(k, j) for k in range(frame.bins) for j in range(frame.columns)]
        pending = []
        index = 0
        mismatches = 0
        while index < len(requests) or pending:
            if index < len(requests):
                k, j = requests[index]
                dut.read_valid.value = 1
                dut.read_k.value = k
                dut.read_d.value = j
                pending.append((k, j, READ_LATENCY))
                index += 1
            else:
                dut.read_valid.value = 0
            await ReadOnly()
            if pending and pending[0][2] == 0:
                k, j, _ = pending.pop(0)
                value = int(dut.read_value.value)
                rotation = int(dut.read_rotation.value)
                want = (int(frame.value[k, j]), int(frame.rotation[k, j]))
                if (value, rotation) != want:
                    mismatches += 1
                    if len(result.errors) < 12:
                        result.errors.append(f"cell (k {k}, j {j}): value {value:#06x} rotation {rotation}, "
                                             f"expected value {want[0]:#06x} rotation {want[1]}")
            pending = [(k, j, wait - 1) for k, j, wait in pending]
            await RisingEdge(dut.clk)
        dut.read_valid.value = 0
        if mismatches:
            result.errors.append(f"{mismatches} of {frame.cells} cells differ")
        else:
            self.log.info("%s: all %d cells match the model", frame.label, frame.cells)
        return result

    async def run_all(self, frames):
        results = []
        for frame in frames:
            results.append(await self.run(frame))
        errors = [f"{r.frame.label}: {line}" for r in results for line in r.errors]
        for line in errors[:24]:
            self.log.error("%s", line)
        assert not errors, f"{len(errors)} problems, first: {errors[0]}"
        return results


def make_rng(offset):
    return np.random.default_rng(int(os.environ.get("TB_SEED", "7")) * 1000 + offset)


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_corners(dut):
    """R = 1, M = 2, M = 16, ties and empty cells, with TDM frames in between and gaps of valid."""
    rng = make_rng(1)
    env = NciEnv(dut, rng)
    await env.reset()
    frames = [
        tdm_frame(rng, "TDM before", bins=24, loops=32, channels=6, stop_rate=0.05, max_gap=5),
        ddm_frame(rng, "R 1, M 2", bins=16, loops=16, channels=1,
                  profile=ddm.DdmProfile(log_bands=1, tx_count=1, bands=(1,)), stop_rate=0.1, max_gap=3),
        ddm_frame(rng, "M 16", bins=16, loops=128, channels=2, targets=64,
                  profile=random_profile(rng, 128, log_bands=4, tx_count=5)),
        tdm_frame(rng, "TDM between", bins=8, loops=64, channels=36, stop_rate=0.2, max_gap=12),
        ddm_frame(rng, "ties, M 4", bins=24, loops=64, channels=3, ties=24, zeros=6,
                  profile=ddm.DdmProfile(log_bands=2, tx_count=1, bands=(2, 7, 7)), stop_rate=0.02, max_gap=40),
        ddm_frame(rng, "R 16, M 8", bins=8, loops=64, channels=16,
                  profile=random_profile(rng, 64, log_bands=3, tx_count=7)),
        ddm_frame(rng, "R 1, M 16, L 512", bins=16, loops=512, channels=1, targets=96,
                  profile=random_profile(rng, 512, log_bands=4)),
    ]
    results = await env.run_all(frames)

    # the cases the test is meant to reach
    assert frames[4].ties > 0, "the tie frame has no tie of a nonzero score"
    seen = set(int(r) for r in np.unique(frames[2].rotation))
    assert seen == set(range(16)), f"M 16 frame reaches rotations {sorted(seen)} only"
    for result in results:
        assert result.held == 0, f"{result.frame.label}: route input held {result.held} cycles"


@cocotb.test()
async def test_random(dut):
    """Random R, L, M, T and band tables, TDM frames in between, random gaps of valid."""
    rng = make_rng(2)
    env = NciEnv(dut, rng)
    await env.reset()
    count = int(os.environ.get("NCI_RANDOM_FRAMES", "16"))
    frames = []
    for index in range(count):
        ddm_mode = index % 3 != 2
        bins, loops, channels = random_shape(rng, ddm_mode)
        stop_rate = float(rng.choice([0.0, 0.01, 0.1, 0.4]))
        max_gap = int(rng.choice([2, 8, 64]))
        if ddm_mode:
            profile = random_profile(rng, loops)
            frames.append(ddm_frame(rng, f"random {index}", bins, loops, channels, profile,
                                    ties=2 if profile.tx_count == 1 else 0, stop_rate=stop_rate, max_gap=max_gap))
        else:
            frames.append(tdm_frame(rng, f"random {index}", bins, loops, channels, stop_rate, max_gap))
    results = await env.run_all(frames)
    for result in results:
        assert result.held == 0, f"{result.frame.label}: route input held {result.held} cycles"


@cocotb.test()
async def test_rate(dut):
    """Back-to-back last-channel samples: a DDM frame is held no longer than the same TDM frame."""
    rng = make_rng(3)
    env = NciEnv(dut, rng)
    await env.reset()
    problems = []
    for bins, loops, channels, log_bands in ((64, 16, 1, 1), (32, 128, 1, 4), (16, 512, 1, 3), (16, 64, 2, 2)):
        profile = random_profile(rng, loops, log_bands=log_bands)
        folded = ddm_frame(rng, f"DDM R {channels}, L {loops}, M {profile.bands_count}", bins, loops, channels,
                           profile)
        plain = Frame(f"TDM R {channels}, L {loops}", bins, loops, channels, ddm.TDM, folded.doppler_i,
                      folded.doppler_q)
        tdm_result, ddm_result = await env.run_all([plain, folded])
        dut._log.info("%s: %d input cycles, %d held, TDM %d input cycles, %d held", folded.label,
                      ddm_result.input_cycles, ddm_result.held, tdm_result.input_cycles, tdm_result.held)
        if ddm_result.held > tdm_result.held or ddm_result.input_cycles > tdm_result.input_cycles:
            problems.append(f"{folded.label}: held {ddm_result.held} cycles over {ddm_result.input_cycles}, "
                            f"TDM {tdm_result.held} over {tdm_result.input_cycles}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_full_map(dut):
    """A DDM frame of 65,536 folded cells: K 256, L 512, M 2, R 1."""
    rng = make_rng(4)
    env = NciEnv(dut, rng)
    await env.reset()
    frame = ddm_frame(rng, "65,536 cells", bins=256, loops=512, channels=1,
                      profile=ddm.DdmProfile(log_bands=1, tx_count=1, bands=(0,)), targets=4096, zeros=16,
                      stop_rate=0.001, max_gap=16)
    assert frame.cells == PKG["MapCells"], f"frame has {frame.cells} cells"
    await env.run_all([frame])
