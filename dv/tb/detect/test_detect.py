"""NCI, CFAR and peak grouping against the detection model"""

import os
import re
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from mrs_model import detection as det

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 4
TAIL_CYCLES = 32

# Give up when nothing moves for this many cycles
WATCHDOG_CYCLES = 4000

CA = det.MODE_CELL_AVERAGE
OS = det.MODE_ORDERED_STATISTIC


def load_package():
    """Return the integer localparams of mrs_pkg."""
    path = os.path.join(os.path.dirname(__file__), "..", "..", "..", "rtl", "pkg", "mrs_pkg.sv")
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    values = {}
    pattern = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);")
    for name, expression in pattern.findall(text):
        values[name] = eval(expression.replace("/", "//"), {}, dict(values))
    return values


PKG = load_package()
NUM_SLOTS = PKG["NumFrameSlots"]
WINDOW_WIDTH = PKG["CfarTrainWidth"] + PKG["CfarGuardWidth"] + PKG["CfarRankWidth"] + PKG["MapValueWidth"]
SLOT_FIELDS = {
    "rx_count": 5,
    "tx_slots": PKG["TxSlotWidth"],
    "channel_count": PKG["ChannelWidth"],
    "log_loops": 4,
    "bin_start": PKG["BinWidth"],
    "bin_count": PKG["BinCountWidth"],
    "cfar_mode": 1,
    "cfar_doppler_enable": 1,
    "cfar_range": WINDOW_WIDTH,
    "cfar_doppler": WINDOW_WIDTH,
}
SAMPLE_MASK = (1 << PKG["SampleWidth"]) - 1


def window_code(window: det.Window) -> int:
    """Pack cfar_window_t, train in the top bits."""
    rank_shift = PKG["MapValueWidth"]
    guard_shift = rank_shift + PKG["CfarRankWidth"]
    train_shift = guard_shift + PKG["CfarGuardWidth"]
    return window.train << train_shift | window.guard << guard_shift | window.rank << rank_shift | window.offset


@dataclass
class Profile:
    """Detection fields of one frame descriptor."""

    bins: int
    loops: int
    rx_count: int
    tx_slots: int
    bin_start: int
    settings: det.CfarSettings

    @property
    def channels(self):
        return self.rx_count * self.tx_slots

    def slot_values(self):
        return {
            "rx_count": self.rx_count,
            "tx_slots": self.tx_slots,
            "channel_count": self.channels,
            "log_loops": self.loops.bit_length() - 1,
            "bin_start": self.bin_start,
            "bin_count": self.bins,
            "cfar_mode": self.settings.mode,
            "cfar_doppler_enable": int(self.settings.doppler_enable),
            "cfar_range": window_code(self.settings.range_window),
            "cfar_doppler": window_code(self.settings.doppler_window),
        }


# A profile for the unused slots, so a read of the wrong slot shows
DECOY = Profile(
    bins=256,
    loops=128,
    rx_count=5,
    tx_slots=3,
    bin_start=77,
    settings=det.CfarSettings(
        mode=OS,
        doppler_enable=False,
        range_window=det.Window(train=3, guard=5, rank=2, offset=0x1234),
        doppler_window=det.Window(train=7, guard=1, rank=9, offset=0x0777),
    ),
)


def settings_of(mode, doppler_enable, range_window, doppler_window):
    return det.CfarSettings(
        mode=mode,
        doppler_enable=doppler_enable,
        range_window=det.Window(*range_window),
        doppler_window=det.Window(*doppler_window),
    )


# ---------------------------------------------------------------------------
# Scenes


@dataclass
class Scene:
    """Doppler outputs of one frame and what the model expects from them."""

    label: str
    profile: Profile
    slot: int
    doppler_i: np.ndarray
    doppler_q: np.ndarray
    result: det.Detection = None
    records: list = field(default_factory=list)
    cells: list = field(default_factory=list)

    def __post_init__(self):
        value = det.detection_map(self.doppler_i, self.doppler_q)
        self.result = det.detect(value, self.profile.settings)
        self.records = det.records(self.result, self.profile.bin_start)
        self.cells = det.cell_stream(self.result)

    def pipeline_samples(self, pipeline):
        """Return the stream of one pipeline as (k, v, d) in issue order."""
        profile = self.profile
        order = []
        for block in range(profile.bins // 16):
            for v in range(profile.channels):
                for k in range(16 * block + pipeline, 16 * block + 16, 2):
                    for d in range(profile.loops):
                        order.append((k, v, d))
        return order


def clip16(values):
    return np.clip(np.rint(values), -(1 << 15), (1 << 15) - 1).astype(np.int64)


def noise_scene(rng, label, profile, slot, targets=(), plateaus=0, zeros=0):
    """Noise of varying level with point targets, plateaus and empty cells."""
    bins, channels, loops = profile.bins, profile.channels, profile.loops
    level = 10 ** rng.uniform(1.0, 2.5, (bins, 1, loops))
    doppler_i = clip16(rng.normal(0, 1, (bins, channels, loops)) * level)
    doppler_q = clip16(rng.normal(0, 1, (bins, channels, loops)) * level)

    # each target spreads into its neighbours
    for k, d, amplitude in targets:
        for step_k, step_d, gain in ((0, 0, 1.0), (1, 0, 0.4), (-1, 0, 0.4), (0, 1, 0.3), (0, -1, 0.3)):
            near_k, near_d = k + step_k, (d + step_d) % loops
            if 0 <= near_k < bins:
                phase = rng.uniform(0, 2 * np.pi, channels)
                doppler_i[near_k, :, near_d] = clip16(amplitude * gain * np.cos(phase))
                doppler_q[near_k, :, near_d] = clip16(amplitude * gain * np.sin(phase))

    # equal 2 x 2 blocks test the tie rule
    for _ in range(plateaus):
        k = int(rng.integers(0, bins - 1))
        d = int(rng.integers(0, loops))
        columns = [d, (d + 1) % loops]
        sample_i = clip16(rng.normal(0, 4000, channels))
        sample_q = clip16(rng.normal(0, 4000, channels))
        for near_k in (k, k + 1):
            for near_d in columns:
                doppler_i[near_k, :, near_d] = sample_i
                doppler_q[near_k, :, near_d] = sample_q

    # empty cells give map value 0, and one full-scale cell the largest power
    for _ in range(zeros):
        k, d = int(rng.integers(0, bins)), int(rng.integers(0, loops))
        doppler_i[k, :, d] = 0
        doppler_q[k, :, d] = 0
    doppler_i[0, :, 0] = -(1 << 15)
    doppler_q[0, :, 0] = -(1 << 15)
    return Scene(label, profile, slot, doppler_i, doppler_q)


def level_scene(rng, label, profile, slot, levels):
    """Few distinct map values, so most training cells tie with others, and one strong cell."""
    bins, channels, loops = profile.bins, profile.channels, profile.loops
    pick = rng.integers(0, len(levels), (bins, 1, loops))
    amplitude = np.asarray(levels, dtype=np.int64)[pick]
    amplitude[bins // 2, 0, loops // 3] = 12000
    doppler_i = np.broadcast_to(amplitude, (bins, channels, loops)).copy()
    doppler_q = np.broadcast_to(amplitude // 3, (bins, channels, loops)).copy()
    return Scene(label, profile, slot, doppler_i, doppler_q)


def grid_scene(label, profile, slot):
    """Isolated maxima on every even (k, d), more than the table holds."""
    bins, channels, loops = profile.bins, profile.channels, profile.loops
    doppler_i = np.full((bins, channels, loops), 3, dtype=np.int64)
    doppler_q = np.full((bins, channels, loops), -2, dtype=np.int64)
    doppler_i[0::2, :, 0::2] = 9000
    doppler_q[0::2, :, 0::2] = 1200
    return Scene(label, profile, slot, doppler_i, doppler_q)


# ---------------------------------------------------------------------------
# Environment


class DetectEnv:
    """Clock, reset, descriptor slots and the handshake loop of mrs_detect_tb."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.log = dut._log
        self.rng = rng
        self.profiles = [DECOY] * NUM_SLOTS

    async def reset(self):
        dut = self.dut
        self.idle_inputs()
        self.write_slots()
        dut.rst_n.value = 1
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.log.info("reset released")

    def idle_inputs(self):
        dut = self.dut
        dut.post_frame.value = 0
        dut.cfar_start.value = 0
        dut.record_ready.value = 0
        for pipeline in (0, 1):
            for name in ("valid", "i", "q", "frame", "channel", "index", "bin", "size", "first", "last"):
                getattr(dut, f"route{pipeline}_{name}").value = 0

    def write_slots(self):
        """Drive every slot's fields from self.profiles."""
        values = [profile.slot_values() for profile in self.profiles]
        for name, width in SLOT_FIELDS.items():
            packed = 0
            for slot in range(NUM_SLOTS):
                packed |= values[slot][name] << (slot * width)
            getattr(self.dut, f"frame_{name}").value = packed

    def counter(self, name):
        return int(getattr(self.dut, name).value)

    async def run(self, scene: Scene, record_ready=1.0, input_rate=1.0):
        """Feed one frame, start the CFAR and collect the cells and records."""
        dut = self.dut
        rng = self.rng
        profile = scene.profile
        cells_expected = profile.bins * profile.loops
        assert scene.cells, "expected cell list is empty"
        assert scene.records, "expected record list is empty"
        self.log.info(
            "%s: K %d, L %d, V %d, slot %d, mode %s, Doppler CFAR %s, %d peaks, %d records expected",
            scene.label,
            profile.bins,
            profile.loops,
            profile.channels,
            scene.slot,
            "OS" if profile.settings.mode == OS else "CA",
            "on" if profile.settings.doppler_enable else "off",
            len(scene.result.peaks),
            len(scene.records),
        )

        # name the frame in post-processing
        self.profiles = [DECOY] * NUM_SLOTS
        self.profiles[scene.slot] = profile
        self.write_slots()
        dut.post_frame.value = scene.slot
        await RisingEdge(dut.clk)

        # lay out both pipeline streams
        size_code = profile.loops.bit_length() - 1
        streams = [scene.pipeline_samples(pipeline) for pipeline in (0, 1)]
        position = [0, 0]
        shown = [False, False]
        ports = [
            {name: getattr(dut, f"route{p}_{name}") for name in ("valid", "ready", "i", "q", "channel", "index", "bin", "first", "last")}
            for p in (0, 1)
        ]
        for pipeline in (0, 1):
            getattr(dut, f"route{pipeline}_frame").value = scene.slot
            getattr(dut, f"route{pipeline}_size").value = size_code

        map_writes_start = self.counter("map_write_count")
        cfar_done_start = self.counter("cfar_done_count")
        peak_done_start = self.counter("peak_done_count")
        cells = []
        records = []
        frames = set()
        errors = []
        held_record = None
        cycle = 0
        idle = 0

        # The CFAR's Doppler pass reads K x (L + 2 x (GUARD + TRAIN)) cells and shows nothing
        # on the watched ports, so the stall limit covers it
        window = scene.profile.settings.doppler_window
        doppler_reads = scene.profile.bins * (scene.profile.loops + 2 * (window.guard + window.train))
        idle_limit = WATCHDOG_CYCLES + doppler_reads
        started = False
        start_cycle = None
        done_cycle = None
        peak_result = None
        input_done_cycle = None
        report_step = max(cells_expected // 4, 1)
        ready_now = 1

        while True:
            # present the next sample of each pipeline
            for pipeline in (0, 1):
                order = streams[pipeline]
                port = ports[pipeline]
                if position[pipeline] < len(order) and (shown[pipeline] or rng.random() < input_rate):
                    if not shown[pipeline]:
                        k, v, d = order[position[pipeline]]
                        port["i"].value = int(scene.doppler_i[k, v, d]) & SAMPLE_MASK
                        port["q"].value = int(scene.doppler_q[k, v, d]) & SAMPLE_MASK
                        port["channel"].value = v
                        port["index"].value = k
                        port["bin"].value = d
                        port["first"].value = int(d == 0)
                        port["last"].value = int(d == profile.loops - 1)
                        port["valid"].value = 1
                        shown[pipeline] = True
                else:
                    port["valid"].value = 0

            # start the CFAR once the whole map is written
            map_writes = self.counter("map_write_count") - map_writes_start
            if not started and map_writes >= cells_expected and input_done_cycle is not None:
                dut.cfar_start.value = 1
                started = True
                start_cycle = cycle
                self.log.info("%s: map written (%d cells) by cycle %d, CFAR started", scene.label, map_writes, cycle)
            else:
                dut.cfar_start.value = 0
            ready_now = int(rng.random() < record_ready)
            dut.record_ready.value = ready_now

            await ReadOnly()
            moved = False

            # inputs taken at the coming edge
            for pipeline in (0, 1):
                port = ports[pipeline]
                if shown[pipeline] and int(port["ready"].value):
                    position[pipeline] += 1
                    shown[pipeline] = False
                    moved = True
            if input_done_cycle is None and position[0] == len(streams[0]) and position[1] == len(streams[1]):
                input_done_cycle = cycle
                self.log.info("%s: %d Doppler samples taken by cycle %d", scene.label, sum(position), cycle)

            # cells between the CFAR and the peak grouping
            if int(dut.cell_valid.value) and int(dut.cell_ready.value):
                cells.append(
                    (
                        int(dut.cell_k.value),
                        int(dut.cell_d.value),
                        int(dut.cell_value.value),
                        int(dut.cell_statistic.value),
                        bool(int(dut.cell_detected.value)),
                        bool(int(dut.cell_last.value)),
                    )
                )
                moved = True
                if len(cells) % report_step == 0:
                    self.log.info("%s: %d of %d cells at cycle %d", scene.label, len(cells), cells_expected, cycle)

            # records, which must hold while not taken
            if int(dut.record_valid.value):
                word = dut.record_data.value.to_unsigned()
                if held_record is not None and word != held_record:
                    errors.append(f"record changed while held at cycle {cycle}")
                if ready_now:
                    records.append(word)
                    frames.add(int(dut.record_frame.value))
                    held_record = None
                    moved = True
                    if done_cycle is not None:
                        errors.append(f"record {len(records) - 1} sent after pk_seq_done")
                else:
                    held_record = word
            elif held_record is not None:
                errors.append(f"record valid dropped while held at cycle {cycle}")
                held_record = None

            # completion
            if int(dut.peak_done.value) and done_cycle is None:
                done_cycle = cycle
                peak_result = (int(dut.peak_count.value), int(dut.peak_overflow.value), len(records))
                self.log.info("%s: pk_seq_done at cycle %d with %d records", scene.label, cycle, len(records))
                moved = True
            if self.counter("map_write_count") - map_writes_start != map_writes:
                moved = True

            await RisingEdge(dut.clk)
            cycle += 1
            idle = 0 if moved else idle + 1
            if idle > idle_limit:
                raise AssertionError(
                    f"{scene.label}: watchdog, nothing moved for {idle_limit} cycles at cycle {cycle}: "
                    f"inputs {position} of {[len(s) for s in streams]}, map writes {map_writes}, "
                    f"started {started}, cells {len(cells)}, records {len(records)}"
                )
            if done_cycle is not None and cycle - done_cycle > TAIL_CYCLES:
                break

        for pipeline in (0, 1):
            ports[pipeline]["valid"].value = 0
        dut.record_ready.value = 0

        # completion counts
        map_writes = self.counter("map_write_count") - map_writes_start
        if map_writes != cells_expected:
            errors.append(f"nci_seq_map_writes counted {map_writes}, expected K x L = {cells_expected}")
        cfar_done = self.counter("cfar_done_count") - cfar_done_start
        peak_done = self.counter("peak_done_count") - peak_done_start
        if cfar_done != 1 or peak_done != 1:
            errors.append(f"cfar_seq_done pulsed {cfar_done} times and pk_seq_done {peak_done} times, expected 1 each")
        count, overflow, sent = peak_result
        if count != len(scene.records):
            errors.append(f"pk_seq_count {count}, expected {len(scene.records)}")
        if overflow != scene.result.overflow:
            errors.append(f"pk_seq_overflow {overflow}, expected {scene.result.overflow}")
        if sent != len(scene.records):
            errors.append(f"{sent} records sent by pk_seq_done, expected {len(scene.records)}")
        if frames - {scene.slot}:
            errors.append(f"pk_ang_frame showed {sorted(frames)}, expected {scene.slot}")
        self.log.info(
            "%s: CFAR ran %d cycles for %d cells, %d records",
            scene.label,
            done_cycle - start_cycle,
            len(cells),
            len(records),
        )

        errors += compare_cells(scene, cells)
        errors += compare_records(scene, records)
        if errors:
            for line in errors[:20]:
                self.log.error("%s: %s", scene.label, line)
            raise AssertionError(f"{scene.label}: {len(errors)} mismatches, first: {errors[0]}")
        self.log.info("%s: %d cells and %d records match the model", scene.label, len(cells), len(records))


def compare_cells(scene, cells):
    """Return the differences between the cell stream and the model."""
    errors = []
    expected = scene.cells
    if len(cells) != len(expected):
        errors.append(f"{len(cells)} cells, expected {len(expected)}")
    names = ("k", "d", "value", "statistic", "detected", "last")
    for index, (seen, want) in enumerate(zip(cells, expected)):
        if seen != want:
            k, d = want[0], want[1]
            fields = ", ".join(f"{name} {seen[n]} not {want[n]}" for n, name in enumerate(names) if seen[n] != want[n])
            extra = ""
            if seen[3] != want[3] or seen[4] != want[4]:
                extra = (
                    f" (training cells {int(scene.result.training[k, d])}, range pass "
                    f"{bool(scene.result.range_pass[k, d])}, Doppler pass {bool(scene.result.doppler_pass[k, d])})"
                )
            errors.append(f"cell {index} at k {k}, d {d}: {fields}{extra}")
            if len(errors) >= 12:
                break
    return errors


def compare_records(scene, records):
    """Return the differences between the records and the model."""
    errors = []
    expected = scene.records
    if len(records) != len(expected):
        errors.append(f"{len(records)} records, expected {len(expected)}")
    for index, (seen, want) in enumerate(zip(records, expected)):
        if seen != want:
            errors.append(f"record {index}: seen {det.unpack_record(seen)}, expected {det.unpack_record(want)}")
            if len(errors) >= 12:
                break
    return errors


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_random_cell_average(dut):
    """Random map, cell averaging with both passes, small windows at the cube edges."""
    rng = np.random.default_rng(201)
    env = DetectEnv(dut, rng)
    await env.reset()
    profile = Profile(16, 16, 2, 1, 5, settings_of(CA, True, (4, 1, 1, 0x180), (3, 2, 1, 0x100)))
    scene = noise_scene(rng, "random CA", profile, 0, targets=[(0, 0, 9000), (15, 15, 7000), (7, 3, 5000)], zeros=3)
    await env.run(scene)


@cocotb.test()
async def test_point_targets_ordered_statistic(dut):
    """Point targets and plateaus in noise, ordered statistic, two TX slots."""
    rng = np.random.default_rng(202)
    env = DetectEnv(dut, rng)
    await env.reset()
    profile = Profile(32, 32, 2, 2, 100, settings_of(OS, True, (8, 2, 12, 0x300), (8, 2, 12, 0x300)))
    targets = [(3, 5, 12000), (17, 0, 9000), (31, 31, 6000), (16, 20, 20000), (20, 20, 15000)]
    scene = noise_scene(rng, "targets OS", profile, 1, targets=targets, plateaus=3)
    await env.run(scene, record_ready=0.5, input_rate=0.8)


@cocotb.test()
async def test_windows_wider_than_cube(dut):
    """TRAIN 32 and GUARD 8 on a 16 x 16 map in both modes: truncated range and repeated Doppler cells."""
    rng = np.random.default_rng(203)
    env = DetectEnv(dut, rng)
    await env.reset()
    for number, mode in enumerate((CA, OS)):
        profile = Profile(16, 16, 1, 3, 0, settings_of(mode, True, (32, 8, 40, 0x080), (32, 8, 56, 0x040)))
        targets = [(0, 8, 9000), (8, 0, 9000), (15, 15, 9000)]
        scene = noise_scene(rng, f"wide windows {'CA' if mode == CA else 'OS'}", profile, 2 - number, targets=targets)
        await env.run(scene, record_ready=0.7)


@cocotb.test()
async def test_guard_zero_range_only(dut):
    """GUARD 0, Doppler CFAR off, three lanes, and RANK above n near the edges."""
    rng = np.random.default_rng(204)
    env = DetectEnv(dut, rng)
    await env.reset()
    profile = Profile(48, 16, 3, 1, 12, settings_of(OS, False, (6, 0, 9, 0x0C0), (2, 0, 1, 0)))
    targets = [(0, 2, 8000), (1, 9, 8000), (46, 4, 8000), (47, 12, 8000)]
    scene = noise_scene(rng, "guard 0 OS", profile, 0, targets=targets, plateaus=2, zeros=2)
    await env.run(scene, input_rate=0.9)
    profile = Profile(48, 16, 3, 1, 12, settings_of(CA, False, (6, 0, 9, 0x0C0), (2, 0, 1, 0)))
    scene = noise_scene(rng, "guard 0 CA", profile, 1, targets=targets, plateaus=2, zeros=2)
    await env.run(scene, record_ready=0.6)


@cocotb.test()
async def test_long_doppler_back_to_back(dut):
    """Two frames in different slots without reset, L = 64 then 128."""
    rng = np.random.default_rng(205)
    env = DetectEnv(dut, rng)
    await env.reset()
    profile = Profile(16, 64, 1, 1, 200, settings_of(OS, True, (5, 1, 10, 0x100), (12, 3, 24, 0x100)))
    scene = noise_scene(rng, "L 64 OS", profile, 2, targets=[(8, 63, 6000), (9, 0, 6000)], plateaus=4)
    await env.run(scene)
    profile = Profile(32, 128, 1, 2, 0, settings_of(CA, True, (10, 4, 1, 0x140), (20, 6, 1, 0x140)))
    scene = noise_scene(rng, "L 128 CA", profile, 0, targets=[(31, 127, 6000), (0, 64, 6000)], plateaus=4)
    await env.run(scene, record_ready=0.8)


@cocotb.test()
async def test_list_overflow(dut):
    """5,120 isolated peaks: the table stops at 4,096 and the rest are counted."""
    rng = np.random.default_rng(206)
    env = DetectEnv(dut, rng)
    await env.reset()
    profile = Profile(80, 256, 1, 1, 3, settings_of(CA, False, (1, 0, 1, 0x100), (1, 0, 1, 0)))
    scene = grid_scene("list overflow", profile, 1)
    assert scene.result.overflow > 0 and len(scene.records) == det.MAX_DETECTIONS
    await env.run(scene)


@cocotb.test()
async def test_ordered_statistic_ties_and_edges(dut):
    """Ordered statistic with many equal values, RANK 1 and RANK at the cell count, windows shrinking at both edges."""
    rng = np.random.default_rng(208)
    env = DetectEnv(dut, rng)
    await env.reset()
    cases = [
        ("ties RANK 1 and 2 x TRAIN", 32, 16, (5, 1, 1, 0x040), (4, 2, 8, 0x040), (0, 400, 400, 400, 3000)),
        ("window over the cube", 16, 32, (32, 0, 63, 0x020), (3, 0, 1, 0x020), (200, 200, 900)),
        ("one value everywhere", 32, 16, (7, 3, 7, 0x000), (1, 8, 2, 0x000), (700,)),
        ("edges with guard 8", 48, 16, (9, 8, 18, 0x010), (6, 1, 12, 0x010), (0, 0, 50, 2500)),
        ("RANK 64 at TRAIN 32", 80, 64, (32, 1, 64, 0x020), (32, 1, 64, 0x020), (0, 300, 300, 900, 2000)),
    ]
    for number, (label, bins, loops, range_window, doppler_window, levels) in enumerate(cases):
        profile = Profile(bins, loops, 2, 1, 3, settings_of(OS, True, range_window, doppler_window))
        scene = level_scene(rng, label, profile, number % NUM_SLOTS, levels)
        await env.run(scene, record_ready=0.8)
