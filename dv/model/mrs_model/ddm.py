"""Doppler-division MIMO model"""

from dataclasses import dataclass, field

import numpy as np

from . import detection as det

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

    The G x GROUP_COUNT rule is checked only when both group fields are given.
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
    if doppler_guard >= det.doppler_reach(folded):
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
    return int(j) + int(rotation) * profile.folded_bins(loops)


def transmitter_bins(resolved: int, profile: DdmProfile, loops: int) -> list[int]:
    """Return d[t] of every transmitter t below T for a detection at resolved bin r."""
    folded = profile.folded_bins(loops)
    bands = profile.bands_count
    j, rotation = resolved % folded, resolved // folded
    return [j + ((rotation + band) % bands) * folded for band in profile.bands[:profile.tx_count]]
