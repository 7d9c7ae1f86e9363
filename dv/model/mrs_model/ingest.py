"""Sample ingest model"""

from dataclasses import dataclass, field

import numpy as np

from .fixed import rhe, sat

NUM_LANES = 16
SAMPLE_WIDTH = 16
WINDOW_FRAC_BITS = 17
WINDOW_UNITY = 1 << WINDOW_FRAC_BITS
WINDOW_ENTRIES = 2048
MIN_VALID_SPACING = 8

# Drop causes, bit positions of DROP_CAUSE
CAUSE_NO_BUFFER = 0
CAUSE_SHORT = 1
CAUSE_TX_SLOT = 2
CAUSE_SPACING = 3
CAUSE_MISSING = 4


@dataclass
class Chirp:
    """One chirp as the front end delivers it.

    i and q hold one row per lane and one column per valid, including valids
    beyond N. gaps[j] is the number of cycles from the chirp-start (j = 0) or
    from the previous valid to valid j.
    """

    tx_slot: int
    i: np.ndarray
    q: np.ndarray
    gaps: np.ndarray
    tail: int = 32

    @property
    def valids(self) -> int:
        return self.i.shape[1]


@dataclass
class ChirpFate:
    """What the ingest does with one chirp of a frame."""

    position: int
    loop: int
    tx_slot: int
    stored: bool
    causes: set = field(default_factory=set)
    extra_samples: int = 0
    # conditioned 16-bit samples per stored lane, in rank order
    y_i: np.ndarray | None = None
    y_q: np.ndarray | None = None


def lane_ranks(mask: int) -> list[int]:
    """Return the stored lanes in rank order."""
    return [lane for lane in range(NUM_LANES) if mask >> lane & 1]


def window_index(n_points: int) -> np.ndarray:
    """Return the table index of every sample of an N-point chirp."""
    n = np.arange(n_points, dtype=np.int64)
    return np.minimum(n, n_points - 1 - n)


def window_weights(table, n_points: int, enable: bool) -> np.ndarray:
    """Return w[n] for every sample, unity when the window is off."""
    if not enable:
        return np.full(n_points, WINDOW_UNITY, dtype=np.int64)
    table = np.asarray(table, dtype=np.int64)
    return table[window_index(n_points)]


def chirp_mean(raw: np.ndarray, log_size: int) -> np.ndarray:
    """Return the per-lane mean of N raw samples, rhe(sum, n)."""
    total = np.asarray(raw, dtype=np.int64).sum(axis=-1)
    return rhe(total, log_size)


def condition(raw, mean, weights) -> np.ndarray:
    """DC removal, pass-through blanking and window of one part."""
    raw = np.asarray(raw, dtype=np.int64)
    mean = np.asarray(mean, dtype=np.int64)
    difference = raw - mean[..., None]
    weighted = rhe(difference * weights, WINDOW_FRAC_BITS)
    value, _ = sat(weighted, SAMPLE_WIDTH)
    return value


def min_gap(chirp: Chirp, n_points: int) -> int:
    """Return the smallest spacing between two of the chirp's counted valids."""
    counted = chirp.gaps[1:n_points]
    return int(counted.min()) if counted.size else MIN_VALID_SPACING


class IngestModel:
    """Lane state and chirp classification of the ingest.

    The mean of every lane follows every chirp that reaches its Nth valid,
    stored or not. A chirp-start that the block ignores (outside a frame or
    beyond T x L) is given no position and does not touch the means.
    """

    def __init__(self):
        self.mean_i = np.zeros(NUM_LANES, dtype=np.int64)
        self.mean_q = np.zeros(NUM_LANES, dtype=np.int64)

    def reset(self):
        self.mean_i[:] = 0
        self.mean_q[:] = 0

    def take(self, chirp: Chirp, position: int, profile, table, no_buffer: bool = False) -> ChirpFate:
        """Classify a chirp at a position and condition its stored lanes."""
        n_points = 1 << profile.log_size
        fate = ChirpFate(
            position=position,
            loop=position // profile.tx_slots,
            tx_slot=chirp.tx_slot,
            stored=False,
        )

        # Leave the means alone for a chirp cut off before its Nth valid
        if chirp.valids < n_points:
            fate.causes.add(CAUSE_SHORT)
            return fate

        # Condition with the old means, then update them
        raw_i = chirp.i[:, :n_points].astype(np.int64)
        raw_q = chirp.q[:, :n_points].astype(np.int64)
        zero = np.zeros(NUM_LANES, dtype=np.int64)
        mean_i = self.mean_i if profile.dc_enable else zero
        mean_q = self.mean_q if profile.dc_enable else zero
        weights = window_weights(table, n_points, profile.range_window_enable)
        y_i = condition(raw_i, mean_i, weights)
        y_q = condition(raw_q, mean_q, weights)
        self.mean_i = chirp_mean(raw_i, profile.log_size)
        self.mean_q = chirp_mean(raw_q, profile.log_size)

        # Find the drop causes of the chirp itself
        if no_buffer:
            fate.causes.add(CAUSE_NO_BUFFER)
        if chirp.tx_slot >= profile.tx_slots:
            fate.causes.add(CAUSE_TX_SLOT)
        if min_gap(chirp, n_points) < MIN_VALID_SPACING:
            fate.causes.add(CAUSE_SPACING)
        fate.extra_samples = chirp.valids - n_points
        if fate.causes:
            return fate

        ranks = lane_ranks(profile.lane_mask)
        fate.stored = True
        fate.y_i = y_i[ranks]
        fate.y_q = y_q[ranks]
        return fate


def groups(positions: int, group_chirps: int) -> list[range]:
    """Split a frame's positions into chirp groups, one per buffer half."""
    return [range(start, min(start + group_chirps, positions)) for start in range(0, positions, group_chirps)]
