"""NCI, CFAR and peak grouping against the detection model"""

from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mrs_model import ddm as ddm_model
from mrs_model import detection as det
from unit_bench import load_package, reset_after_falling_edge

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 4
TAIL_CYCLES = 32

# Give up when nothing moves for this many cycles
WATCHDOG_CYCLES = 4000

# Cycles a cell of the next frame waits at the peak grouping before records are taken again
HOLD_CYCLES = 24

CA = det.MODE_CELL_AVERAGE
OS = det.MODE_ORDERED_STATISTIC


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
    "ddm_enable": 1,
    "ddm_log_bands": PKG["DdmLogBandsWidth"],
    "ddm_tx_count": PKG["DdmTxWidth"],
    "ddm_bands": PKG["DdmMaxTx"] * PKG["DdmBandWidth"],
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
    """Detection fields of one frame descriptor, a DDM frame with one TX slot."""

    bins: int
    loops: int
    rx_count: int
    tx_slots: int
    bin_start: int
    settings: det.CfarSettings
    ddm: ddm_model.DdmProfile = None

    @property
    def channels(self):
        return self.rx_count * self.tx_slots

    @property
    def folded_loops(self):
        """Doppler bins of the map, Ld = L / M in a DDM frame."""
        return self.loops >> self.ddm.log_bands if self.ddm else self.loops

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
            "ddm_enable": int(self.ddm is not None),
            "ddm_log_bands": self.ddm.log_bands if self.ddm else 0,
            "ddm_tx_count": self.ddm.tx_count if self.ddm else 0,
            "ddm_bands": ddm_bands_code(self.ddm) if self.ddm else 0,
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
    ddm=ddm_model.DdmProfile(log_bands=3, tx_count=3, bands=(0, 1, 3)),
)


def settings_of(mode, doppler_enable, range_window, doppler_window):
    return det.CfarSettings(
        mode=mode,
        doppler_enable=doppler_enable,
        range_window=det.Window(*range_window),
        doppler_window=det.Window(*doppler_window),
    )


def ddm_bands_code(ddm):
    """Pack the band table, b[t] in bits 4 t + 3 to 4 t."""
    low, high = ddm.bands_words()
    return low | high << 32


def ddm_expectation(profile, doppler_i, doppler_q):
    """Return the model's detection, records and cells (k, j, value, statistic, detected, last, rotation) of a DDM frame."""
    refusals = ddm_model.ddm_refusals(profile.ddm, profile.loops.bit_length() - 1, profile.bins,
                                      profile.settings.doppler_window.guard)
    assert not refusals, f"the DDM profile would be refused: {refusals}"
    value, rotation = ddm_model.fold_map(det.integrate(doppler_i, doppler_q), profile.ddm)
    result = ddm_model.detect_ddm(value, rotation, profile.settings, profile.ddm, profile.loops)
    records = det.records(result, profile.bin_start)
    cells = [(k, j, value, statistic, detected, last, rotation)
             for k, j, value, statistic, rotation, detected, last in det.ddm_cell_stream(result)]
    return result, records, cells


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
    # Set when no cell has a training cell, so the model's list must be empty
    empty_list: bool = False

    def __post_init__(self):
        if self.profile.ddm:
            self.result, self.records, self.cells = ddm_expectation(self.profile, self.doppler_i, self.doppler_q)
            return
        value = det.detection_map(self.doppler_i, self.doppler_q)
        self.result = det.detect(value, self.profile.settings)
        self.records = det.records(self.result, self.profile.bin_start)
        self.cells = [cell + (0,) for cell in det.cell_stream(self.result)]

    def pipeline_samples(self, pipeline):
        """Return the stream of one pipeline as (k, v, d) in issue order, the last block of 8 bins when K mod 16 is 8."""
        profile = self.profile
        order = []
        for block in range(-(-profile.bins // 16)):
            for v in range(profile.channels):
                for k in range(16 * block + pipeline, min(16 * block + 16, profile.bins), 2):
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


@dataclass
class FrameRun:
    """What the ports showed for one frame of a run."""

    scene: Scene
    cells: list = field(default_factory=list)
    records: list = field(default_factory=list)
    frames: set = field(default_factory=set)
    map_writes_start: int = 0
    map_writes: int = 0
    input_done_cycle: int = None
    start_cycle: int = None
    cfar_done_cycle: int = None
    done_cycle: int = None
    peak_result: tuple = None
    held: int = 0
    cell_cycles: list = field(default_factory=list)
    taken_after_hold: bool = False

    @property
    def cells_expected(self):
        return self.scene.profile.bins * self.scene.profile.folded_loops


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
        await reset_after_falling_edge(dut, CLOCK_PERIOD_PS, RESET_CYCLES)
        self.log.info("reset released")

    def idle_inputs(self):
        dut = self.dut
        dut.post_frame.value = 0
        dut.peak_frame.value = 0
        dut.cfar_start.value = 0
        dut.record_ready.value = 0
        for name in ("inject", "load_valid", "load_addr", "load_value", "load_rotation"):
            getattr(dut, f"map_{name}").value = 0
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

    async def run(self, scene: Scene, record_ready=1.0, input_rate=1.0, inject=False):
        """Feed one frame, start the CFAR and collect the cells and records."""
        runs = await self.run_frames([scene], record_ready, input_rate, inject=inject)
        return runs[0]

    async def load_map(self, scene: Scene):
        """Write the model's map of a frame, value and rotation, to the testbench map at k x Ld + d."""
        dut = self.dut
        result = scene.result
        bins, folded = result.value.shape
        dut.map_load_valid.value = 1
        for k in range(bins):
            for d in range(folded):
                dut.map_load_addr.value = k * folded + d
                dut.map_load_value.value = int(result.value[k, d])
                dut.map_load_rotation.value = result.cell_rotation(k, d)
                await RisingEdge(dut.clk)
        dut.map_load_valid.value = 0
        self.log.info("%s: %d map cells loaded into the testbench map", scene.label, bins * folded)

    async def run_frames(self, scenes, record_ready=1.0, input_rate=1.0, hold=0, inject=False):
        """Run frames one after the other and check each against the model.

        The next frame is fed once the peak grouping has taken the last cell of
        the one before. With hold set, records are refused from then on until
        the next frame's first cell has waited that many cycles at the peak
        grouping, which is still busy with the list of the frame before. With
        inject set, the CFAR reads the model's map from the testbench instead
        of the NCI map, and no Doppler sample is sent.
        """
        dut = self.dut
        rng = self.rng
        runs = [FrameRun(scene) for scene in scenes]
        max_train = self.counter("cfar_max_train")
        for scene in scenes:
            assert scene.cells, f"{scene.label}: expected cell list is empty"
            if scene.empty_list:
                assert not scene.records and not scene.result.training.any(), (
                    f"{scene.label}: the model has {len(scene.records)} records and "
                    f"{int(scene.result.training.max())} training cells at most, none expected")
            else:
                assert scene.records, f"{scene.label}: expected record list is empty"
            profile = scene.profile

            # Refuse a window wider than the build takes, the model has no such limit
            windows = [profile.settings.range_window]
            if profile.settings.doppler_enable:
                windows.append(profile.settings.doppler_window)
            for window in windows:
                assert window.train <= max_train, (
                    f"{scene.label}: TRAIN {window.train} on a build of MaxTrain {max_train}")
            self.log.info(
                "%s: K %d, L %d, %s, V %d, slot %d, mode %s, Doppler CFAR %s, %d peaks, %d records expected",
                scene.label,
                profile.bins,
                profile.loops,
                f"DDM M {profile.ddm.bands_count} b {profile.ddm.occupied}" if profile.ddm else "TDM",
                profile.channels,
                scene.slot,
                "OS" if profile.settings.mode == OS else "CA",
                "on" if profile.settings.doppler_enable else "off",
                len(scene.result.peaks),
                len(scene.records),
            )

        # give every frame its slot, the others keep the decoy
        self.profiles = [DECOY] * NUM_SLOTS
        for scene in scenes:
            assert self.profiles[scene.slot] in (DECOY, scene.profile), f"{scene.label}: slot {scene.slot} taken"
            self.profiles[scene.slot] = scene.profile
        self.write_slots()
        if inject:
            assert len(scenes) == 1, "a loaded map holds one frame"
            await self.load_map(scenes[0])
            dut.map_inject.value = 1
        ports = [
            {name: getattr(dut, f"route{p}_{name}") for name in ("valid", "ready", "i", "q", "channel", "index", "bin", "first", "last")}
            for p in (0, 1)
        ]

        cfar_done_start = self.counter("cfar_done_count")
        peak_done_start = self.counter("peak_done_count")
        errors = []
        feed = -1
        feed_cycle = 0
        streams = [[], []]
        position = [0, 0]
        shown = [False, False]
        cell_frame = 0
        cfar_frame = 0
        record_frame = 0
        held_record = None
        refused = False
        holding = False
        cycle = 0
        idle = 0
        ready_now = 1

        # The CFAR's Doppler pass reads at most K x (L + 2 x (GUARD + TRAIN)) cells and shows nothing
        # on the watched ports, so the stall limit covers it
        doppler_reads = 0
        for scene in scenes:
            window = scene.profile.settings.doppler_window
            doppler_reads = max(doppler_reads, scene.profile.bins * (scene.profile.folded_loops + 2 * (window.guard + window.train)))
        idle_limit = WATCHDOG_CYCLES + doppler_reads

        while True:
            # feed the next frame once the CFAR has read the map of the one before
            if feed + 1 < len(runs) and (feed < 0 or runs[feed].cfar_done_cycle is not None):
                feed += 1
                feed_cycle = cycle
                run = runs[feed]
                scene = run.scene
                dut.post_frame.value = scene.slot
                for pipeline in (0, 1):
                    getattr(dut, f"route{pipeline}_frame").value = scene.slot
                    getattr(dut, f"route{pipeline}_size").value = scene.profile.loops.bit_length() - 1
                streams = [[] if inject else scene.pipeline_samples(pipeline) for pipeline in (0, 1)]
                position = [0, 0]
                shown = [False, False]
                run.map_writes_start = self.counter("map_write_count")
                if feed:
                    runs[feed - 1].map_writes = run.map_writes_start - runs[feed - 1].map_writes_start
                self.log.info("%s: Doppler samples start at cycle %d", scene.label, cycle)
            run = runs[feed]
            scene = run.scene
            profile = scene.profile

            # keep the peak grouping on the frame whose list it sends until its pk_seq_done
            dut.peak_frame.value = runs[min(record_frame, len(runs) - 1)].scene.slot

            # present the next sample of each pipeline, a cycle after the frame is named
            for pipeline in (0, 1):
                order = streams[pipeline]
                port = ports[pipeline]
                if cycle > feed_cycle and position[pipeline] < len(order) and (shown[pipeline] or rng.random() < input_rate):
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
            map_writes = self.counter("map_write_count") - run.map_writes_start
            map_done = inject or map_writes >= run.cells_expected
            if run.start_cycle is None and map_done and run.input_done_cycle is not None:
                dut.cfar_start.value = 1
                run.start_cycle = cycle
                self.log.info("%s: map written (%d cells) by cycle %d, CFAR started", scene.label, map_writes, cycle)
            else:
                dut.cfar_start.value = 0
            ready_now = 0 if holding else int(rng.random() < record_ready)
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
            if run.input_done_cycle is None and position[0] == len(streams[0]) and position[1] == len(streams[1]):
                run.input_done_cycle = cycle
                self.log.info("%s: %d Doppler samples taken by cycle %d", scene.label, sum(position), cycle)

            # cells between the CFAR and the peak grouping, and cells the peak grouping refuses
            if int(dut.cell_valid.value) and cell_frame >= len(runs):
                errors.append(f"cell offered after the last cell of the last frame at cycle {cycle}")
            elif int(dut.cell_valid.value) and int(dut.cell_ready.value):
                taker = runs[cell_frame]
                taker.taken_after_hold |= refused
                taker.cell_cycles.append(cycle)
                taker.cells.append(
                    (
                        int(dut.cell_k.value),
                        int(dut.cell_d.value),
                        int(dut.cell_value.value),
                        int(dut.cell_statistic.value),
                        bool(int(dut.cell_detected.value)),
                        bool(int(dut.cell_last.value)),
                        int(dut.cell_rotation.value),
                    )
                )
                moved = True
                refused = False
                expected = taker.cells_expected
                if len(taker.cells) % max(expected // 4, 1) == 0:
                    self.log.info("%s: %d of %d cells at cycle %d", taker.scene.label, len(taker.cells), expected, cycle)
                if taker.cells[-1][5]:
                    cell_frame += 1
                    holding = hold > 0 and cell_frame < len(runs)
            elif int(dut.cell_valid.value):
                waiter = runs[cell_frame]
                if not refused:
                    self.log.info("%s: cell refused by the peak grouping at cycle %d", waiter.scene.label, cycle)
                waiter.held += 1
                refused = True
                if holding and waiter.held >= hold:
                    holding = False
                    self.log.info("%s: records taken again after %d held cycles", waiter.scene.label, waiter.held)
            else:
                refused = False

            # records, which must hold while not taken
            if int(dut.record_valid.value):
                word = dut.record_data.value.to_unsigned()
                if held_record is not None and word != held_record:
                    errors.append(f"record changed while held at cycle {cycle}")
                if ready_now:
                    if record_frame < len(runs):
                        runs[record_frame].records.append(word)
                        runs[record_frame].frames.add(int(dut.record_frame.value))
                    else:
                        errors.append(f"record sent after the last pk_seq_done at cycle {cycle}")
                    held_record = None
                    moved = True
                else:
                    held_record = word
            elif held_record is not None:
                errors.append(f"record valid dropped while held at cycle {cycle}")
                held_record = None

            # completion of the CFAR and of the peak grouping
            if int(dut.cfar_done.value):
                if cfar_frame < len(runs):
                    runs[cfar_frame].cfar_done_cycle = cycle
                else:
                    errors.append(f"cfar_seq_done after the last frame at cycle {cycle}")
                cfar_frame += 1
                moved = True
            if int(dut.peak_done.value):
                if record_frame < len(runs):
                    finished = runs[record_frame]
                    finished.done_cycle = cycle
                    finished.peak_result = (int(dut.peak_count.value), int(dut.peak_overflow.value), len(finished.records))
                    self.log.info("%s: pk_seq_done at cycle %d with %d records", finished.scene.label, cycle, len(finished.records))
                else:
                    errors.append(f"pk_seq_done after the last frame at cycle {cycle}")
                record_frame += 1
                moved = True
            if self.counter("map_write_count") - run.map_writes_start != map_writes:
                moved = True

            await RisingEdge(dut.clk)
            cycle += 1
            idle = 0 if moved else idle + 1
            if idle > idle_limit:
                raise AssertionError(
                    f"{scene.label}: watchdog, nothing moved for {idle_limit} cycles at cycle {cycle}: "
                    f"inputs {position} of {[len(s) for s in streams]}, map writes {map_writes}, "
                    f"started {run.start_cycle is not None}, cells {[len(r.cells) for r in runs]}, "
                    f"records {[len(r.records) for r in runs]}"
                )
            last = runs[-1]
            if last.done_cycle is not None and cycle - last.done_cycle > TAIL_CYCLES:
                break

        for pipeline in (0, 1):
            ports[pipeline]["valid"].value = 0
        dut.record_ready.value = 0
        dut.map_inject.value = 0
        runs[-1].map_writes = self.counter("map_write_count") - runs[-1].map_writes_start

        # completion counts
        cfar_done = self.counter("cfar_done_count") - cfar_done_start
        peak_done = self.counter("peak_done_count") - peak_done_start
        if cfar_done != len(runs) or peak_done != len(runs):
            errors.append(
                f"cfar_seq_done pulsed {cfar_done} times and pk_seq_done {peak_done} times, expected {len(runs)} each"
            )
        for run in runs:
            scene = run.scene
            problems = []
            if run.map_writes != run.cells_expected and not inject:
                problems.append(f"nci_seq_map_writes counted {run.map_writes}, expected K x Ld = {run.cells_expected}")
            count, overflow, sent = run.peak_result
            if count != len(scene.records):
                problems.append(f"pk_seq_count {count}, expected {len(scene.records)}")
            if overflow != scene.result.overflow:
                problems.append(f"pk_seq_overflow {overflow}, expected {scene.result.overflow}")
            if sent != len(scene.records):
                problems.append(f"{sent} records sent by pk_seq_done, expected {len(scene.records)}")
            if run.frames - {scene.slot}:
                problems.append(f"pk_ang_frame showed {sorted(run.frames)}, expected {scene.slot}")
            problems += compare_cells(scene, run.cells)
            problems += compare_records(scene, run.records)
            errors += [f"{scene.label}: {problem}" for problem in problems]
            self.log.info(
                "%s: CFAR ran %d cycles for %d cells, %d records, %d cycles of a cell held",
                scene.label,
                run.done_cycle - run.start_cycle,
                len(run.cells),
                len(run.records),
                run.held,
            )

        labels = ", ".join(scene.label for scene in scenes)
        if errors:
            for line in errors[:20]:
                self.log.error("%s", line)
            raise AssertionError(f"{labels}: {len(errors)} mismatches, first: {errors[0]}")
        for run in runs:
            self.log.info("%s: %d cells and %d records match the model", run.scene.label, len(run.cells), len(run.records))
        return runs


def compare_cells(scene, cells):
    """Return the differences between the cell stream and the model."""
    errors = []
    expected = scene.cells
    if len(cells) != len(expected):
        errors.append(f"{len(cells)} cells, expected {len(expected)}")
    names = ("k", "d", "value", "statistic", "detected", "last", "rotation")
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
    """TRAIN 32 and GUARD 8 on a 16 x 32 map in both modes: truncated range window, Doppler window cut to 7 a side."""
    rng = np.random.default_rng(203)
    env = DetectEnv(dut, rng)
    await env.reset()
    for number, mode in enumerate((CA, OS)):
        profile = Profile(16, 32, 1, 3, 0, settings_of(mode, True, (32, 8, 40, 0x080), (32, 8, 56, 0x040)))
        targets = [(0, 8, 9000), (8, 0, 9000), (15, 31, 9000)]
        scene = noise_scene(rng, f"wide windows {'CA' if mode == CA else 'OS'}", profile, 2 - number, targets=targets)
        await env.run(scene, record_ready=0.7)


def doppler_per_side(window, loops):
    """TD of the detection chapter, section CFAR."""
    return min(window.guard + window.train, (loops - 1) // 2) - window.guard


@cocotb.test()
async def test_doppler_window_cut(dut):
    """TRAIN 32 with the cyclic Doppler window cut at floor((L - 1) / 2): GUARD 6 and 0 at L = 16, GUARD 8 at L = 32."""
    rng = np.random.default_rng(211)
    env = DetectEnv(dut, rng)
    await env.reset()

    # A lenient range window lets the Doppler pass decide most detected bits
    range_window = (1, 0, 1, 0x000)
    windows = [(16, (32, 6, 64, 0x040)), (16, (32, 0, 64, 0x040)), (32, (32, 8, 64, 0x040)), (32, (32, 8, 7, 0x040))]
    runs = [(CA, loops, window) for loops, window in windows[:3]] + [(OS, loops, window) for loops, window in windows]
    for number, (mode, loops, doppler_window) in enumerate(runs):
        bins = loops
        profile = Profile(bins, loops, 2, 1, 9, settings_of(mode, True, range_window, doppler_window))
        targets = [(bins // 4, 3, 9000), (bins // 2, loops - 1, 7000), (3 * bins // 4, loops // 2, 5000)]
        name = f"{'CA' if mode == CA else 'OS'} L {loops} GUARD {doppler_window[1]} RANK {doppler_window[2]}"
        scene = noise_scene(rng, f"Doppler cut {name}", profile, number % NUM_SLOTS, targets=targets)

        # The stimulus must reach the cut window and find every target
        window = profile.settings.doppler_window
        per_side = doppler_per_side(window, loops)
        _, _, count = det.doppler_pass(scene.result.value, window, mode)
        assert 1 <= per_side < window.train and (count == 2 * per_side).all(), f"{scene.label}: n {set(count.flat)}"
        missed = [(k, d) for k, d, _ in targets if not scene.result.detected[k, d]]
        assert not missed, f"{scene.label}: the model misses the targets at {missed}"
        dut._log.info("%s: %d training cells of each Doppler window, %d of %d cells detected", scene.label,
                      2 * per_side, int(scene.result.detected.sum()), bins * loops)
        await env.run(scene, record_ready=0.8)


@cocotb.test()
async def test_half_block_maps(dut):
    """Maps of K = 8 (an 8-point range frame) and K = 24, whose last block of Doppler transforms holds 8 bins."""
    rng = np.random.default_rng(211)
    env = DetectEnv(dut, rng)
    await env.reset()
    for number, (mode, range_window) in enumerate(((CA, (32, 2, 40, 0x080)), (OS, (3, 0, 4, 0x080)))):
        profile = Profile(8, 16, 2, 1, 0, settings_of(mode, True, range_window, (4, 1, 5, 0x080)))
        targets = [(0, 3, 9000), (7, 12, 9000), (4, 0, 8000)]
        scene = noise_scene(rng, f"K 8 {'CA' if mode == CA else 'OS'}", profile, number, targets=targets)
        await env.run(scene, record_ready=0.8)
    profile = Profile(24, 32, 1, 2, 40, settings_of(OS, True, (6, 2, 8, 0x0C0), (5, 1, 6, 0x0C0)))
    targets = [(16, 5, 9000), (23, 31, 8000), (15, 20, 9000)]
    scene = noise_scene(rng, "K 24 OS", profile, 2, targets=targets, plateaus=2)
    await env.run(scene, input_rate=0.9)


# RANK of each range GUARD 1 to 8 in the K = 8 tests, at most 2 x TRAIN
SHORT_COLUMN_RANKS = (54, 1, 64, 3, 20, 40, 7, 64)


def short_column_cases(train):
    """Return (mode, Doppler enable, range window) of every GUARD 1 to 8 in both modes, Doppler pass on and off."""
    cases = []
    for guard in range(1, 9):
        rank = min(SHORT_COLUMN_RANKS[guard - 1], 2 * train)
        for mode in (OS, CA):
            for doppler_enable in (True, False):
                cases.append((mode, doppler_enable, (train, guard, rank, 0x080)))
    return cases


async def run_short_columns(env, rng, label, cases, loops, doppler_window, make_scene, ddm=None, inject=False):
    """Run one K = 8 frame a case. GUARD 7 and 8 leave no range training cell in 8 bins, so no record."""
    for number, (mode, doppler_enable, range_window) in enumerate(cases):
        train, guard, rank, _ = range_window
        settings = settings_of(mode, doppler_enable, range_window, doppler_window)
        profile = Profile(8, loops, 2, 1, 8 * number, settings, ddm=ddm)
        name = (f"{label} {'OS' if mode == OS else 'CA'} TRAIN {train} GUARD {guard} RANK {rank} "
                f"Doppler {'on' if doppler_enable else 'off'}")
        targets = [(0, 3, 9000), (4, loops // 2 + 1, 8000), (7, loops - 2, 9000)]
        scene = make_scene(rng, name, profile, number % NUM_SLOTS, targets)
        scene.empty_list = guard >= 7
        span = 2 * (guard + train)
        env.log.info("%s: outer training cells %d map cells apart, %.1f columns of K = 8", name, span, span / 8)
        await env.run(scene, record_ready=0.8, inject=inject)


def short_column_noise(rng, label, profile, slot, targets):
    return noise_scene(rng, label, profile, slot, targets=targets)


@cocotb.test()
async def test_range_window_over_short_columns(dut):
    """K = 8 with range TRAIN 32 and GUARD 1 to 8, so the range window reaches over more than 8 Doppler columns."""
    rng = np.random.default_rng(212)
    env = DetectEnv(dut, rng)
    await env.reset()

    # N = 64 at BIN_START 56, noise only, ordered statistic with RANK 54 and no Doppler pass
    profile = Profile(8, 16, 2, 1, 56, settings_of(OS, False, (32, 1, 54, 0x000), (4, 1, 5, 0x080)))
    await env.run(noise_scene(rng, "N 64 noise OS GUARD 1 RANK 54", profile, 0))

    # Every GUARD in both modes, GUARD + TRAIN 33 to 40
    await run_short_columns(env, rng, "K 8 L 16", short_column_cases(32), 16, (4, 1, 5, 0x080), short_column_noise)


@cocotb.test()
async def test_range_window_over_short_columns_train_16(dut):
    """K = 8 with range TRAIN 16 and GUARD 1 to 8, the longest range window of a build of MaxTrain 16, TDM and DDM."""
    rng = np.random.default_rng(213)
    env = DetectEnv(dut, rng)
    await env.reset()
    cases = short_column_cases(16)
    await run_short_columns(env, rng, "K 8 L 16", cases, 16, (4, 1, 5, 0x080), short_column_noise)
    ddm = ddm_model.DdmProfile(log_bands=2, tx_count=3, bands=(0, 1, 2))
    await run_short_columns(env, rng, "K 8 DDM Ld 8", cases, 32, (4, 1, 5, 0x080), short_column_noise, ddm=ddm)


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
        ("one value everywhere", 32, 16, (7, 3, 7, 0x000), (1, 6, 2, 0x000), (700,)),
        ("edges with guard 8", 48, 16, (9, 8, 18, 0x010), (6, 1, 12, 0x010), (0, 0, 50, 2500)),
        ("RANK 64 at TRAIN 32", 80, 64, (32, 1, 64, 0x020), (32, 1, 64, 0x020), (0, 300, 300, 900, 2000)),
    ]
    for number, (label, bins, loops, range_window, doppler_window, levels) in enumerate(cases):
        profile = Profile(bins, loops, 2, 1, 3, settings_of(OS, True, range_window, doppler_window))
        scene = level_scene(rng, label, profile, number % NUM_SLOTS, levels)
        await env.run(scene, record_ready=0.8)


@cocotb.test()
async def test_peak_holds_cfar(dut):
    """The next frame's CFAR cells wait while the peak grouping still sends the list of the frame before."""
    rng = np.random.default_rng(209)
    env = DetectEnv(dut, rng)
    await env.reset()
    first = Profile(32, 16, 2, 1, 40, settings_of(CA, True, (4, 1, 1, 0x100), (3, 1, 1, 0x100)))
    second = Profile(16, 32, 1, 2, 7, settings_of(OS, True, (6, 2, 8, 0x0C0), (5, 1, 6, 0x0C0)))
    third = Profile(16, 16, 3, 1, 0, settings_of(CA, False, (8, 0, 1, 0x140), (2, 0, 1, 0)))
    scenes = [
        noise_scene(rng, "held after CA", first, 0, targets=[(5, 3, 9000), (30, 12, 7000)], plateaus=2),
        noise_scene(rng, "held OS", second, 1, targets=[(8, 31, 8000)], plateaus=2, zeros=2),
        noise_scene(rng, "held range only", third, 2, targets=[(0, 0, 9000), (15, 8, 7000)]),
    ]
    runs = await env.run_frames(scenes, record_ready=0.7, hold=HOLD_CYCLES)

    # Every later frame's first cell was refused, then taken
    for run in runs[1:]:
        assert run.held >= HOLD_CYCLES and run.taken_after_hold, (
            f"{run.scene.label}: {run.held} cycles of a cell held, taken after the hold {run.taken_after_hold}"
        )
        dut._log.info("%s: first cell held %d cycles by the peak grouping, then taken", run.scene.label, run.held)


@cocotb.test()
async def test_one_cell_per_cycle(dut):
    """Both modes at TRAIN 32 and GUARD 8 read one map cell per cycle in the Doppler and the range scan."""
    rng = np.random.default_rng(210)
    env = DetectEnv(dut, rng)
    await env.reset()
    window = (32, 8, 40, 0x100)
    errors = []
    for mode in (OS, CA):
        name = "OS" if mode == OS else "CA"
        scans = []
        for number, (bins, loops) in enumerate(((32, 32), (64, 128))):
            profile = Profile(bins, loops, 1, 1, 0, settings_of(mode, True, window, window))
            targets = [(bins // 3, loops // 4, 9000), (2 * bins // 3, 3 * loops // 4, 9000)]
            scene = noise_scene(rng, f"{name} rate K {bins} L {loops}", profile, number, targets=targets)
            run = await env.run(scene)

            # Count the cycles of the range scan in which the CFAR offered no cell
            span = run.cell_cycles[-1] - run.cell_cycles[0] + 1
            gaps = span - len(run.cell_cycles) - run.held
            doppler_window = profile.settings.doppler_window
            doppler_reads = bins * (loops + 2 * (doppler_window.guard + doppler_per_side(doppler_window, loops)))
            to_first = run.cell_cycles[0] - run.start_cycle
            dut._log.info("%s: Doppler scan of %d reads and latency %d cycles to the first cell, range scan of %d "
                          "cells in %d cycles (%d held by the peak grouping, %d without a cell), CFAR pass %d cycles "
                          "against 2 x K x (L + TD + GUARD) = %d", scene.label, doppler_reads, to_first,
                          len(run.cell_cycles), span, run.held, gaps, run.cfar_done_cycle - run.start_cycle,
                          2 * bins * (loops + doppler_per_side(doppler_window, loops) + doppler_window.guard))
            if gaps:
                errors.append(f"{scene.label}: {gaps} cycles of the range scan without a cell")
            scans.append((doppler_reads, to_first))

        # Compare the two Doppler scans, whose fixed latency cancels
        (small_reads, small_first), (large_reads, large_first) = scans
        if large_first - small_first != large_reads - small_reads:
            errors.append(f"{name}: first cell {large_first - small_first} cycles later for "
                          f"{large_reads - small_reads} more Doppler-scan reads")
    assert not errors, f"{len(errors)} rate errors, first: {errors[0]}"
