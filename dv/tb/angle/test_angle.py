"""Angle unit against the angle pass model"""

import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from mrs_model import angle as ang
from mrs_model import ddm, fft, reorder
from unit_bench import load_package, reset_after_falling_edge

CLOCK_PERIOD_PS = 2500
CYCLES_PER_US = 400
RESET_CYCLES = 4
TAIL_CYCLES = 64

# Give up when nothing moves for this many cycles
WATCHDOG_CYCLES = 12000

# Largest azimuth transform of the build, the mrs_angle default unless make builds a reduced one
LOG_MAX_AZIMUTH = int(os.environ.get("ANGLE_LOG_MAX_AZIMUTH", "8"))


PKG = load_package()
NUM_SLOTS = PKG["NumFrameSlots"]
FFT_LATENCY = PKG["FftLatency"]
SAMPLE_MASK = (1 << PKG["SampleWidth"]) - 1

# Packed struct layouts, first field at the top as in mrs_pkg
DESC_FIELDS = [
    ("job", 2),
    ("frame", PKG["FrameIdWidth"]),
    ("channel", PKG["ChannelWidth"]),
    ("index", PKG["IndexWidth"]),
    ("aux", PKG["AuxWidth"]),
    ("fft_shift", PKG["FftShiftWidth"]),
    ("out_shift", PKG["OutShiftWidth"]),
    ("bin_start", PKG["BinWidth"]),
    ("bin_count", PKG["BinCountWidth"]),
]
TAG_FIELDS = [
    ("job", 2),
    ("frame", PKG["FrameIdWidth"]),
    ("channel", PKG["ChannelWidth"]),
    ("index", PKG["IndexWidth"]),
    ("aux", PKG["AuxWidth"]),
    ("bin", PKG["BinWidth"]),
    ("size", PKG["SizeCodeWidth"]),
    ("shift_total", PKG["ShiftTotalWidth"]),
    ("overflow", 1),
    ("ecc_error", 1),
    ("first", 1),
    ("last", 1),
]


def unpack(word: int, fields) -> dict:
    """Split a packed struct into its fields."""
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack(values: dict, fields) -> int:
    """Join fields into a packed struct."""
    word = 0
    for name, width in fields:
        word = word << width | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def schedule_code(schedule) -> int:
    """Pack a schedule, S0 in the low bits."""
    code = 0
    for stage, shift in enumerate(schedule):
        code |= shift << (2 * stage)
    return code


# ---------------------------------------------------------------------------
# Scenes


@dataclass
class Scene:
    """One angle pass: profile, banks, cube and detection table."""

    label: str
    setup: ang.AngleSetup
    records: list
    doppler_i: np.ndarray
    doppler_q: np.ndarray
    slot: int = 1
    calibration_bank: int = 2
    array_map_bank: int = 1
    error_cells: set = field(default_factory=set)

    @property
    def channels(self):
        return self.setup.channels

    @property
    def ddm_enabled(self):
        return self.setup.ddm_enabled

    def gathered(self, record):
        """Return (i, q, error) per channel of a record, read where the model places each channel.

        Error cells are (kept bin, cube Doppler bin, cube channel) of the beats with a failed read.
        """
        setup = self.setup
        kept = (record & 0xFFFF) - setup.bin_start
        bins = setup.channel_bins(record >> 16 & 0xFFFF)
        values = []
        for v in range(self.channels):
            rank = v % setup.cube_channels
            values.append((int(self.doppler_i[kept, rank, bins[v]]), int(self.doppler_q[kept, rank, bins[v]]),
                           (kept, bins[v], rank) in self.error_cells))
        return values

    def gather_starts(self):
        """Return the model's gather start addresses of every record in table order."""
        return [start for record in self.records for start in self.setup.gather(record).starts]

    def expected(self):
        """Return the model's detection of every record."""
        return [self.setup.detection(record, self.gathered(record), index) for index, record in enumerate(self.records)]


def random_calibration(rng, channels=ang.MAX_CHANNELS):
    """Calibration words near unit gain with a random phase."""
    words = []
    for _ in range(channels):
        angle = rng.uniform(0, 2 * np.pi)
        gain = rng.uniform(0.7, 1.3) * (1 << ang.CALIBRATION_FRAC_BITS)
        words.append(ang.calibration_word(int(round(gain * np.cos(angle))), int(round(gain * np.sin(angle)))))
    return words


def make_scene(
    rng,
    label,
    *,
    lanes,
    tx_slots,
    log_loops,
    bins,
    log_azimuth,
    log_elevation,
    array_map,
    detections,
    bin_start=3,
    azimuth_schedule=(0, 0, 0, 0, 0, 0, 0),
    azimuth_out_shift=3,
    elevation_schedule=(0, 0, 0, 0, 0, 0, 0),
    elevation_out_shift=2,
    amplitude=3000,
    slot=1,
    error_cells=(),
    tones=True,
    step=None,
    ddm_profile=None,
):
    """Build a scene with a random cube and a random detection table.

    With ``ddm_profile`` the scene is a DDM frame: ``tx_slots`` must be its T,
    the cube holds R = ``lanes`` channels and each record carries a resolved
    Doppler bin with its rotation.
    """
    loops = 1 << log_loops
    setup = ang.AngleSetup(
        lanes=lanes,
        tx_slots=tx_slots,
        log_loops=log_loops,
        bin_start=bin_start,
        bin_count=bins,
        azimuth_log_size=log_azimuth,
        elevation_log_size=log_elevation,
        phase_step=ang.phase_step(tx_slots, loops) if step is None else step,
        calibration=random_calibration(rng),
        array_map=list(array_map),
        azimuth_schedule=tuple(azimuth_schedule),
        azimuth_out_shift=azimuth_out_shift,
        elevation_schedule=tuple(elevation_schedule),
        elevation_out_shift=elevation_out_shift,
        doppler_cube_base=0x3_2000_0000 + 0x5000,
        frame=slot,
        ddm=ddm_profile,
    )
    channels = setup.cube_channels

    # noise plus a plane wave per cell, so most cells have clear peaks
    shape = (bins, channels, loops)
    doppler_i = rng.normal(0, amplitude / 8, shape)
    doppler_q = rng.normal(0, amplitude / 8, shape)
    if tones:
        phase = rng.uniform(0, 2 * np.pi, (bins, 1, loops)) * np.arange(channels).reshape(1, channels, 1)
        doppler_i += amplitude * np.cos(phase)
        doppler_q += amplitude * np.sin(phase)
    doppler_i = np.clip(np.round(doppler_i), -32768, 32767).astype(np.int64)
    doppler_q = np.clip(np.round(doppler_q), -32768, 32767).astype(np.int64)

    # detection table records, range and Doppler anywhere in the cube
    records = []
    for _ in range(detections):
        k = int(rng.integers(0, bins))
        if setup.ddm_enabled:
            folded_bin = int(rng.integers(0, ddm_profile.folded_bins(loops)))
            rotation = int(rng.integers(0, ddm_profile.bands_count))
        else:
            d = int(rng.integers(0, loops))
        value = int(rng.integers(0, 1 << 16))
        statistic = int(rng.integers(0, 1 << 16))
        if setup.ddm_enabled:
            records.append(ddm_record(setup, bin_start + k, folded_bin, rotation, value, statistic))
        else:
            records.append(make_record(bin_start + k, d, value, statistic))
    return Scene(
        label=label,
        setup=setup,
        records=records,
        doppler_i=doppler_i,
        doppler_q=doppler_q,
        slot=slot,
        error_cells=set(error_cells),
    )


def make_record(range_bin, doppler, value=0x1234, statistic=0x0567, rotation=0):
    """Return a detection table record."""
    return (rotation << ang.RECORD_ROTATION_SHIFT | statistic << 48 | value << 32 | doppler << 16
            | range_bin)


def ddm_record(setup, range_bin, folded_bin, rotation, value=0x1234, statistic=0x0567):
    """Return the record of a DDM peak at folded bin j with rotation s*, its Doppler field the model's r."""
    resolved = setup.ddm.resolved_bin(folded_bin, rotation, setup.loops)
    return make_record(range_bin, resolved, value, statistic, rotation)


def grid_map(channels, rows, columns, *, disabled=(), beyond=(), extra_rows=(), duplicates=()):
    """Array map that fills rows x columns in channel order, with special entries.

    ``disabled`` channels are off, ``beyond`` channels get a position at or above
    the azimuth size, ``extra_rows`` are (channel, row) pairs moved to a row of
    their own, and ``duplicates`` are (channel, other) pairs where channel takes
    the position of other.
    """
    words = [0] * ang.MAX_CHANNELS
    positions = {}
    for v in range(channels):
        row = rows[(v // columns) % len(rows)]
        positions[v] = (row, v % columns)
    for v, row in extra_rows:
        positions[v] = (row, positions[v][1])
    for v, other in duplicates:
        positions[v] = positions[other]
    for v, (row, position) in positions.items():
        if v in disabled:
            continue
        if v in beyond:
            position = 200 + v % 50
        words[v] = ang.array_map_word(True, position, row)
    return words


# ---------------------------------------------------------------------------
# Environment


@dataclass
class Options:
    """Traffic of one run."""

    gather_latency: int = 400
    gather_jitter: int = 0
    gather_ready: float = 1.0
    record_rate: float = 1.0
    cw_ready: float = 1.0
    seq_ready: float = 1.0
    pipeline_latency: int = FFT_LATENCY
    route_gap: float = 0.0
    route_gap_inside: float = 0.0
    start_cycle: int = 2
    abort_after_out: int = -1
    measure: bool = False


class AngleEnv:
    """Clock, reset, banks and the per-cycle loop of mrs_angle_tb."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.log = dut._log
        self.rng = rng
        self.calibration_banks = [[0] * ang.MAX_CHANNELS for _ in range(4)]
        self.array_map_banks = [[0] * ang.MAX_CHANNELS for _ in range(4)]

    async def reset(self):
        dut = self.dut
        self.idle_inputs()
        await reset_after_falling_edge(dut, CLOCK_PERIOD_PS, RESET_CYCLES)
        built = int(dut.log_max_azimuth.value)
        assert built == LOG_MAX_AZIMUTH, f"build of {1 << built}-point azimuth, the test expects {1 << LOG_MAX_AZIMUTH}"
        self.log.info("reset released")

    def idle_inputs(self):
        dut = self.dut
        for name in (
            "seq_ang_start", "seq_ang_frame", "seq_ang_abort", "pk_ang_valid", "pk_ang_record", "pk_ang_frame",
            "pk_seq_done", "ang_cw_ready", "gather_ready", "beat_valid", "beat_i", "beat_q", "beat_error",
            "beat_last", "beat_tag", "seq_ready", "route_valid", "route0_i", "route0_q", "route1_i", "route1_q",
            "route0_tag", "route1_tag", "table_calibration", "table_array_map", "frame_post_enable",
            "frame_angle_enable", "frame_ddm_enable", "prof_ddm_log_bands", "prof_ddm_tx_count", "prof_ddm_bands",
        ):
            getattr(dut, name).value = 0

    def load_profile(self, scene: Scene, angle_slots, ddm_slots=None):
        """Write the scene's profile, banks and the slot enables.

        ``ddm_slots`` are the slots whose descriptor has DDM enabled, by default
        the scene's own slot when it is a DDM scene. The DDM fields of every slot
        are the last DDM scene's.
        """
        dut = self.dut
        setup = scene.setup
        if ddm_slots is None:
            ddm_slots = [scene.slot] if scene.ddm_enabled else []
        self.calibration_banks[scene.calibration_bank] = list(setup.calibration)
        self.array_map_banks[scene.array_map_bank] = list(setup.array_map)
        dut.frame_post_enable.value = (1 << NUM_SLOTS) - 1
        dut.frame_angle_enable.value = sum(1 << slot for slot in angle_slots)
        dut.frame_ddm_enable.value = sum(1 << slot for slot in ddm_slots)
        if scene.ddm_enabled:
            profile = setup.ddm
            dut.prof_ddm_log_bands.value = profile.log_bands
            dut.prof_ddm_tx_count.value = profile.tx_count
            dut.prof_ddm_bands.value = sum(band << (4 * t) for t, band in enumerate(profile.bands))
        dut.prof_log_loops.value = setup.log_loops
        dut.prof_rx_count.value = setup.lanes
        dut.prof_tx_slots.value = setup.tx_slots
        dut.prof_channels.value = setup.cube_channels
        dut.prof_bin_start.value = setup.bin_start
        dut.prof_bin_count.value = setup.bin_count
        dut.prof_cube_base.value = setup.doppler_cube_base >> 12
        dut.prof_phase_step.value = setup.phase_step
        dut.prof_log_azimuth.value = setup.azimuth_log_size
        dut.prof_log_elevation.value = setup.elevation_log_size
        dut.prof_azimuth_schedule.value = schedule_code(setup.azimuth_schedule)
        dut.prof_elevation_schedule.value = schedule_code(setup.elevation_schedule)
        dut.prof_azimuth_out_shift.value = setup.azimuth_out_shift
        dut.prof_elevation_out_shift.value = setup.elevation_out_shift
        dut.prof_calibration_bank.value = scene.calibration_bank
        dut.prof_array_map_bank.value = scene.array_map_bank

    async def run(self, scene: Scene, options: Options = Options(), angle=True, ddm_slots=None):
        """Run one pass (or pass one list through) and check every record."""
        dut = self.dut
        rng = self.rng
        setup = scene.setup
        expected = scene.expected() if angle else None
        starts = scene.gather_starts() if angle else []
        count = len(scene.records)
        beats = setup.cube_channels
        self.log.info(
            "%s: %s, V %d (R %d, T %d), L %d, A %d, E %d, rows %s, %d detections, gather latency %d, angle %s",
            scene.label,
            f"DDM M {setup.ddm.bands_count} bands {setup.ddm.bands[:setup.ddm.tx_count]}" if scene.ddm_enabled
            else "TDM", setup.channels, setup.lanes, setup.tx_slots, setup.loops, setup.azimuth_size,
            setup.elevation_size, setup.rows, count, options.gather_latency, "on" if angle else "off",
        )
        if angle:
            assert setup.azimuth_log_size <= LOG_MAX_AZIMUTH, (
                f"{scene.label}: {setup.azimuth_size}-point azimuth on a build of {1 << LOG_MAX_AZIMUTH} points")
        self.load_profile(scene, [scene.slot] if angle else [], ddm_slots)

        # expected transform inputs by (index, job, channel)
        transforms = {}
        if angle:
            for detection in expected:
                for xform in detection.transforms:
                    transforms[(detection.index, xform.desc.job, xform.desc.channel)] = xform

        errors = []
        outputs = []
        out_cycles = []
        cycle = 0
        idle = 0
        record_next = 0
        record_shown = False
        list_done_cycle = None
        start_cycle = options.start_cycle if angle else None
        done_cycle = None
        first_take_cycle = None
        abort_cycle = None
        table_pipe = deque([None, None])
        table_reads = {0: [], 1: []}
        gathers = deque()
        gather_free = 0
        beat_queue = deque()
        gather_count = 0
        gathers_after_abort = 0
        lanes_in = [[] for _ in range(2)]
        lanes_out = [deque() for _ in range(2)]
        lane_free = [0, 0]
        lane_samples = [0, 0]
        transform_count = 0
        seen_transforms = set()
        starts_after_abort = 0
        records_after_abort = 0
        held_record = None
        last_progress = 0

        while True:
            moved = False

            # pass start and the list end
            dut.seq_ang_start.value = int(cycle == start_cycle)
            dut.seq_ang_frame.value = scene.slot
            dut.pk_seq_done.value = int(list_done_cycle is not None and cycle == list_done_cycle)
            dut.seq_ang_abort.value = int(abort_cycle is not None and cycle >= abort_cycle)

            # detection table
            if record_next < count and (record_shown or rng.random() < options.record_rate):
                dut.pk_ang_valid.value = 1
                dut.pk_ang_record.value = scene.records[record_next]
                dut.pk_ang_frame.value = scene.slot
                record_shown = True
            else:
                dut.pk_ang_valid.value = 0

            # table read port, the named table's entry two cycles after the request
            request = table_pipe.popleft()
            if request is not None:
                table_map, bank, channel = request
                if table_map:
                    dut.table_array_map.value = self.array_map_banks[bank][channel]
                else:
                    dut.table_calibration.value = self.calibration_banks[bank][channel]

            # gathered beats, one per cycle in request order
            if not beat_queue and gathers and gathers[0][0] <= cycle:
                beat_queue.extend(gathers.popleft()[1])
            if beat_queue:
                i_value, q_value, error, last, tag = beat_queue.popleft()
                dut.beat_valid.value = 1
                dut.beat_i.value = i_value & SAMPLE_MASK
                dut.beat_q.value = q_value & SAMPLE_MASK
                dut.beat_error.value = int(error)
                dut.beat_last.value = int(last)
                dut.beat_tag.value = tag
                moved = True
            else:
                dut.beat_valid.value = 0

            # pipeline outputs
            route_valid = 0
            for lane in (0, 1):
                queue = lanes_out[lane]
                if queue and queue[0][0] <= cycle:
                    _, sample = queue.popleft()
                    getattr(dut, f"route{lane}_i").value = sample.i & SAMPLE_MASK
                    getattr(dut, f"route{lane}_q").value = sample.q & SAMPLE_MASK
                    getattr(dut, f"route{lane}_tag").value = pack(sample.__dict__, TAG_FIELDS)
                    route_valid |= 1 << lane
                    moved = True
            dut.route_valid.value = route_valid

            gather_ready = int(rng.random() < options.gather_ready)
            dut.gather_ready.value = gather_ready
            seq_ready = sum(int(rng.random() < options.seq_ready) << lane for lane in (0, 1))
            dut.seq_ready.value = seq_ready
            cw_ready = int(rng.random() < options.cw_ready)
            dut.ang_cw_ready.value = cw_ready

            await ReadOnly()

            # records taken from the table
            if record_shown and int(dut.pk_ang_ready.value):
                if angle and cycle <= start_cycle:
                    errors.append(f"record {record_next} taken at cycle {cycle}, before the pass start")
                record_shown = False
                record_next += 1
                moved = True
                if first_take_cycle is None:
                    first_take_cycle = cycle
                if record_next == count:
                    list_done_cycle = cycle + 3
            if count == 0 and list_done_cycle is None and cycle > (start_cycle or 0) + 20:
                list_done_cycle = cycle + 1

            # table reads, calibration with map 0 and the array map with map 1
            if int(dut.table_valid.value):
                table_map = int(dut.table_map.value)
                bank = int(dut.table_bank.value)
                channel = int(dut.table_channel.value)
                table_pipe.append((table_map, bank, channel))
                table_reads[table_map].append((cycle, bank, channel))
                wanted = scene.array_map_bank if table_map else scene.calibration_bank
                if bank != wanted:
                    errors.append(f"{'array-map' if table_map else 'calibration'} read of bank {bank} at cycle "
                                  f"{cycle}, the frame names bank {wanted}")
            else:
                table_pipe.append(None)

            # gather requests
            if int(dut.gather_valid.value) and gather_ready:
                moved = True
                gather_count += 1
                if abort_cycle is not None and cycle > abort_cycle + 1:
                    gathers_after_abort += 1
                address = dut.gather_addr.value.to_unsigned()
                gather_beats = int(dut.gather_beats.value)
                lane = int(dut.gather_lane.value)
                frame = int(dut.gather_frame.value)
                tag = int(dut.gather_tag.value)
                if gather_beats != beats or frame != scene.slot:
                    errors.append(f"gather at cycle {cycle}: {gather_beats} beats of frame {frame}")
                if abort_cycle is None:
                    if gather_count > len(starts):
                        errors.append(f"gather {gather_count - 1} at {address:#x} beyond the model's "
                                      f"{len(starts)} gathers")
                    elif address != starts[gather_count - 1]:
                        errors.append(f"gather {gather_count - 1} at {address:#x}, the model gives "
                                      f"{starts[gather_count - 1]:#x}")
                row_bytes = beats * ang.BEAT_BYTES
                offset = address - setup.doppler_cube_base
                if offset < 0 or offset % row_bytes:
                    errors.append(f"gather address {address:#x} is not on a cube row")
                    offset = 0
                row = offset // row_bytes
                kept = row // (setup.loops // 8)
                d = (row % (setup.loops // 8)) * 8 + lane
                if kept >= setup.bin_count:
                    errors.append(f"gather address {address:#x} beyond the cube")
                    kept = 0
                data = []
                for rank in range(beats):
                    error = (kept, d, rank) in scene.error_cells
                    if error:
                        i_value, q_value = int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))
                    else:
                        i_value = int(scene.doppler_i[kept, rank, d])
                        q_value = int(scene.doppler_q[kept, rank, d])
                    data.append((i_value, q_value, error, rank == beats - 1, tag))
                delay = options.gather_latency - int(rng.integers(0, options.gather_jitter + 1))
                start = max(cycle + max(delay, 2), gather_free)
                gather_free = start + beats
                gathers.append((start, data))

            # transform inputs
            for lane in (0, 1):
                if not (int(dut.seq_valid.value) >> lane & 1 and seq_ready >> lane & 1):
                    continue
                moved = True
                lane_samples[lane] += 1
                sample_i = getattr(dut, f"seq{lane}_i").value.to_signed()
                sample_q = getattr(dut, f"seq{lane}_q").value.to_signed()
                first = int(dut.seq_first.value) >> lane & 1
                last = int(dut.seq_last.value) >> lane & 1
                desc = unpack(getattr(dut, f"seq{lane}_desc").value.to_unsigned(), DESC_FIELDS)
                if first:
                    if lanes_in[lane]:
                        errors.append(f"pipeline {lane}: first sample inside a transform at cycle {cycle}")
                    lanes_in[lane] = []
                    if abort_cycle is not None and cycle > abort_cycle + 1:
                        starts_after_abort += 1
                lanes_in[lane].append((sample_i, sample_q, desc))
                if last:
                    transform_count += 1
                    errors += self.finish_transform(scene, lane, lanes_in[lane], transforms, seen_transforms,
                                                    lanes_out, lane_free, cycle, options, abort_cycle)
                    lanes_in[lane] = []

            # route ready must be 1
            if int(dut.route_ready.value) != 3:
                errors.append(f"route ready {int(dut.route_ready.value)} at cycle {cycle}")

            # records to the cube writer, which must hold while not taken
            if int(dut.ang_cw_valid.value):
                word = dut.ang_cw_record.value.to_unsigned()
                if held_record is not None and word != held_record:
                    errors.append(f"record changed while held at cycle {cycle}")
                if cw_ready:
                    outputs.append((word, int(dut.ang_cw_frame.value)))
                    out_cycles.append(cycle)
                    held_record = None
                    moved = True
                    if abort_cycle is not None and cycle > abort_cycle + 1:
                        records_after_abort += 1
                    if options.abort_after_out >= 0 and len(outputs) == options.abort_after_out and \
                            abort_cycle is None:
                        abort_cycle = cycle + 1
                        self.log.info("%s: abort at cycle %d after %d records", scene.label, abort_cycle,
                                      len(outputs))
                else:
                    held_record = word
            elif held_record is not None:
                errors.append(f"record valid dropped while held at cycle {cycle}")
                held_record = None

            # end of the pass
            if int(dut.ang_seq_done.value):
                if done_cycle is not None:
                    errors.append(f"second ang_seq_done at cycle {cycle}")
                done_cycle = cycle
                moved = True
                self.log.info("%s: ang_seq_done at cycle %d, %d records out", scene.label, cycle, len(outputs))

            await RisingEdge(dut.clk)
            cycle += 1
            if moved:
                last_progress = cycle
            if cycle - last_progress > WATCHDOG_CYCLES and not gathers and not any(lanes_out):
                raise AssertionError(
                    f"{scene.label}: watchdog, nothing moved for {WATCHDOG_CYCLES} cycles at cycle {cycle}: "
                    f"{record_next} of {count} records taken, {len(outputs)} out, {gather_count} gathers, "
                    f"{transform_count} transforms, done {done_cycle}"
                )
            if cycle % 20000 == 0:
                self.log.info("%s: cycle %d, %d of %d records taken, %d out, %d gathers, %d transforms",
                              scene.label, cycle, record_next, count, len(outputs), gather_count, transform_count)
            if not angle and record_next == count and len(outputs) == count and list_done_cycle is not None \
                    and cycle > list_done_cycle + TAIL_CYCLES:
                break
            if done_cycle is not None and cycle > done_cycle + TAIL_CYCLES and not any(lanes_out):
                break

        dut.pk_ang_valid.value = 0
        dut.seq_ang_abort.value = 0
        dut.route_valid.value = 0
        dut.beat_valid.value = 0

        # each table read once, v = 0 to 191 in consecutive cycles
        for table_map, name in ((0, "calibration"), (1, "array map")):
            reads = table_reads[table_map]
            if not angle:
                if reads:
                    errors.append(f"{len(reads)} {name} reads without an angle pass")
                continue
            channels = [channel for _, _, channel in reads]
            cycles = [when for when, _, _ in reads]
            if channels != list(range(ang.MAX_CHANNELS)):
                errors.append(f"{name} read of channels {channels[:8]}... ({len(channels)} reads), "
                              f"expected 0 to {ang.MAX_CHANNELS - 1} once each")
            elif cycles[-1] - cycles[0] != ang.MAX_CHANNELS - 1:
                errors.append(f"{name} read over cycles {cycles[0]} to {cycles[-1]}, not consecutive")

        # results
        if not angle:
            for index, (word, frame) in enumerate(outputs):
                if word != scene.records[index] or frame != scene.slot:
                    errors.append(f"record {index} passed as {word:#x} frame {frame}")
            if len(outputs) != count:
                errors.append(f"{len(outputs)} records passed, expected {count}")
            if done_cycle is not None:
                errors.append("ang_seq_done without an angle pass")
        else:
            if abort_cycle is None:
                if len(outputs) != count:
                    errors.append(f"{len(outputs)} records out, expected {count}")
                if gather_count != len(starts):
                    errors.append(f"{gather_count} gathers, the model gives {len(starts)}")
                want = sum(len(detection.transforms) for detection in expected)
                if transform_count != want:
                    errors.append(f"{transform_count} transforms, expected {want}")
                busy = [sum(d.busy_samples for d in expected if d.pipeline == lane) for lane in (0, 1)]
                if lane_samples != busy:
                    errors.append(f"pipeline samples {lane_samples}, expected {busy}")
            else:
                if records_after_abort > 1:
                    errors.append(f"{records_after_abort} records after the abort")
                if gathers_after_abort or starts_after_abort:
                    errors.append(f"{gathers_after_abort} gathers and {starts_after_abort} transforms started "
                                  f"after the abort")
            for index, (word, frame) in enumerate(outputs):
                if frame != scene.slot:
                    errors.append(f"record {index} of frame {frame}")
                if index < count and word != expected[index].word:
                    errors.append(f"record {index}: {word:#066x}, expected {expected[index].word:#066x} "
                                  f"({ang.unpack_angle(word)} vs {ang.unpack_angle(expected[index].word)})")
            if done_cycle is None:
                errors.append("no ang_seq_done")

        if errors:
            for line in errors[:20]:
                self.log.error("%s: %s", scene.label, line)
            raise AssertionError(f"{scene.label}: {len(errors)} mismatches, first: {errors[0]}")

        result = {"cycles": cycle, "outputs": len(outputs), "done": done_cycle, "first_take": first_take_cycle}
        if angle and count and done_cycle is not None and abort_cycle is None:
            span = done_cycle - first_take_cycle
            rate = count / (span / CYCLES_PER_US)
            result["rate"] = rate
            peaks = sum(len(detection.peaks) for detection in expected)
            self.log.info(
                "%s: %d records match the model, %d peaks, %d transforms, %d cycles from the first record to "
                "ang_seq_done, %.2f detections per microsecond",
                scene.label, len(outputs), peaks, transform_count, span, rate,
            )

            # steady state, between the records a quarter and three quarters into the list
            quarter = count // 4
            third = 3 * count // 4
            if count >= 8 and out_cycles[third] > out_cycles[quarter]:
                steady = (third - quarter) / ((out_cycles[third] - out_cycles[quarter]) / CYCLES_PER_US)
                result["steady"] = steady
                result["steady_span"] = (third - quarter, out_cycles[third] - out_cycles[quarter])
                self.log.info("%s: steady state %.2f detections per microsecond (records %d to %d)",
                              scene.label, steady, quarter, third)
        else:
            self.log.info("%s: %d records checked", scene.label, len(outputs))
        return result

    def finish_transform(self, scene, lane, samples, transforms, seen, lanes_out, lane_free, cycle, options,
                         abort_cycle):
        """Check one transform's input and queue its output on the pipeline."""
        errors = []
        setup = scene.setup
        desc = samples[0][2]
        if any(sample[2] != desc for sample in samples):
            errors.append(f"pipeline {lane}: descriptor changed inside a transform at cycle {cycle}")
        job = desc["job"]
        if job not in (reorder.JOB_AZIMUTH, reorder.JOB_ELEVATION):
            return errors + [f"pipeline {lane}: job {job} at cycle {cycle}"]
        azimuth = job == reorder.JOB_AZIMUTH
        size = setup.azimuth_size if azimuth else setup.elevation_size
        schedule = list(setup.azimuth_schedule if azimuth else setup.elevation_schedule)
        out_shift = setup.azimuth_out_shift if azimuth else setup.elevation_out_shift
        n = size.bit_length() - 1
        if len(samples) != size:
            errors.append(f"pipeline {lane}: {len(samples)} samples, expected {size}")
        if desc["frame"] != scene.slot or desc["out_shift"] != out_shift or desc["bin_start"] != 0 or \
                desc["bin_count"] != size or desc["fft_shift"] != fft.fft_shift_total(n, schedule):
            errors.append(f"pipeline {lane}: descriptor {desc} at cycle {cycle}")
        if desc["index"] % 2 != lane:
            errors.append(f"pipeline {lane}: detection {desc['index']} on the wrong pipeline")
        key = (desc["index"], job, desc["channel"])
        if key in seen:
            errors.append(f"pipeline {lane}: transform {key} issued twice")
        seen.add(key)
        reference = transforms.get(key)
        re_in = [sample[0] for sample in samples][:size] + [0] * max(0, size - len(samples))
        im_in = [sample[1] for sample in samples][:size] + [0] * max(0, size - len(samples))
        if reference is None:
            errors.append(f"pipeline {lane}: unexpected transform {key}")
        elif abort_cycle is None and (re_in != list(reference.input_i) or im_in != list(reference.input_q)):
            errors.append(f"pipeline {lane}: input of transform {key} differs from the model")

        # the pipeline's own output, tagged as the reorder tags it
        out, _ = reorder.transform_output(
            re_in, im_in, schedule,
            reorder.Descriptor(job=job, frame=desc["frame"], channel=desc["channel"], index=desc["index"],
                               aux=desc["aux"], out_shift=desc["out_shift"], bin_start=0, bin_count=size),
        )
        start = max(cycle + options.pipeline_latency, lane_free[lane])
        if options.route_gap and self.rng.random() < options.route_gap:
            start += int(self.rng.integers(1, 6))
        when = start
        for sample in out:
            if options.route_gap_inside and self.rng.random() < options.route_gap_inside:
                when += int(self.rng.integers(1, 3))
            lanes_out[lane].append((when, sample))
            when += 1
        lane_free[lane] = when
        return errors


def make_env(dut, seed):
    rng = np.random.default_rng(seed)
    return AngleEnv(dut, rng), rng


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_rows_and_unused_channels(dut):
    """Four rows with a row at or above E, disabled channels, positions at or above A, duplicates, entries beyond V."""
    env, rng = make_env(dut, 301)
    await env.reset()
    array_map = grid_map(12, rows=[0, 2, 3, 9], columns=3, disabled={4}, beyond={7},
                         duplicates=[(10, 9)])
    array_map[100] = ang.array_map_word(True, 5, 6)
    scene = make_scene(rng, "rows", lanes=4, tx_slots=3, log_loops=5, bins=24, log_azimuth=4, log_elevation=3,
                       array_map=array_map, detections=40)
    await env.run(scene, Options(gather_latency=120, gather_jitter=100, pipeline_latency=300, route_gap=0.3))


@cocotb.test()
async def test_single_row(dut):
    """A linear array: one populated row, the elevation input has one non-zero sample."""
    env, rng = make_env(dut, 302)
    await env.reset()
    array_map = grid_map(8, rows=[1], columns=8)
    scene = make_scene(rng, "single row", lanes=8, tx_slots=1, log_loops=4, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=24, azimuth_out_shift=2)
    await env.run(scene, Options(gather_latency=200, pipeline_latency=250))


@cocotb.test()
async def test_single_column(dut):
    """One populated column: every azimuth spectrum is flat, so no peak is reported."""
    env, rng = make_env(dut, 303)
    await env.reset()
    array_map = [0] * ang.MAX_CHANNELS
    for v in range(6):
        array_map[v] = ang.array_map_word(True, 0, v)
    scene = make_scene(rng, "single column", lanes=2, tx_slots=3, log_loops=4, bins=16, log_azimuth=4,
                       log_elevation=3, array_map=array_map, detections=12)
    await env.run(scene, Options(gather_latency=60, pipeline_latency=200))


@cocotb.test()
async def test_zero_detections(dut):
    """A pass with an empty detection table still ends."""
    env, rng = make_env(dut, 304)
    await env.reset()
    scene = make_scene(rng, "empty", lanes=4, tx_slots=2, log_loops=4, bins=16, log_azimuth=3, log_elevation=3,
                       array_map=grid_map(8, rows=[0, 1], columns=4), detections=0)
    await env.run(scene)


@cocotb.test()
async def test_read_errors(dut):
    """Beats with read errors count as zero and set READ_ERROR."""
    env, rng = make_env(dut, 305)
    await env.reset()
    array_map = grid_map(12, rows=[0, 1, 2], columns=4)
    scene = make_scene(rng, "read errors", lanes=4, tx_slots=3, log_loops=4, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=20)
    for record in scene.records[::3]:
        kept = (record & 0xFFFF) - scene.setup.bin_start
        d = record >> 16 & 0xFFFF
        scene.error_cells.add((kept, d, int(rng.integers(0, 12))))
    scene.error_cells.add((0, 0, 0))
    await env.run(scene, Options(gather_latency=100, gather_jitter=90, pipeline_latency=150))


@cocotb.test()
async def test_backpressure(dut):
    """Slow cube writer, slow pipelines and a slow read port."""
    env, rng = make_env(dut, 306)
    await env.reset()
    array_map = grid_map(16, rows=[0, 1, 4, 5], columns=4)
    scene = make_scene(rng, "backpressure", lanes=4, tx_slots=4, log_loops=5, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=48)
    await env.run(scene, Options(gather_latency=150, gather_ready=0.4, record_rate=0.7, cw_ready=0.2,
                                 seq_ready=0.6, pipeline_latency=200, route_gap=0.5))


@cocotb.test()
async def test_late_start_and_output_gaps(dut):
    """Records wait for a late pass start, and the pipeline outputs have gaps inside transforms."""
    env, rng = make_env(dut, 314)
    await env.reset()
    array_map = grid_map(12, rows=[0, 1, 3], columns=4)
    scene = make_scene(rng, "late start", lanes=4, tx_slots=3, log_loops=5, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=24)
    await env.run(scene, Options(start_cycle=300, gather_latency=90, pipeline_latency=150, route_gap=0.5,
                                 route_gap_inside=0.3))


@cocotb.test()
async def test_abort_mid_pass(dut):
    """An abort in mid-pass drains and writes no further record, and the next pass runs clean."""
    env, rng = make_env(dut, 307)
    await env.reset()
    array_map = grid_map(12, rows=[0, 1, 2, 3], columns=3)
    scene = make_scene(rng, "abort", lanes=4, tx_slots=3, log_loops=5, bins=16, log_azimuth=4,
                       log_elevation=3, array_map=array_map, detections=60)
    await env.run(scene, Options(gather_latency=300, pipeline_latency=600, abort_after_out=6))
    scene = make_scene(rng, "after abort", lanes=4, tx_slots=3, log_loops=5, bins=16, log_azimuth=4,
                       log_elevation=3, array_map=array_map, detections=16, slot=2)

    # Swap the bank numbers, the banks named before keep the first scene's tables
    scene.calibration_bank, scene.array_map_bank = 1, 2
    await env.run(scene, Options(gather_latency=300, pipeline_latency=600))


@cocotb.test()
async def test_pass_through(dut):
    """Records of a frame without the angle pass leave unchanged, then an angle frame runs."""
    env, rng = make_env(dut, 308)
    await env.reset()
    array_map = grid_map(8, rows=[0, 1], columns=4)
    scene = make_scene(rng, "pass through", lanes=4, tx_slots=2, log_loops=4, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=10, slot=0)
    await env.run(scene, Options(cw_ready=0.5), angle=False)
    scene = make_scene(rng, "angle after pass through", lanes=4, tx_slots=2, log_loops=4, bins=16,
                       log_azimuth=3, log_elevation=3, array_map=array_map, detections=10, slot=0)

    # Name bank 3 of both tables
    scene.calibration_bank, scene.array_map_bank = 3, 3
    await env.run(scene, Options(gather_latency=80, pipeline_latency=120))


@cocotb.test()
async def test_wide_grid_pool_limit(dut):
    """A 256-point azimuth over 16 rows fills half a pool per detection, with stage and output shifts."""
    env, rng = make_env(dut, 311)
    await env.reset()
    array_map = grid_map(48, rows=list(range(0, 32, 2)), columns=3)
    for v in range(48, 64):
        array_map[v] = ang.array_map_word(True, 255, 30)
    scene = make_scene(rng, "wide grid", lanes=8, tx_slots=6, log_loops=4, bins=16, log_azimuth=8,
                       log_elevation=5, array_map=array_map, detections=10, amplitude=20000,
                       azimuth_schedule=(0, 0, 0, 1, 1, 0, 1), azimuth_out_shift=1,
                       elevation_schedule=(0, 0, 0, 0, 1, 2, 1), elevation_out_shift=0)
    await env.run(scene, Options(gather_latency=100, pipeline_latency=500, seq_ready=0.8))


@cocotb.test()
async def test_no_populated_rows(dut):
    """An array map without an enabled entry runs no transform and reports no peak."""
    env, rng = make_env(dut, 312)
    await env.reset()
    scene = make_scene(rng, "no rows", lanes=4, tx_slots=2, log_loops=4, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=[0] * ang.MAX_CHANNELS, detections=9)
    await env.run(scene, Options(gather_latency=50))


@cocotb.test()
async def test_phase_step_off(dut):
    """STEP 0 turns the compensation off, with a TX slot count that is not a power of two."""
    env, rng = make_env(dut, 313)
    await env.reset()
    array_map = grid_map(15, rows=[0, 1, 2], columns=5)
    scene = make_scene(rng, "step off", lanes=3, tx_slots=5, log_loops=6, bins=8, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=12, step=0)
    await env.run(scene, Options(gather_latency=70, pipeline_latency=90))


@cocotb.test()
async def test_throughput_small_array(dut):
    """Both pipelines busy: V 12, A 16, 4 rows, E 8, 1 us read latency."""
    env, rng = make_env(dut, 309)
    await env.reset()
    array_map = grid_map(12, rows=[0, 1, 2, 3], columns=3)
    scene = make_scene(rng, "throughput V12 A16", lanes=4, tx_slots=3, log_loops=5, bins=32, log_azimuth=4,
                       log_elevation=3, array_map=array_map, detections=256)
    result = await env.run(scene, Options(gather_latency=CYCLES_PER_US))
    env.log.info("throughput V 12, A 16, 4 rows, E 8: %.2f detections per microsecond end to end, %.2f in steady "
                 "state", result["rate"], result["steady"])


@cocotb.test()
async def test_throughput_large_array(dut):
    """Both pipelines busy: V 192, A 64, 3 rows, E 8, 1 us read latency."""
    env, rng = make_env(dut, 310)
    await env.reset()
    array_map = grid_map(192, rows=[0, 1, 2], columns=64)
    scene = make_scene(rng, "throughput V192 A64", lanes=16, tx_slots=12, log_loops=5, bins=8, log_azimuth=6,
                       log_elevation=3, array_map=array_map, detections=96, azimuth_out_shift=5)
    result = await env.run(scene, Options(gather_latency=CYCLES_PER_US))
    env.log.info("throughput V 192, A 64, 3 rows, E 8: %.2f detections per microsecond end to end, %.2f in steady "
                 "state", result["rate"], result["steady"])


# ---------------------------------------------------------------------------
# DDM frames


def ddm_profile(log_bands, bands, *, log_loops, bins):
    """Return a DDM profile that the limit check takes, T from the band list."""
    profile = ddm.DdmProfile(log_bands=log_bands, tx_count=len(bands), bands=tuple(bands))
    refusals = ddm.ddm_refusals(profile, log_loops, bins, doppler_guard=0)
    assert not refusals, f"DDM profile {bands} at M {1 << log_bands}, L {1 << log_loops} refused: {refusals}"
    return profile


@cocotb.test()
async def test_ddm_small(dut):
    """DDM with R 4, T 3, M 4, L 64: three gathers of four beats per detection and no phase compensation.

    Entry 17 is at or above V = 12, so it populates row 5 and places nothing.
    """
    env, rng = make_env(dut, 401)
    await env.reset()
    profile = ddm_profile(2, (2, 0, 3), log_loops=6, bins=16)
    array_map = grid_map(12, rows=[0, 1, 2], columns=4)
    array_map[17] = ang.array_map_word(True, 2, 5)
    scene = make_scene(rng, "DDM small", lanes=4, tx_slots=3, log_loops=6, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=40, ddm_profile=profile,
                       step=ang.phase_step(3, 64))
    await env.run(scene, Options(gather_latency=150, gather_jitter=100, pipeline_latency=200, route_gap=0.3,
                                 gather_ready=0.7))


@cocotb.test()
async def test_ddm_twelve_transmitters(dut):
    """DDM with T 12, R 16 and M 16: 192 virtual channels from twelve gathers, at 1 us read latency.

    The twelve gathers must not space the records further apart than one
    gather of V beats does, so the steady state must keep the spacing of the
    design chapter, SPACING = max(V, 2 x E + 4, (ROWS x A + 2 x E) / 2).
    """
    env, rng = make_env(dut, 402)
    await env.reset()
    bands = (5, 0, 9, 12, 1, 7, 3, 10, 2, 8, 6, 4)
    profile = ddm_profile(4, bands, log_loops=7, bins=4)
    array_map = grid_map(192, rows=[0, 1, 2], columns=64)
    scene = make_scene(rng, "DDM T12", lanes=16, tx_slots=12, log_loops=7, bins=4, log_azimuth=6,
                       log_elevation=3, array_map=array_map, detections=96, azimuth_out_shift=5,
                       ddm_profile=profile)
    result = await env.run(scene, Options(gather_latency=CYCLES_PER_US))
    env.log.info("DDM T 12, R 16, A 64, 3 rows, E 8: %.2f detections per microsecond end to end, %.2f in steady "
                 "state", result["rate"], result["steady"])

    # records of the steady state against the design's spacing
    setup = scene.setup
    rows = len(setup.rows)
    spacing = max(setup.channels, 2 * setup.elevation_size + 4,
                  (rows * setup.azimuth_size + 2 * setup.elevation_size) / 2)
    records, cycles = result["steady_span"]
    env.log.info("DDM T 12: %d records in %d cycles, %.1f cycles apart, SPACING is %.1f", records, cycles,
                 cycles / records, spacing)
    assert cycles <= records * spacing, f"records {cycles / records:.1f} cycles apart, SPACING is {spacing:.1f}"


@cocotb.test()
async def test_ddm_gather_boundary(dut):
    """DDM with R 3, L 64, M 4: transmitter gathers at range-Doppler group 42 run over a 512-byte boundary."""
    env, rng = make_env(dut, 403)
    await env.reset()
    profile = ddm_profile(2, (0, 1, 2), log_loops=6, bins=8)
    array_map = grid_map(9, rows=[0, 1, 2], columns=3)
    scene = make_scene(rng, "DDM group 42", lanes=3, tx_slots=3, log_loops=6, bins=8, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=16, ddm_profile=profile)

    # records at k 5 whose transmitter with band 1 lands on group 5 x 8 + 2
    setup = scene.setup
    crossing = [ddm_record(setup, setup.bin_start + 5, j, rotation) for rotation in (0, 1, 3) for j in (0, 5, 7)]
    scene.records[4:4] = crossing

    # the case holds only if the model splits those gathers at the boundary
    for record in crossing:
        gather = setup.gather(record)
        offsets = [start - setup.doppler_cube_base for start in gather.starts]
        assert 42 * 3 * ang.BEAT_BYTES in offsets, f"record {record:#x}: gathers at {offsets}"
        assert len(gather.bursts) == len(gather.starts) + 1, f"record {record:#x}: bursts {gather.bursts}"
    env.log.info("DDM group 42: %d records with a gather from offset %d over the 4,096-byte boundary",
                 len(crossing), 42 * 3 * ang.BEAT_BYTES)
    await env.run(scene, Options(gather_latency=120, gather_jitter=60, pipeline_latency=150))


@cocotb.test()
async def test_ddm_read_error_second_transmitter(dut):
    """A failed beat in the gather of transmitter 1 sets READ_ERROR and reads as zero."""
    env, rng = make_env(dut, 404)
    await env.reset()
    profile = ddm_profile(2, (1, 3, 0), log_loops=6, bins=16)
    array_map = grid_map(12, rows=[0, 1, 2], columns=4)
    scene = make_scene(rng, "DDM read error", lanes=4, tx_slots=3, log_loops=6, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=array_map, detections=24, ddm_profile=profile)
    setup = scene.setup
    marked = scene.records[::4]
    for record in marked:
        kept = (record & 0xFFFF) - setup.bin_start
        second = profile.transmitter_bins(record >> 16 & 0xFFFF, setup.loops)[1]
        scene.error_cells.add((kept, second, int(rng.integers(0, 4))))

    # the model must flag every marked record, or the case tests nothing
    flagged = [detection.record for detection in scene.expected() if detection.read_error]
    assert all(record in flagged for record in marked), "a marked record has no read error in the model"
    env.log.info("DDM read error: %d of %d records have a failed beat in the second gather", len(marked),
                 len(scene.records))
    await env.run(scene, Options(gather_latency=100, gather_jitter=90, pipeline_latency=150))


@cocotb.test()
async def test_ddm_tdm_between(dut):
    """A DDM frame, a TDM frame while the other slots are DDM, and a DDM frame of another band table."""
    env, rng = make_env(dut, 405)
    await env.reset()
    profile = ddm_profile(2, (2, 0, 3), log_loops=6, bins=16)
    scene = make_scene(rng, "DDM before", lanes=4, tx_slots=3, log_loops=6, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=grid_map(12, rows=[0, 1, 2], columns=4), detections=20,
                       ddm_profile=profile, slot=0)
    await env.run(scene, Options(gather_latency=90, pipeline_latency=120))

    scene = make_scene(rng, "TDM between", lanes=4, tx_slots=3, log_loops=5, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=grid_map(12, rows=[0, 1, 3], columns=4), detections=20, slot=1)
    await env.run(scene, Options(gather_latency=90, pipeline_latency=120), ddm_slots=[0, 2])

    profile = ddm_profile(3, (0, 1, 2, 4, 7), log_loops=6, bins=16)
    scene = make_scene(rng, "DDM after", lanes=2, tx_slots=5, log_loops=6, bins=16, log_azimuth=3,
                       log_elevation=3, array_map=grid_map(10, rows=[0, 1], columns=5), detections=20,
                       ddm_profile=profile, slot=2, step=ang.phase_step(5, 64))
    await env.run(scene, Options(gather_latency=90, pipeline_latency=120), ddm_slots=[0, 2])
