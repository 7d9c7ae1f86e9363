"""Doppler-division MIMO model"""

from dataclasses import dataclass

import numpy as np

from . import angle
from . import detection as det
from . import ingest

MAX_TX = 12
MAX_LOG_BANDS = 4
MIN_LOG_BANDS = 1
BAND_WIDTH = 4
BAND_MASK = (1 << BAND_WIDTH) - 1
ROTATION_WIDTH = 4
MIN_FOLDED_BINS = 8
MAX_FOLDED_CELLS = 65536
FOLD_WIDTH = 40

# Register addresses and fields
REG_DDM_CTRL = 0x180
REG_DDM_BANDS_LO = 0x184
REG_DDM_BANDS_HI = 0x188
CTRL_ENABLE = 1 << 0
CTRL_LOG_BANDS_SHIFT = 4
CTRL_LOG_BANDS_MASK = 0x7
CTRL_TX_COUNT_SHIFT = 8
CTRL_TX_COUNT_MASK = 0xF
CTRL_RESET = 0x0000_0120
BANDS_PER_WORD = 8

# Refusal texts
REFUSE_LOG_BANDS = "DDM LOG_BANDS outside 1 to 4"
REFUSE_TX_COUNT = "DDM TX_COUNT outside 1 to 12"
REFUSE_TX_BELOW = "DDM TX_COUNT not below M"
REFUSE_BAND_RANGE = "DDM band entry M or above"
REFUSE_BAND_REPEAT = "DDM band entries repeated"
REFUSE_FOLDED_BINS = "DDM L / M below 8"
REFUSE_SYMMETRIC = "DDM occupancy mask equals a rotation"
REFUSE_GROUPS = "G x GROUP_COUNT differs from L"
REFUSE_CELLS = "K x L / M exceeds 65,536"
REFUSE_GUARD = "Doppler GUARD leaves no training cell"


@dataclass(frozen=True)
class DdmProfile:
    """DDM fields of a frame descriptor, reset values by default."""

    log_bands: int = 2
    tx_count: int = 1
    bands: tuple = (0,) * MAX_TX
    enable: bool = True

    def __post_init__(self):
        bands = tuple(int(band) for band in self.bands)
        if len(bands) > MAX_TX:
            raise ValueError(f"{len(bands)} band entries, at most {MAX_TX}")
        object.__setattr__(self, "bands", bands + (0,) * (MAX_TX - len(bands)))

    @property
    def bands_count(self) -> int:
        """Return M."""
        return 1 << self.log_bands

    @property
    def occupied(self) -> list[int]:
        """Return the bands of the transmitters t below T, sorted."""
        return sorted(self.bands[:self.tx_count])

    @property
    def occupancy(self) -> int:
        """Return the M-bit occupancy mask O."""
        mask = 0
        for band in self.bands[:self.tx_count]:
            if band < self.bands_count:
                mask |= 1 << band
        return mask

    def folded_bins(self, loops: int) -> int:
        """Return Ld = L / M."""
        return loops >> self.log_bands

    def resolved_bin(self, j: int, rotation: int, loops: int) -> int:
        """Return r = j + s* x Ld."""
        return int(j) + int(rotation) * self.folded_bins(loops)

    def transmitter_bins(self, resolved: int, loops: int) -> list[int]:
        """Return d[t] of every transmitter t below T for a detection at resolved bin r."""
        folded = self.folded_bins(loops)
        j, rotation = resolved % folded, resolved // folded
        return [j + ((rotation + band) % self.bands_count) * folded for band in self.bands[:self.tx_count]]

    def empty_mask(self) -> np.ndarray:
        """Return empty[s, n], set when band n is empty at rotation s."""
        bands = self.bands_count
        occupied = set(self.bands[:self.tx_count])
        return np.array([[((n - s) % bands) not in occupied for n in range(bands)] for s in range(bands)], dtype=bool)

    # registers

    def ctrl_word(self) -> int:
        return (int(self.enable) * CTRL_ENABLE | (self.log_bands & CTRL_LOG_BANDS_MASK) << CTRL_LOG_BANDS_SHIFT
                | (self.tx_count & CTRL_TX_COUNT_MASK) << CTRL_TX_COUNT_SHIFT)

    def bands_words(self) -> tuple[int, int]:
        """Return DDM_BANDS_LO and DDM_BANDS_HI."""
        low = high = 0
        for t, band in enumerate(self.bands):
            if t < BANDS_PER_WORD:
                low |= (band & BAND_MASK) << (BAND_WIDTH * t)
            else:
                high |= (band & BAND_MASK) << (BAND_WIDTH * (t - BANDS_PER_WORD))
        return low, high

    def registers(self) -> list[tuple[int, int]]:
        """Return the shadow register writes of the DDM fields."""
        low, high = self.bands_words()
        return [(REG_DDM_CTRL, self.ctrl_word()), (REG_DDM_BANDS_LO, low), (REG_DDM_BANDS_HI, high)]

    @classmethod
    def from_registers(cls, ctrl: int, low: int, high: int) -> "DdmProfile":
        bands = [(low >> (BAND_WIDTH * t)) & BAND_MASK for t in range(BANDS_PER_WORD)]
        bands += [(high >> (BAND_WIDTH * t)) & BAND_MASK for t in range(MAX_TX - BANDS_PER_WORD)]
        return cls(log_bands=ctrl >> CTRL_LOG_BANDS_SHIFT & CTRL_LOG_BANDS_MASK,
                   tx_count=ctrl >> CTRL_TX_COUNT_SHIFT & CTRL_TX_COUNT_MASK, bands=tuple(bands),
                   enable=bool(ctrl & CTRL_ENABLE))


TDM = DdmProfile(enable=False)


def rotate_mask(mask: int, step: int, width: int) -> int:
    """Rotate a width-bit word left by step bits."""
    whole = (1 << width) - 1
    step %= width
    return ((mask << step) | (mask >> (width - step))) & whole


# ---------------------------------------------------------------------------
# Profile limits


def ddm_refusals(profile: DdmProfile, log_loops: int, bin_count: int, doppler_guard: int, group_chirps=None,
                 group_count=None) -> list[str]:
    """Return the DDM limits that a set with ENABLE set breaks, empty when it is taken.

    The G x GROUP_COUNT rule is checked only when both group fields are given,
    and the Doppler window rule only when doppler_guard is not None.
    """
    problems = []
    m, tx_count = profile.log_bands, profile.tx_count
    bands = 1 << m
    loops = 1 << log_loops
    folded = loops >> m

    # field ranges
    if not MIN_LOG_BANDS <= m <= MAX_LOG_BANDS:
        problems.append(REFUSE_LOG_BANDS)
    if not 1 <= tx_count <= MAX_TX:
        problems.append(REFUSE_TX_COUNT)
    if tx_count >= bands:
        problems.append(REFUSE_TX_BELOW)

    # band table
    entries = profile.bands[:tx_count]
    if any(band >= bands for band in entries):
        problems.append(REFUSE_BAND_RANGE)
    if len(set(entries)) != len(entries):
        problems.append(REFUSE_BAND_REPEAT)
    if folded < MIN_FOLDED_BINS:
        problems.append(REFUSE_FOLDED_BINS)
    mask = profile.occupancy
    if any(rotate_mask(mask, step, bands) == mask for step in range(1, bands)):
        problems.append(REFUSE_SYMMETRIC)

    # frame shape
    if group_chirps is not None and group_count is not None and group_chirps * group_count != loops:
        problems.append(REFUSE_GROUPS)
    if bin_count * folded > MAX_FOLDED_CELLS:
        problems.append(REFUSE_CELLS)
    if doppler_guard is not None and doppler_guard >= det.doppler_reach(folded):
        problems.append(REFUSE_GUARD)
    return problems


# ---------------------------------------------------------------------------
# Band resolution


def fold_cell(totals_of_cell, profile: DdmProfile):
    """Fold the M totals P[n] of one cell into (map value, s*, scores)."""
    totals = [int(total) for total in totals_of_cell]
    bands = profile.bands_count
    if len(totals) != bands:
        raise ValueError(f"need {bands} totals, got {len(totals)}")
    occupied = set(profile.bands[:profile.tx_count])

    # score each rotation by its empty bands
    scores = [sum(totals[n] for n in range(bands) if (n - s) % bands not in occupied) for s in range(bands)]
    rotation = min(range(bands), key=lambda s: (scores[s], s))

    # convert the occupied sum
    total = sum(totals)
    if total >> FOLD_WIDTH:
        raise ValueError("folded sum exceeds 40 bits")
    value = det.log2_q88(total - scores[rotation], FOLD_WIDTH)
    return value, rotation, scores


def fold_read_order(profile: DdmProfile, loops: int) -> list[int]:
    """Return the Doppler bins d of a range bin's totals in the order the fold engine takes them."""
    folded = profile.folded_bins(loops)
    return [j + n * folded for j in range(folded) for n in range(profile.bands_count)]


def fold_scores(acc, profile: DdmProfile) -> np.ndarray:
    """Return score[k, s, j] of every folded cell of acc[k, d]."""
    acc = np.asarray(acc, dtype=np.int64)
    bins, loops = acc.shape
    bands = profile.bands_count
    folded = loops // bands
    totals = acc.reshape(bins, bands, folded)
    empty = profile.empty_mask().astype(np.int64)
    return np.einsum("sn,knj->ksj", empty, totals)


def fold_map(acc, profile: DdmProfile):
    """Fold acc[k, d] of K x L totals into the map value and s* of K x Ld cells."""
    acc = np.asarray(acc, dtype=np.int64)
    bins, loops = acc.shape
    bands = profile.bands_count
    folded = loops // bands
    if folded * bands != loops:
        raise ValueError(f"L = {loops} is not a multiple of M = {bands}")
    scores = fold_scores(acc, profile)

    # lowest s of the smallest score
    rotation = np.argmin(scores, axis=1)
    total = acc.reshape(bins, bands, folded).sum(axis=1)
    if (total >> FOLD_WIDTH).any():
        raise ValueError("folded sum exceeds 40 bits")
    least = np.take_along_axis(scores, rotation[:, None, :], axis=1)[:, 0, :]
    value = det.log2_q88(total - least, FOLD_WIDTH)
    return np.asarray(value, dtype=np.int64), rotation.astype(np.int64)


def resolved_bin(j: int, rotation: int, profile: DdmProfile, loops: int) -> int:
    """Return r = j + s* x Ld."""
    return profile.resolved_bin(j, rotation, loops)


def transmitter_bins(resolved: int, profile: DdmProfile, loops: int) -> list[int]:
    """Return d[t] of every transmitter t below T for a detection at resolved bin r."""
    return profile.transmitter_bins(resolved, loops)


# ---------------------------------------------------------------------------
# Detection on the folded map


def resolved_map(rotation, loops: int) -> np.ndarray:
    """Return r(k, j) of every folded cell."""
    rotation = np.asarray(rotation, dtype=np.int64)
    folded = rotation.shape[1]
    if folded * (int(rotation.max(initial=0)) + 1) > loops:
        raise ValueError("rotation beyond L / Ld")
    return np.arange(folded, dtype=np.int64)[None, :] + rotation * folded


def detect_ddm(value, rotation, settings: det.CfarSettings, profile: DdmProfile, loops: int) -> det.Detection:
    """Run the CFAR and peak pass over a folded map [k, j] with its rotations."""
    value = np.asarray(value, dtype=np.int64)
    rotation = np.asarray(rotation, dtype=np.int64)
    if value.shape != rotation.shape or value.shape[1] != profile.folded_bins(loops):
        raise ValueError(f"map {value.shape} and rotation {rotation.shape} do not have L / M = "
                         f"{profile.folded_bins(loops)} columns")
    range_bits, doppler_bits, detected, statistic, count = det.cfar(value, settings)
    peak = det.peak_mask(value, detected, resolved_map(rotation, loops), loops)
    peaks = det.peak_list(peak)
    return det.Detection(
        value=value,
        statistic=statistic,
        training=count,
        range_pass=range_bits,
        doppler_pass=doppler_bits,
        detected=detected,
        peak=peak,
        peaks=peaks,
        table=peaks[:det.MAX_DETECTIONS],
        overflow=max(0, len(peaks) - det.MAX_DETECTIONS),
        rotation=rotation,
        loops=loops,
    )


# ---------------------------------------------------------------------------
# Float check of band resolution


@dataclass
class FloatResolution:
    """Band resolution of float powers: log2 of the occupied sum, s*, r and the tie margin per folded cell."""

    log2_occupied: np.ndarray
    rotation: np.ndarray
    resolved: np.ndarray
    scores: np.ndarray
    margin: np.ndarray


def float_resolution(powers, profile: DdmProfile) -> FloatResolution:
    """Resolve the bands of float powers[k, d] in float64, with no fixed point.

    The margin of a cell is the gap between its two smallest scores over the
    sum of its M powers, so a margin near 0 marks a near tie.
    """
    powers = np.asarray(powers, dtype=np.float64)
    bins, loops = powers.shape
    bands = profile.bands_count
    folded = loops // bands
    totals = powers.reshape(bins, bands, folded)
    empty = profile.empty_mask().astype(np.float64)
    scores = np.einsum("sn,knj->ksj", empty, totals)

    # smallest score and its gap to the next
    rotation = np.argmin(scores, axis=1)
    ordered = np.sort(scores, axis=1)
    total = totals.sum(axis=1)
    with np.errstate(divide="ignore", invalid="ignore"):
        margin = np.where(total > 0, (ordered[:, 1, :] - ordered[:, 0, :]) / total, 0.0)
        occupied = total - ordered[:, 0, :]
        log2_occupied = np.where(occupied > 0, np.log2(np.where(occupied > 0, occupied, 1.0)), -np.inf)
    resolved = np.arange(folded)[None, :] + rotation * folded
    return FloatResolution(log2_occupied, rotation, resolved, scores, margin)


# ---------------------------------------------------------------------------
# Front-end scenes


@dataclass
class DdmTarget:
    """Point target at kept range bin k and Doppler bin d of 0 to L - 1, as the TDM scenes give them."""

    k: int
    d: int
    snr_db: float
    range_offset: float = 0.0
    doppler_offset: float = 0.0
    azimuth: int | None = None
    azimuth_offset: float = 0.0
    elevation: float = 0.0


def window_float(table, size: int) -> np.ndarray:
    """Return a window of a size as floats, ones without a table."""
    if table is None:
        return np.ones(size)
    index = np.arange(size)
    return np.asarray(table, dtype=np.float64)[np.minimum(index, size - 1 - index)] / det.WINDOW_UNITY


def window_gain(weights, offset: float) -> float:
    """Return the power gain of a tone offset from its bin over the noise gain of the window."""
    n = np.arange(len(weights))
    coherent = abs(np.sum(weights * np.exp(2j * np.pi * offset * n / len(weights)))) ** 2
    return float(coherent / np.sum(weights**2))


def copy_amplitude(profile, target, noise: float, range_table=None, doppler_table=None) -> float:
    """Return the tone amplitude of one transmitter's copy per lane for the target's SNR.

    The SNR is the power of one copy in its range-Doppler cell over the noise
    power of that cell, per channel, as the TDM scenes define it.
    """
    gain = window_gain(window_float(range_table, profile.points), target.range_offset)
    gain *= window_gain(window_float(doppler_table, profile.loops), target.doppler_offset)
    return float(np.sqrt(10 ** (target.snr_db / 10) * 2 * noise**2 / gain))


def virtual_positions(array_map, channels: int) -> list[tuple[int, int]]:
    """Return (azimuth position, row) of each virtual channel, (0, 0) where the entry is disabled."""
    positions = []
    for word in list(array_map)[:channels]:
        enable, azimuth, row = angle.array_map_entry(word)
        positions.append((azimuth, row) if enable else (0, 0))
    return positions


def scene_chirps(rng, profile, targets, noise: float = 300.0, dc: int = 2000, array_map=None, range_table=None,
                 doppler_table=None, spacing: int = 8):
    """Return the L chirps of a DDM frame with point targets.

    Every transmitter t below T sends every chirp, so each target gives T
    copies whose Doppler phase advances by (d + offset) / L plus b[t] / M
    turns per chirp. With an array map, copy t on lane rank r carries the
    steering phase of virtual channel v = t x R + r. Without one every copy
    and lane has a random phase. The TX-slot input of each chirp is random,
    because a DDM frame ignores it.
    """
    ddm = profile.ddm
    points, loops, lanes = profile.points, profile.loops, ingest.NUM_LANES
    ranks = ingest.lane_ranks(profile.lane_mask)
    rx_count, tx_count, bands = len(ranks), ddm.tx_count, ddm.bands_count
    channels = tx_count * rx_count
    lane_dc = rng.integers(-dc, dc + 1, (2, lanes))
    phases = rng.uniform(0, 2 * np.pi, (len(targets), channels))
    if array_map is not None:
        positions = virtual_positions(array_map, channels)
        for index, target in enumerate(targets):
            azimuth = (target.azimuth + target.azimuth_offset) / (1 << profile.azimuth_log_size)
            elevation = target.elevation / (1 << profile.elevation_log_size)
            phases[index] = phases[index, 0] + np.array(
                [2 * np.pi * (azimuth * column + elevation * row) for column, row in positions])
    amplitudes = [copy_amplitude(profile, target, noise, range_table, doppler_table) for target in targets]
    n = np.arange(points)
    chirps = []
    for loop in range(loops):
        signal = rng.normal(0, noise, (lanes, points)) + 1j * rng.normal(0, noise, (lanes, points))
        signal += lane_dc[0][:, None] + 1j * lane_dc[1][:, None]

        # add every copy of every target
        for index, target in enumerate(targets):
            cycles = (profile.bin_start + target.k + target.range_offset) / points
            for t in range(tx_count):
                turns = (target.d + target.doppler_offset) / loops * loop + ddm.bands[t] * loop / bands
                for rank, lane in enumerate(ranks):
                    phase = 2 * np.pi * (cycles * n + turns) + phases[index, t * rx_count + rank]
                    signal[lane] += amplitudes[index] * np.exp(1j * phase)
        parts = [np.clip(np.rint(part), -30000, 30000).astype(np.int64) for part in (signal.real, signal.imag)]
        gaps = np.concatenate([[rng.integers(2, 6)], rng.integers(spacing, spacing + 4, points - 1)])
        chirps.append(ingest.Chirp(tx_slot=int(rng.integers(0, MAX_TX)), i=parts[0], q=parts[1],
                                   gaps=gaps.astype(np.int64)))
    return chirps


def random_targets(rng, profile, count: int, snr_db=(18.0, 24.0), margin: int = 2, spacing: int = 3,
                   offset: float = 0.5, angle: bool = False) -> list[DdmTarget]:
    """Pick targets over the whole Doppler span that the fold keeps apart.

    Two targets closer than spacing bins in range are kept spacing folded
    bins apart as well, so no two share a folded cell or its neighbours.
    """
    folded = profile.ddm.folded_bins(profile.loops)
    targets = []
    while len(targets) < count:
        k = int(rng.integers(margin, profile.bin_count - margin))
        d = int(rng.integers(0, profile.loops))
        if any(abs(k - other.k) < spacing and min((d - other.d) % folded, (other.d - d) % folded) < spacing
               for other in targets):
            continue
        target = DdmTarget(k, d, float(rng.uniform(*snr_db)), float(rng.uniform(-offset, offset)),
                           float(rng.uniform(-offset, offset)))
        if angle:
            target.azimuth = int(rng.integers(0, 1 << profile.azimuth_log_size))
            target.azimuth_offset = float(rng.uniform(-offset, offset))
            target.elevation = float(rng.uniform(0, 1 << profile.elevation_log_size))
        targets.append(target)
    return targets
