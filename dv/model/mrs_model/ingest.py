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
BLANK_RAMP = 3
BLANK_FAR = BLANK_RAMP + 1

# Shift of rhe(d, s) by distance to the nearest burst sample, None for zero
BLANK_SHIFTS = {1: 3, 2: 2, 3: 1}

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
    from the previous valid to valid j, so gaps[0] is 0 when the first valid
    comes with the chirp-start. lead is the number of cycles from the last
    fe_valid before the chirp-start, whatever it belonged to, to the
    chirp-start. It is None when no valid has come since reset, or when the
    last one came too long ago to matter.
    """

    tx_slot: int
    i: np.ndarray
    q: np.ndarray
    gaps: np.ndarray
    tail: int = 32
    lead: int | None = None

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
    blanked: int = 0
    # conditioned 16-bit samples per stored lane, in rank order
    y_i: np.ndarray | None = None
    y_q: np.ndarray | None = None


def lane_ranks(mask: int, lanes: int = NUM_LANES) -> list[int]:
    """Return the stored lanes in rank order.

    An ingest built with fewer lanes ignores the mask bits at and above its
    lane count.
    """
    return [lane for lane in range(lanes) if mask >> lane & 1]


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


def window(difference, weights) -> np.ndarray:
    """Range window and saturation of one part."""
    weighted = rhe(np.asarray(difference, dtype=np.int64) * weights, WINDOW_FRAC_BITS)
    value, _ = sat(weighted, SAMPLE_WIDTH)
    return value


def condition(raw, mean, weights) -> np.ndarray:
    """DC removal, pass-through blanking and window of one part."""
    raw = np.asarray(raw, dtype=np.int64)
    mean = np.asarray(mean, dtype=np.int64)
    return window(raw - mean[..., None], weights)


def burst_distance(burst) -> np.ndarray:
    """Return the distance of every sample to the nearest burst sample of its row, at most BLANK_FAR."""
    burst = np.asarray(burst, dtype=bool)
    distance = np.full(burst.shape, BLANK_FAR, dtype=np.int64)
    points = burst.shape[-1]
    for step in range(BLANK_RAMP, -1, -1):
        near = np.zeros(burst.shape, dtype=bool)
        near[..., :points - step] |= burst[..., step:]
        near[..., step:] |= burst[..., :points - step]
        distance[near] = step
    return distance


def blank(d_i, d_q, threshold: int):
    """Interference blanking of DC-removed parts, rows of one chirp and lane.

    Returns the blanked I and Q and the mask of samples whose value changed.
    """
    d_i = np.asarray(d_i, dtype=np.int64)
    d_q = np.asarray(d_q, dtype=np.int64)
    burst = np.maximum(np.abs(d_i), np.abs(d_q)) > threshold
    distance = burst_distance(burst)
    b_i = d_i.copy()
    b_q = d_q.copy()
    b_i[distance == 0] = 0
    b_q[distance == 0] = 0
    for step, shift in BLANK_SHIFTS.items():
        ramp = distance == step
        b_i[ramp] = rhe(d_i[ramp], shift)
        b_q[ramp] = rhe(d_q[ramp], shift)
    changed = (b_i != d_i) | (b_q != d_q)
    return b_i, b_q, changed


def valid_spacing(chirp: "Chirp", n_points: int) -> np.ndarray:
    """Return the cycles from the valid before each of the chirp's valids up to the Nth or its cut.

    The first valid is spaced from the last valid before the chirp-start, and
    counts as far from it when the chirp has no lead.
    """
    spacing = np.asarray(chirp.gaps[:n_points], dtype=np.int64).copy()
    if spacing.size:
        spacing[0] = MIN_VALID_SPACING if chirp.lead is None else chirp.lead + spacing[0]
    return spacing


def first_close_valid(chirp: "Chirp", n_points: int) -> int | None:
    """Return the index of the first of the chirp's valids up to the Nth that came too soon, or None."""
    close = np.flatnonzero(valid_spacing(chirp, n_points) < MIN_VALID_SPACING)
    return int(close[0]) if close.size else None


class IngestModel:
    """Lane state and chirp classification of the ingest.

    The mean of every lane follows every chirp that reaches its Nth valid,
    stored or not. The first valid of a chirp is spaced from the last valid
    before its chirp-start, which the chirp's lead gives. A chirp-start that the block ignores (outside a frame or
    beyond T x L) is given no position and does not touch the means. A
    dropped chirp records every cause that applies to it, and only a stored
    chirp counts blanked samples. Every chirp given a position marks its TX
    slot below T for the rest of its loop, stored or not, so the chirps of a
    frame must be taken in position order.
    """

    def __init__(self, lanes: int = NUM_LANES):
        self.lanes = lanes
        self.mean_i = np.zeros(NUM_LANES, dtype=np.int64)
        self.mean_q = np.zeros(NUM_LANES, dtype=np.int64)
        self.loop_slots: set[int] = set()

    def reset(self):
        self.mean_i[:] = 0
        self.mean_q[:] = 0
        self.loop_slots.clear()

    def take(self, chirp: Chirp, position: int, profile, table, no_buffer: bool = False) -> ChirpFate:
        """Classify a chirp at a position and condition its stored lanes."""
        n_points = 1 << profile.log_size
        ddm = getattr(profile, "ddm_enabled", False)
        slots = 1 if ddm else profile.tx_slots
        fate = ChirpFate(
            position=position,
            loop=position // slots,
            tx_slot=0 if ddm else chirp.tx_slot,
            stored=False,
        )

        zero = np.zeros(NUM_LANES, dtype=np.int64)
        mean_i = self.mean_i if profile.dc_enable else zero
        mean_q = self.mean_q if profile.dc_enable else zero
        ranks = lane_ranks(profile.lane_mask, self.lanes)
        taken = min(chirp.valids, n_points)
        d_i = chirp.i[:, :taken].astype(np.int64) - mean_i[:, None]
        d_q = chirp.q[:, :taken].astype(np.int64) - mean_q[:, None]
        if profile.blank_enable:
            b_i, b_q, changed = blank(d_i, d_q, profile.blank_threshold)
        else:
            b_i, b_q, changed = d_i, d_q, np.zeros(d_i.shape, dtype=bool)

        # Find the drop causes of the chirp itself, a loop's first position clearing its slots
        if position % slots == 0:
            self.loop_slots.clear()
        if no_buffer:
            fate.causes.add(CAUSE_NO_BUFFER)
        # A DDM frame ignores the TX-slot input, so every chirp is its own loop.
        if not ddm:
            if chirp.tx_slot >= slots or chirp.tx_slot in self.loop_slots:
                fate.causes.add(CAUSE_TX_SLOT)
            else:
                self.loop_slots.add(chirp.tx_slot)
        if first_close_valid(chirp, n_points) is not None:
            fate.causes.add(CAUSE_SPACING)

        # Leave the means alone for a chirp cut off before its Nth valid
        if chirp.valids < n_points:
            fate.causes.add(CAUSE_SHORT)
            return fate

        # Condition with the old means, then update them
        raw_i = chirp.i[:, :n_points].astype(np.int64)
        raw_q = chirp.q[:, :n_points].astype(np.int64)
        weights = window_weights(table, n_points, profile.range_window_enable)
        y_i = window(b_i, weights)
        y_q = window(b_q, weights)
        self.mean_i = chirp_mean(raw_i, profile.log_size)
        self.mean_q = chirp_mean(raw_q, profile.log_size)

        fate.extra_samples = chirp.valids - n_points
        if fate.causes:
            return fate

        fate.stored = True
        fate.blanked = int(changed[ranks].sum())
        fate.y_i = y_i[ranks]
        fate.y_q = y_q[ranks]
        return fate


def groups(positions: int, group_chirps: int) -> list[range]:
    """Split a frame's positions into chirp groups, one per buffer half."""
    return [range(start, min(start + group_chirps, positions)) for start in range(0, positions, group_chirps)]
