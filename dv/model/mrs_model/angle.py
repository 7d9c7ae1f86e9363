"""Angle pass model"""

from dataclasses import dataclass, field

import numpy as np

from . import fft, reorder
from .fixed import rhe, sat

MAX_CHANNELS = 192
MAX_ROWS = 32
MAX_AZIMUTH_POSITION = 255
MAX_ANGLE_CELLS = 4096
LOG_AZIMUTH_SIZES = range(3, 9)
LOG_ELEVATION_SIZES = range(3, 6)
SAMPLE_WIDTH = 16
CALIBRATION_FRAC_BITS = 14
PHASE_BITS = 24
PHASE_MASK = (1 << PHASE_BITS) - 1
TWIDDLE_INDEX_SHIFT = PHASE_BITS - 12
BEAT_BYTES = 32
BEAT_ELEMENTS = 8
BURST_BEATS = 16
BURST_BOUNDARY = 512
WORD_BYTES = 4

# Array-map entry fields
MAP_AZIMUTH_MASK = 0xFF
MAP_ROW_SHIFT = 8
MAP_ROW_MASK = 0x1F
MAP_ENABLE = 1 << 31

# Record fields
RECORD_FIRST_SHIFT = 64
RECORD_SECOND_SHIFT = 128
RECORD_READ_ERROR = 1 << 192
RECORD_FIRST_VALID = 1 << 193
RECORD_SECOND_VALID = 1 << 194
RECORD_BASE_MASK = (1 << 64) - 1
RECORD_ROTATION_SHIFT = 195
ROTATION_WIDTH = 4
RECORD_ROTATION_FIELD = (1 << ROTATION_WIDTH) - 1
RECORD_ROTATION_MASK = RECORD_ROTATION_FIELD << RECORD_ROTATION_SHIFT
INDEX_MASK = (1 << 12) - 1


# ---------------------------------------------------------------------------
# Table words


def calibration_word(real: int, imag: int) -> int:
    """Pack a calibration entry, 1.0 = 2**14 in each part."""
    return (imag & 0xFFFF) << 16 | (real & 0xFFFF)


def calibration_entry(word: int) -> tuple[int, int]:
    """Return the signed (cr, ci) of a calibration word."""
    real = ((word & 0xFFFF) ^ 0x8000) - 0x8000
    imag = ((word >> 16 & 0xFFFF) ^ 0x8000) - 0x8000
    return real, imag


def array_map_word(enable: bool, azimuth: int, row: int) -> int:
    """Pack an array-map entry."""
    if not 0 <= azimuth <= MAX_AZIMUTH_POSITION or not 0 <= row < MAX_ROWS:
        raise ValueError(f"array position ({row}, {azimuth}) out of range")
    return (MAP_ENABLE if enable else 0) | row << MAP_ROW_SHIFT | azimuth


def array_map_entry(word: int) -> tuple[bool, int, int]:
    """Return (enable, azimuth position, elevation row) of an array-map word."""
    return bool(word & MAP_ENABLE), word & MAP_AZIMUTH_MASK, word >> MAP_ROW_SHIFT & MAP_ROW_MASK


def populated_rows(array_map, channels: int = MAX_CHANNELS) -> list[int]:
    """Return the distinct rows of the enabled entries, in increasing order.

    The commit check uses every entry of the bank, so leave ``channels`` at
    192 for that; the angle pass itself places only the frame's V channels.
    """
    rows = set()
    for word in list(array_map)[:channels]:
        enable, _, row = array_map_entry(word)
        if enable:
            rows.add(row)
    return sorted(rows)


def phase_step(tx_slots: int, loops: int) -> int:
    """Return the PHASE_STEP that the host writes, round(2**24 / (T x L))."""
    chirps = tx_slots * loops
    return ((1 << (PHASE_BITS + 1)) + chirps) // (2 * chirps)


# ---------------------------------------------------------------------------
# Results


@dataclass
class Gather:
    """Reads of one record's cell: V beats, element ``lane`` of each.

    A DDM record has T gathers of R beats, one per transmitter in order, which
    ``starts`` lists. ``beats`` holds the beat of every channel v and
    ``bursts`` every burst in issue order.
    """

    address: int
    lane: int
    beats: list
    bursts: list
    starts: list = field(default_factory=list)


@dataclass
class AngleTransform:
    """One azimuth or elevation transform with its input and output."""

    desc: reorder.Descriptor
    schedule: list
    input_i: list
    input_q: list
    output_i: list
    output_q: list
    overflow: bool
    saturations: int

    @property
    def size(self) -> int:
        return len(self.input_i)

    def samples(self) -> list:
        """Return the reorder output samples with their tags (aux is 0 here)."""
        samples, _ = reorder.transform_output(self.input_i, self.input_q, self.schedule, self.desc)
        return samples


@dataclass
class AnglePeak:
    """Estimate of one reported azimuth peak."""

    azimuth: int
    elevation: int
    power: int


@dataclass
class AngleDetection:
    """Everything the angle pass derives from one record."""

    record: int
    index: int
    read_error: bool
    channel_i: list
    channel_q: list
    grid_i: np.ndarray
    grid_q: np.ndarray
    azimuth: list = field(default_factory=list)
    row_power: list = field(default_factory=list)
    peaks: list = field(default_factory=list)
    elevation: list = field(default_factory=list)
    word: int = 0

    @property
    def transforms(self) -> list:
        """Return the transforms in issue order, azimuth rows first."""
        return self.azimuth + self.elevation

    @property
    def pipeline(self) -> int:
        return self.index % 2

    @property
    def busy_samples(self) -> int:
        """Return the input samples that the detection puts on its pipeline."""
        return sum(transform.size for transform in self.transforms)

    @property
    def overflows(self) -> int:
        return sum(transform.overflow for transform in self.transforms)

    @property
    def saturations(self) -> int:
        return sum(transform.saturations for transform in self.transforms)


# ---------------------------------------------------------------------------
# Steps


def signed_doppler(d: int, loops: int) -> int:
    """Return ds, d below L / 2 and d - L above."""
    return d if d < loops // 2 else d - loops


def phase_exponent(tx_slot: int, signed_bin: int, step: int) -> int:
    """Return the W4096 exponent e of one channel's compensation."""
    phase = (tx_slot * signed_bin * step) & PHASE_MASK
    return ((phase + (1 << (TWIDDLE_INDEX_SHIFT - 1))) >> TWIDDLE_INDEX_SHIFT) % fft.TABLE_RESOLUTION


def rotate16(xr, xi, wr, wi, frac_bits: int):
    """Return sat16(rhe(x * w, frac_bits)) per part, arrays or scalars."""
    xr = np.asarray(xr, dtype=np.int64)
    xi = np.asarray(xi, dtype=np.int64)
    wr = np.asarray(wr, dtype=np.int64)
    wi = np.asarray(wi, dtype=np.int64)
    re, _ = sat(rhe(xr * wr - xi * wi, frac_bits), SAMPLE_WIDTH)
    im, _ = sat(rhe(xr * wi + xi * wr, frac_bits), SAMPLE_WIDTH)
    return np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)


def run_transforms(re, im, schedule, out_shift: int):
    """Run a batch of transforms along the last axis, returning 16-bit outputs by bin.

    Returns (i, q, overflow per transform, clamped samples per transform).
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    size = re.shape[-1]
    n = size.bit_length() - 1
    out_re, out_im, overflow = fft.transform(re, im, list(schedule))

    # place stream position m at bin bitrev(m)
    natural = fft.bitrev(np.arange(size, dtype=np.int64), n)
    bin_re = np.empty_like(out_re)
    bin_im = np.empty_like(out_im)
    bin_re[..., natural] = out_re
    bin_im[..., natural] = out_im
    out_i, out_q, clamped = reorder.convert(bin_re, bin_im, out_shift)
    return (np.asarray(out_i, dtype=np.int64), np.asarray(out_q, dtype=np.int64),
            overflow.any(axis=-1), np.asarray(clamped).sum(axis=-1))


def azimuth_peaks(row_power) -> list[int]:
    """Return the reported azimuth bins, first then second, of a row-power spectrum.

    Bin b is a peak when P[b] > P[b - 1] and P[b] >= P[b + 1], cyclically.
    Ties between peaks go to the smaller bin.
    """
    values = [int(value) for value in row_power]
    size = len(values)
    candidates = [
        b for b in range(size) if values[b] > values[(b - 1) % size] and values[b] >= values[(b + 1) % size]
    ]
    candidates.sort(key=lambda b: (-values[b], b))
    return candidates[:2]


def strongest_bin(power) -> int:
    """Return the bin with the largest power, ties to the smaller bin."""
    values = [int(value) for value in power]
    return values.index(max(values))


# ---------------------------------------------------------------------------
# Frame setup


@dataclass
class AngleSetup:
    """Angle fields of one frame's profile and the contents of its named banks.

    Build one per frame, then for every record of the detection table:

    * ``gather(record)`` gives the beat addresses and bursts that the gather
      reads and the element (lane) taken from each beat,
    * ``angle_record(record, gathered, index)`` gives the 256-bit output
      record, where ``gathered`` holds one ``(i, q, error)`` per channel
      v = 0 to V - 1 and ``index`` is the detection's place in the table,
    * ``detection(record, gathered, index)`` gives every intermediate value
      (compensated channels, grid, transforms with descriptors and outputs,
      row power, peaks) for unit testbenches.

    For example::

        setup = AngleSetup(lanes=4, tx_slots=3, log_loops=5, bin_start=0,
                           bin_count=64, azimuth_log_size=4,
                           elevation_log_size=3,
                           phase_step=phase_step(3, 32),
                           calibration=cal_words, array_map=map_words,
                           doppler_cube_base=0x10_0000)
        gather = setup.gather(record)
        word = setup.angle_record(record, gathered, index)

    Only entries v below V are channels of the frame. Every enabled entry of
    the bank, V or above included, populates its row.

    For a DDM frame give ``ddm``, the frame's DDM profile, with ``tx_slots``
    set to its T and ``lanes`` to R. The record's Doppler field is then the
    resolved bin, the gathers read the R-channel range-Doppler cube at every
    transmitter's bin and no phase compensation is applied.

    ``calibration`` and ``array_map`` are the 192 raw 32-bit words of the
    calibration and array-map banks that the profile names. Schedules are
    7-entry tuples of stage shifts, S0 first. ``frame`` is the descriptor
    slot, which only the transform descriptors carry.
    """

    lanes: int
    tx_slots: int
    log_loops: int
    bin_start: int
    bin_count: int
    azimuth_log_size: int
    elevation_log_size: int
    phase_step: int
    calibration: list
    array_map: list
    azimuth_schedule: tuple = (0, 0, 0, 0, 0, 0, 0)
    azimuth_out_shift: int = 8
    elevation_schedule: tuple = (0, 0, 0, 0, 0, 0, 0)
    elevation_out_shift: int = 8
    doppler_cube_base: int = 0
    frame: int = 0
    ddm: object = None

    def __post_init__(self):
        if len(self.calibration) != MAX_CHANNELS or len(self.array_map) != MAX_CHANNELS:
            raise ValueError("calibration and array map need 192 words each")
        if self.azimuth_log_size not in LOG_AZIMUTH_SIZES:
            raise ValueError(f"AZIMUTH_LOG_SIZE {self.azimuth_log_size} out of range")
        if self.elevation_log_size not in LOG_ELEVATION_SIZES:
            raise ValueError(f"ELEVATION_LOG_SIZE {self.elevation_log_size} out of range")
        if self.channels > MAX_CHANNELS:
            raise ValueError(f"{self.channels} channels exceed 192")
        if self.ddm_enabled and self.tx_slots != self.ddm.tx_count:
            raise ValueError(f"a DDM setup needs tx_slots = T = {self.ddm.tx_count}, got {self.tx_slots}")
        self.calibration = [int(word) & 0xFFFF_FFFF for word in self.calibration]
        self.array_map = [int(word) & 0xFFFF_FFFF for word in self.array_map]

        # calibration parts per channel
        parts = [calibration_entry(word) for word in self.calibration[:self.channels]]
        self._cal_real = np.array([part[0] for part in parts], dtype=np.int64)
        self._cal_imag = np.array([part[1] for part in parts], dtype=np.int64)

        # rows and the channel placed at each grid position
        self.rows = populated_rows(self.array_map)
        row_index = {row: index for index, row in enumerate(self.rows)}
        self.placement = np.full((len(self.rows), self.azimuth_size), -1, dtype=np.int64)
        for channel in range(self.channels):
            enable, azimuth, row = array_map_entry(self.array_map[channel])
            if enable and azimuth < self.azimuth_size:
                self.placement[row_index[row], azimuth] = channel

        # compensation exponents per TX slot and Doppler bin
        self._exponents = np.zeros((self.tx_slots, self.loops), dtype=np.int64)
        for slot in range(self.tx_slots):
            for d in range(self.loops):
                self._exponents[slot, d] = phase_exponent(slot, signed_doppler(d, self.loops), self.phase_step)

    @property
    def loops(self) -> int:
        return 1 << self.log_loops

    @property
    def ddm_enabled(self) -> bool:
        return self.ddm is not None and bool(self.ddm.enable)

    @property
    def cube_channels(self) -> int:
        """Return the channels per range bin in the range-Doppler cube, R in a DDM frame."""
        return self.lanes if self.ddm_enabled else self.channels

    def channel_bins(self, d: int) -> list[int]:
        """Return the range-Doppler bin read for every channel v of a record at Doppler bin d."""
        if not self.ddm_enabled:
            return [d] * self.channels
        return [bin_ for bin_ in self.ddm.transmitter_bins(d, self.loops) for _ in range(self.lanes)]

    @property
    def channels(self) -> int:
        return self.tx_slots * self.lanes

    @property
    def azimuth_size(self) -> int:
        return 1 << self.azimuth_log_size

    @property
    def elevation_size(self) -> int:
        return 1 << self.elevation_log_size

    def violations(self) -> list[str]:
        """Return the angle limit of the commit check that the setup breaks."""
        if len(self.rows) * self.azimuth_size > MAX_ANGLE_CELLS:
            return ["populated rows times A exceed 4,096"]
        return []

    # gather

    def gather(self, record: int) -> Gather:
        """Return the beat addresses, lane and bursts of a record's gather."""
        range_bin = record & 0xFFFF
        d = record >> 16 & 0xFFFF
        kept = range_bin - self.bin_start
        if not 0 <= kept < self.bin_count or not 0 <= d < self.loops:
            raise ValueError(f"record cell ({range_bin}, {d}) outside the cube")
        channels = self.cube_channels
        starts = []
        for bin_ in self.channel_bins(d)[::channels]:
            starts.append(self.doppler_cube_base + (kept * self.loops // BEAT_ELEMENTS + bin_ // BEAT_ELEMENTS) * (
                channels * BEAT_BYTES))
        beats = [start + BEAT_BYTES * v for start in starts for v in range(channels)]

        # split each gather at 512-byte boundaries, 16 beats at most
        bursts = []
        for address in starts:
            start, left = address, channels
            while left:
                room = (BURST_BOUNDARY - start % BURST_BOUNDARY) // BEAT_BYTES
                length = min(left, room, BURST_BEATS)
                bursts.append((start, length))
                start += length * BEAT_BYTES
                left -= length
        return Gather(address=starts[0], lane=d % BEAT_ELEMENTS, beats=beats, bursts=bursts, starts=starts)

    def gather_from_cube(self, record: int, doppler_i, doppler_q, error_beats=()) -> list:
        """Return ``gathered`` of a record from a range-Doppler cube [k, v, d].

        ``error_beats`` holds beat addresses whose read response is not OKAY.
        """
        range_bin = record & 0xFFFF
        d = record >> 16 & 0xFFFF
        kept = range_bin - self.bin_start
        failed = set(error_beats)
        beats = self.gather(record).beats
        bins = self.channel_bins(d)
        rank = [v % self.cube_channels for v in range(self.channels)]
        return [(int(doppler_i[kept, rank[v], bins[v]]), int(doppler_q[kept, rank[v], bins[v]]), beats[v] in failed)
                for v in range(self.channels)]

    # steps

    def compensate(self, d: int, gathered) -> tuple[np.ndarray, np.ndarray, bool]:
        """Return z per channel after phase compensation and calibration, and the read error."""
        if len(gathered) != self.channels:
            raise ValueError(f"need {self.channels} gathered values, got {len(gathered)}")
        error = np.array([bool(entry[2]) for entry in gathered])
        x_i = np.where(error, 0, np.array([int(entry[0]) for entry in gathered], dtype=np.int64))
        x_q = np.where(error, 0, np.array([int(entry[1]) for entry in gathered], dtype=np.int64))

        # rotate each channel by its TX slot's Doppler phase, none in a DDM frame
        if self.ddm_enabled:
            y_i, y_q = x_i, x_q
        else:
            slots = np.arange(self.channels) // self.lanes
            w_r, w_i = fft.twiddle(fft.TABLE_RESOLUTION, self._exponents[slots, d])
            y_i, y_q = rotate16(x_i, x_q, w_r, w_i, fft.TWIDDLE_FRAC_BITS)

        # apply the calibration
        z_i, z_q = rotate16(y_i, y_q, self._cal_real, self._cal_imag, CALIBRATION_FRAC_BITS)
        return z_i, z_q, bool(error.any())

    def grid(self, z_i, z_q) -> tuple[np.ndarray, np.ndarray]:
        """Place channel values on the grid [populated row index, azimuth position]."""
        placed = self.placement >= 0
        channel = np.where(placed, self.placement, 0)
        grid_i = np.where(placed, np.asarray(z_i)[channel], 0)
        grid_q = np.where(placed, np.asarray(z_q)[channel], 0)
        return grid_i.astype(np.int64), grid_q.astype(np.int64)

    def _descriptor(self, job: int, channel: int, index: int, out_shift: int, size: int) -> reorder.Descriptor:
        return reorder.Descriptor(job=job, frame=self.frame, channel=channel, index=index & INDEX_MASK, aux=0,
                                  out_shift=out_shift, bin_start=0, bin_count=size)

    def detection(self, record: int, gathered, index: int = 0) -> AngleDetection:
        """Run every step of the angle pass on one record.

        ``index`` is the detection's position i in the table, which picks the
        pipeline (i mod 2) and goes into the descriptors.
        """
        d = record >> 16 & 0xFFFF
        if self.violations():
            raise ValueError(self.violations()[0])
        z_i, z_q, read_error = self.compensate(d, gathered)
        grid_i, grid_q = self.grid(z_i, z_q)
        result = AngleDetection(record=record, index=index, read_error=read_error, channel_i=list(z_i),
                                channel_q=list(z_q), grid_i=grid_i, grid_q=grid_q)
        size_a, size_e = self.azimuth_size, self.elevation_size

        # one azimuth transform per populated row
        spectrum_i = np.zeros((0, size_a), dtype=np.int64)
        spectrum_q = np.zeros((0, size_a), dtype=np.int64)
        if self.rows:
            spectrum_i, spectrum_q, overflow, clamped = run_transforms(grid_i, grid_q, self.azimuth_schedule,
                                                                       self.azimuth_out_shift)
            for position, row in enumerate(self.rows):
                result.azimuth.append(AngleTransform(
                    desc=self._descriptor(reorder.JOB_AZIMUTH, row, index, self.azimuth_out_shift, size_a),
                    schedule=list(self.azimuth_schedule),
                    input_i=[int(v) for v in grid_i[position]],
                    input_q=[int(v) for v in grid_q[position]],
                    output_i=[int(v) for v in spectrum_i[position]],
                    output_q=[int(v) for v in spectrum_q[position]],
                    overflow=bool(overflow[position]),
                    saturations=int(clamped[position]),
                ))

        # row power and its peaks
        row_power = (spectrum_i * spectrum_i + spectrum_q * spectrum_q).sum(axis=0)
        result.row_power = [int(value) for value in row_power]
        if not self.rows:
            result.row_power = [0] * size_a
        bins = azimuth_peaks(result.row_power)

        # one elevation transform per reported peak
        for number, azimuth in enumerate(bins):
            column_i = np.zeros(size_e, dtype=np.int64)
            column_q = np.zeros(size_e, dtype=np.int64)
            for position, row in enumerate(self.rows):
                if row < size_e:
                    column_i[row] = spectrum_i[position, azimuth]
                    column_q[row] = spectrum_q[position, azimuth]
            out_i, out_q, overflow, clamped = run_transforms(column_i, column_q, self.elevation_schedule,
                                                             self.elevation_out_shift)
            result.elevation.append(AngleTransform(
                desc=self._descriptor(reorder.JOB_ELEVATION, number, index, self.elevation_out_shift, size_e),
                schedule=list(self.elevation_schedule),
                input_i=[int(v) for v in column_i],
                input_q=[int(v) for v in column_q],
                output_i=[int(v) for v in out_i],
                output_q=[int(v) for v in out_q],
                overflow=bool(overflow),
                saturations=int(clamped),
            ))
            power = out_i * out_i + out_q * out_q
            elevation = strongest_bin(power)
            result.peaks.append(AnglePeak(azimuth=azimuth, elevation=elevation, power=int(power[elevation])))

        result.word = pack_record(record, result.peaks, read_error)
        return result

    def angle_record(self, record: int, gathered, index: int = 0) -> int:
        """Return the 256-bit output record of one detection."""
        return self.detection(record, gathered, index).word


def pack_record(record: int, peaks, read_error: bool) -> int:
    """Fill the angle fields of a detection table record."""
    word = record & (RECORD_BASE_MASK | RECORD_ROTATION_MASK)
    for shift, peak in zip((RECORD_FIRST_SHIFT, RECORD_SECOND_SHIFT), peaks):
        word |= (peak.azimuth & 0xFFFF) << shift
        word |= (peak.elevation & 0xFFFF) << (shift + 16)
        word |= (peak.power & 0xFFFF_FFFF) << (shift + 32)
    if read_error:
        word |= RECORD_READ_ERROR
    if len(peaks) > 0:
        word |= RECORD_FIRST_VALID
    if len(peaks) > 1:
        word |= RECORD_SECOND_VALID
    return word


def unpack_angle(word: int) -> dict:
    """Split the angle fields of a record."""
    return {
        "first_azimuth": word >> 64 & 0xFFFF,
        "first_elevation": word >> 80 & 0xFFFF,
        "first_power": word >> 96 & 0xFFFF_FFFF,
        "second_azimuth": word >> 128 & 0xFFFF,
        "second_elevation": word >> 144 & 0xFFFF,
        "second_power": word >> 160 & 0xFFFF_FFFF,
        "read_error": word >> 192 & 1,
        "first_valid": word >> 193 & 1,
        "second_valid": word >> 194 & 1,
        "rest": word >> 195,
    }
