"""Doppler pass and detection model"""

import math
from dataclasses import dataclass, field

import numpy as np

from . import angle, fft, reorder
from .fixed import rhe, sat

SAMPLE_WIDTH = 16
WINDOW_FRAC_BITS = 17
WINDOW_UNITY = 1 << WINDOW_FRAC_BITS
POWER_WIDTH = 32
ACC_WIDTH = 39
MAP_VALUE_WIDTH = 16
MAP_VALUE_MASK = (1 << MAP_VALUE_WIDTH) - 1
THRESHOLD_WIDTH = MAP_VALUE_WIDTH + 1
FRACTION_BITS = 8
MAX_TRAIN = 32
MAX_GUARD = 8
MAX_DETECTIONS = 4096
RECORD_WIDTH = 256

MODE_CELL_AVERAGE = 0
MODE_ORDERED_STATISTIC = 1

# Q8.8 fraction of log2(1 + m / 256), m = 0 to 255
LOG2_FRACTION = [
    min(255, math.floor(256 * math.log2(1 + m / 256) + 0.5)) for m in range(1 << FRACTION_BITS)
]
_FRACTION = np.array(LOG2_FRACTION, dtype=np.int64)

# Rounded 65536 / n for the cell-averaging divide, index 0 unused
RECIPROCAL = [0] + [math.floor(65536 / n + 0.5) for n in range(1, 2 * MAX_TRAIN + 1)]
_RECIPROCAL = np.array(RECIPROCAL, dtype=np.int64)


@dataclass
class Window:
    """CFAR window of one direction."""

    train: int = 8
    guard: int = 2
    rank: int = 8
    offset: int = 0x300

    def check(self):
        if not 1 <= self.train <= MAX_TRAIN:
            raise ValueError(f"TRAIN {self.train} out of range")
        if not 0 <= self.guard <= MAX_GUARD:
            raise ValueError(f"GUARD {self.guard} out of range")
        if not 1 <= self.rank <= 2 * self.train:
            raise ValueError(f"RANK {self.rank} out of range")
        if not 0 <= self.offset <= MAP_VALUE_MASK:
            raise ValueError(f"OFFSET {self.offset} out of range")


@dataclass
class CfarSettings:
    """CFAR fields of a frame descriptor."""

    mode: int = MODE_CELL_AVERAGE
    doppler_enable: bool = True
    range_window: Window = field(default_factory=Window)
    doppler_window: Window = field(default_factory=Window)


@dataclass
class Detection:
    """Everything the CFAR and peak pass derives from one map."""

    value: np.ndarray
    statistic: np.ndarray
    training: np.ndarray
    range_pass: np.ndarray
    doppler_pass: np.ndarray
    detected: np.ndarray
    peak: np.ndarray
    peaks: list
    table: list
    overflow: int
    # DDM frames: s* of every folded cell and the frame's L, None in a TDM frame
    rotation: np.ndarray | None = None
    loops: int | None = None

    def resolved(self, k: int, d: int) -> int:
        """Return the Doppler bin a record reports for cell (k, d), r = j + s* x Ld in a DDM frame."""
        if self.rotation is None:
            return d
        return d + int(self.rotation[k, d]) * self.value.shape[1]

    def cell_rotation(self, k: int, d: int) -> int:
        return 0 if self.rotation is None else int(self.rotation[k, d])


# ---------------------------------------------------------------------------
# Doppler input and output


def doppler_weights(table, loops: int, enable: bool) -> np.ndarray:
    """Return w[l] for every loop, unity when the window is off."""
    if not enable:
        return np.full(loops, WINDOW_UNITY, dtype=np.int64)
    index = np.arange(loops, dtype=np.int64)
    return np.asarray(table, dtype=np.int64)[np.minimum(index, loops - 1 - index)]


def doppler_input(cube_i, cube_q, weights, chirp_stored, rx_count, read_ok=None):
    """Form the Doppler transform inputs of a range cube.

    cube_i and cube_q hold x[k, v, l], chirp_stored[t, l] is the frame's
    chirp map, and read_ok[k, v, l] clears elements read with an error.
    """
    cube_i = np.asarray(cube_i, dtype=np.int64)
    cube_q = np.asarray(cube_q, dtype=np.int64)
    _, channels, loops = cube_i.shape
    weights = np.asarray(weights, dtype=np.int64)
    if weights.shape != (loops,):
        raise ValueError("one weight per loop")

    # zero the missing chirps and the failed reads
    stored = np.asarray(chirp_stored, dtype=bool)
    slot = np.arange(channels) // rx_count
    keep = stored[slot, :][None, :, :]
    if read_ok is not None:
        keep = keep & np.asarray(read_ok, dtype=bool)

    # weight each loop
    formed = []
    for part in (cube_i, cube_q):
        value = np.where(keep, part, 0)
        value, _ = sat(rhe(value * weights, WINDOW_FRAC_BITS), SAMPLE_WIDTH)
        formed.append(np.asarray(value, dtype=np.int64).reshape(cube_i.shape))
    return formed[0], formed[1]


def doppler_output(formed_i, formed_q, schedule, out_shift: int):
    """Run every Doppler transform and return the 16-bit outputs by bin d."""
    formed_i = np.asarray(formed_i, dtype=np.int64)
    loops = formed_i.shape[-1]
    n = loops.bit_length() - 1
    re, im, overflow = fft.transform(formed_i, formed_q, schedule)

    # place stream position m at bin bitrev(m)
    natural = fft.bitrev(np.arange(loops, dtype=np.int64), n)
    bin_re = np.empty_like(re)
    bin_im = np.empty_like(im)
    bin_re[..., natural] = re
    bin_im[..., natural] = im
    i16, q16, _ = reorder.convert(bin_re, bin_im, out_shift)
    return np.asarray(i16, dtype=np.int64), np.asarray(q16, dtype=np.int64), overflow.any(axis=-1)


# ---------------------------------------------------------------------------
# Non-coherent integration


def power(i, q):
    """Return I * I + Q * Q of 16-bit parts."""
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    return i * i + q * q


def integrate(doppler_i, doppler_q):
    """Sum the power over the channels, axis 1 of [k, v, d]."""
    total = power(doppler_i, doppler_q).sum(axis=1)
    if total.max(initial=0) >> ACC_WIDTH:
        raise ValueError("accumulator exceeds 39 bits")
    return total


def log2_q88(acc, width: int = ACC_WIDTH):
    """Return the Q8.8 map value of an accumulator of the given width, or of an array of them."""
    scalar = not isinstance(acc, np.ndarray)
    acc = np.asarray(acc, dtype=np.int64)
    if (acc < 0).any() or (acc >> width).any():
        raise ValueError("accumulator out of range")

    # find the leading one
    exponent = np.zeros(acc.shape, dtype=np.int64)
    for bit in range(1, width):
        exponent = np.where(acc >> bit != 0, bit, exponent)

    # take the 8 bits below it
    down = np.maximum(exponent - FRACTION_BITS, 0)
    up = np.maximum(FRACTION_BITS - exponent, 0)
    mantissa = ((acc >> down) << up) & ((1 << FRACTION_BITS) - 1)
    value = np.where(acc == 0, 0, (exponent << FRACTION_BITS) + _FRACTION[mantissa])
    return int(value) if scalar else value


def detection_map(doppler_i, doppler_q):
    """Return map(k, d) of the Doppler outputs [k, v, d]."""
    return log2_q88(integrate(doppler_i, doppler_q))


# ---------------------------------------------------------------------------
# CFAR


def statistic_of(cells, used, mode: int, rank: int):
    """Reduce training cells [..., j] with a used mask to a statistic and n."""
    cells = np.asarray(cells, dtype=np.int64)
    used = np.asarray(used, dtype=bool)
    count = used.sum(axis=-1)
    if mode == MODE_CELL_AVERAGE:
        total = np.where(used, cells, 0).sum(axis=-1)
        statistic = (total * _RECIPROCAL[count]) >> 16
    elif mode == MODE_ORDERED_STATISTIC:
        # unused cells sort above every value
        ordered = np.sort(np.where(used, cells, np.int64(1) << 40), axis=-1)
        pick = np.clip(np.minimum(rank, count) - 1, 0, None)
        statistic = np.take_along_axis(ordered, pick[..., None], axis=-1)[..., 0]
    else:
        raise ValueError(f"bad CFAR mode {mode}")
    statistic = np.where(count == 0, 0, statistic)
    return statistic, count


def passes(value, statistic, count, offset: int):
    """Compare the cells with statistic plus offset, in 17 bits."""
    threshold = (np.asarray(statistic, dtype=np.int64) + offset) & ((1 << THRESHOLD_WIDTH) - 1)
    return (np.asarray(value, dtype=np.int64) > threshold) & (count > 0)


def training_offsets(window: Window, train: int = None) -> np.ndarray:
    """Return the signed distances of the training cells, train per side (TRAIN when None)."""
    train = window.train if train is None else train
    far = np.arange(window.guard + 1, window.guard + train + 1, dtype=np.int64)
    return np.concatenate([-far[::-1], far])


def doppler_reach(loops: int) -> int:
    """Return the farthest cyclic distance the Doppler window may use, floor((L - 1) / 2)."""
    return (loops - 1) // 2


def doppler_training(window: Window, loops: int) -> int:
    """Return TD, the training cells per side of the cyclic window, 0 or below when none is left."""
    return min(window.guard + window.train, doppler_reach(loops)) - window.guard


def doppler_pass(value, window: Window, mode: int):
    """Cyclic pass along d for every k, returning pass bits, statistic and n."""
    value = np.asarray(value, dtype=np.int64)
    loops = value.shape[1]

    # A set without a training cell is refused at commit, so no frame reaches here with one.
    train = doppler_training(window, loops)
    if train < 1:
        raise ValueError(f"Doppler GUARD {window.guard} leaves no training cell at {loops} Doppler bins")
    offsets = training_offsets(window, train)
    column = (np.arange(loops)[:, None] + offsets[None, :]) % loops
    cells = value[:, column]
    used = np.ones(cells.shape, dtype=bool)
    statistic, count = statistic_of(cells, used, mode, window.rank)
    return passes(value, statistic, count, window.offset), statistic, count


def range_pass(value, window: Window, mode: int):
    """Truncated pass along k for every d, returning pass bits, statistic and n."""
    value = np.asarray(value, dtype=np.int64)
    bins = value.shape[0]
    offsets = training_offsets(window)
    row = np.arange(bins)[:, None] + offsets[None, :]
    used = (row >= 0) & (row < bins)
    cells = value[np.clip(row, 0, bins - 1), :]
    cells = np.moveaxis(cells, 2, 1)
    used = np.broadcast_to(used[:, None, :], cells.shape)
    statistic, count = statistic_of(cells, used, mode, window.rank)
    return passes(value, statistic, count, window.offset), statistic, count


def cfar(value, settings: CfarSettings):
    """Run both passes and return the detected bits with the range statistic."""
    settings.range_window.check()
    settings.doppler_window.check()
    range_bits, statistic, count = range_pass(value, settings.range_window, settings.mode)
    doppler_bits, _, _ = doppler_pass(value, settings.doppler_window, settings.mode)
    detected = range_bits & (doppler_bits if settings.doppler_enable else True)
    return range_bits, doppler_bits, detected, statistic, count


# ---------------------------------------------------------------------------
# Peak grouping


def peak_mask(value, detected, resolved=None, span: int = 0):
    """Mark the detected cells that win their 3 x 3 neighbourhood.

    With resolved[k, d] of a DDM map and its span L, a neighbour takes part
    only when its resolved bin is within one bin of the cell's, cyclically
    over L.
    """
    value = np.asarray(value, dtype=np.int64)
    bins, loops = value.shape
    order = np.arange(loops)[None, :] * bins + np.arange(bins)[:, None]
    peak = np.asarray(detected, dtype=bool).copy()
    for step_k in (-1, 0, 1):
        for step_d in (-1, 0, 1):
            if step_k == 0 and step_d == 0:
                continue
            k_near = np.arange(bins) + step_k
            exists = (k_near >= 0) & (k_near < bins)
            k_near = np.clip(k_near, 0, bins - 1)
            d_near = (np.arange(loops) + step_d) % loops
            near = value[k_near[:, None], d_near[None, :]]
            near_order = order[k_near[:, None], d_near[None, :]]
            earlier = near_order < order
            wins = np.where(earlier, value > near, value >= near)
            present = np.broadcast_to(exists[:, None], value.shape)
            if resolved is not None:
                step = (resolved[k_near[:, None], d_near[None, :]] - resolved) % span
                present = present & ((step == 0) | (step == 1) | (step == span - 1))
            peak &= wins | ~present
    return peak


def peak_list(peak):
    """Return the peaks as (k, d) in range-pass order, d then k."""
    d_index, k_index = np.nonzero(np.asarray(peak).T)
    return [(int(k), int(d)) for d, k in zip(d_index, k_index)]


def detect(value, settings: CfarSettings) -> Detection:
    """Run the CFAR and peak pass over a map [k, d]."""
    value = np.asarray(value, dtype=np.int64)
    range_bits, doppler_bits, detected, statistic, count = cfar(value, settings)
    peak = peak_mask(value, detected)
    peaks = peak_list(peak)
    return Detection(
        value=value,
        statistic=statistic,
        training=count,
        range_pass=range_bits,
        doppler_pass=doppler_bits,
        detected=detected,
        peak=peak,
        peaks=peaks,
        table=peaks[:MAX_DETECTIONS],
        overflow=max(0, len(peaks) - MAX_DETECTIONS),
    )


# ---------------------------------------------------------------------------
# Records and header


def record(bin_start: int, k: int, d: int, value: int, statistic: int, rotation: int = 0) -> int:
    """Pack one detection record, angle fields 0.

    d is the resolved bin and rotation s* in a DDM frame.
    """
    word = (bin_start + k) & 0xFFFF
    word |= (d & 0xFFFF) << 16
    word |= (value & MAP_VALUE_MASK) << 32
    word |= (statistic & MAP_VALUE_MASK) << 48
    word |= (rotation & angle.RECORD_ROTATION_FIELD) << angle.RECORD_ROTATION_SHIFT
    return word


def records(result: Detection, bin_start: int) -> list:
    """Return the records of the detection table in order."""
    return [
        record(bin_start, k, result.resolved(k, d), int(result.value[k, d]), int(result.statistic[k, d]),
               result.cell_rotation(k, d))
        for k, d in result.table
    ]


def unpack_record(word: int) -> dict:
    """Split a record into its fields, the angle fields and ROTATION included."""
    fields = {
        "range_bin": word & 0xFFFF,
        "doppler_bin": (word >> 16) & 0xFFFF,
        "value": (word >> 32) & 0xFFFF,
        "statistic": (word >> 48) & 0xFFFF,
    }
    fields.update(angle.unpack_angle(word))
    fields["rotation"] = word >> angle.RECORD_ROTATION_SHIFT & angle.RECORD_ROTATION_FIELD
    fields["rest"] = word >> (angle.RECORD_ROTATION_SHIFT + angle.ROTATION_WIDTH)
    return fields


@dataclass
class HeaderFlags:
    """Per-frame events that the list header reports."""

    aborted: bool = False
    write_error: bool = False
    read_error: bool = False
    ecc_double: bool = False
    dropped_chirps: int = 0
    fft_overflow: bool = False
    blanked: int = 0


def header(frame_number: int, count: int, overflow: int, flags: HeaderFlags = None) -> int:
    """Pack the list header."""
    flags = flags or HeaderFlags()
    if not 0 <= count <= MAX_DETECTIONS:
        raise ValueError(f"detection count {count} out of range")
    word = frame_number & 0xFFFFFFFF
    word |= count << 32
    word |= int(overflow > 0) << 48
    word |= int(flags.aborted) << 49
    word |= int(flags.write_error) << 50
    word |= int(flags.read_error) << 51
    word |= int(flags.ecc_double) << 52
    word |= int(flags.dropped_chirps > 0) << 53
    word |= int(flags.fft_overflow) << 54
    word |= int(flags.blanked > 0) << 55
    word |= (flags.dropped_chirps & 0xFFFFFFFF) << 64
    word |= (overflow & 0xFFFFFFFF) << 96
    word |= min(flags.blanked, 0xFFFFFFFF) << 128
    return word


# ---------------------------------------------------------------------------
# Cell stream of the range pass


def cell_stream(result: Detection) -> list:
    """Return the CFAR cells (k, d, value, statistic, detected, last) in pass order."""
    bins, loops = result.value.shape
    cells = []
    for d in range(loops):
        for k in range(bins):
            cells.append(
                (
                    k,
                    d,
                    int(result.value[k, d]),
                    int(result.statistic[k, d]),
                    bool(result.detected[k, d]),
                    d == loops - 1 and k == bins - 1,
                )
            )
    return cells


def ddm_cell_stream(result: Detection) -> list:
    """Return the CFAR cells of a DDM map (k, j, value, statistic, rotation, detected, last) in pass order."""
    return [(k, d, value, statistic, result.cell_rotation(k, d), detected, last)
            for k, d, value, statistic, detected, last in cell_stream(result)]
