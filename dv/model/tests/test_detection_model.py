"""Detection model checks"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import detection as det  # noqa: E402
from mrs_model import frame  # noqa: E402
from mrs_model import range_path as rp  # noqa: E402

CA = det.MODE_CELL_AVERAGE
OS = det.MODE_ORDERED_STATISTIC


def naive_statistic(cells, mode, rank):
    """Reduce a plain list of training cells, or None when it is empty."""
    if not cells:
        return None
    if mode == CA:
        return (sum(cells) * det.RECIPROCAL[len(cells)]) >> 16
    ordered = sorted(cells)
    return ordered[min(rank, len(ordered)) - 1]


def naive_detect(value, settings):
    """Cell-by-cell CFAR and peak rule, written from the text."""
    bins, loops = value.shape
    rw, dw = settings.range_window, settings.doppler_window
    detected = np.zeros(value.shape, dtype=bool)
    statistic = np.zeros(value.shape, dtype=np.int64)
    for k in range(bins):
        for d in range(loops):
            cells = []
            for j in range(1, rw.train + 1):
                for near in (k - rw.guard - j, k + rw.guard + j):
                    if 0 <= near < bins:
                        cells.append(int(value[near, d]))
            stat = naive_statistic(cells, settings.mode, rw.rank)
            range_ok = stat is not None and value[k, d] > stat + rw.offset
            statistic[k, d] = 0 if stat is None else stat
            cells = []
            per_side = min(dw.guard + dw.train, (loops - 1) // 2) - dw.guard
            for j in range(dw.guard + 1, dw.guard + per_side + 1):
                cells.append(int(value[k, (d - j) % loops]))
                cells.append(int(value[k, (d + j) % loops]))
            stat = naive_statistic(cells, settings.mode, dw.rank)
            doppler_ok = value[k, d] > stat + dw.offset
            detected[k, d] = range_ok and (doppler_ok or not settings.doppler_enable)
    peaks = []
    for d in range(loops):
        for k in range(bins):
            if not detected[k, d]:
                continue
            me = d * bins + k
            best = True
            for step_k in (-1, 0, 1):
                for step_d in (-1, 0, 1):
                    near_k, near_d = k + step_k, (d + step_d) % loops
                    if (step_k, step_d) == (0, 0) or not 0 <= near_k < bins:
                        continue
                    other = near_d * bins + near_k
                    if other < me and not value[k, d] > value[near_k, near_d]:
                        best = False
                    if other > me and not value[k, d] >= value[near_k, near_d]:
                        best = False
            if best:
                peaks.append((k, d))
    return detected, statistic, peaks


# ---------------------------------------------------------------------------
# Map value


def test_log2_of_zero_and_powers_of_two():
    assert det.log2_q88(0) == 0
    for exponent in range(det.ACC_WIDTH):
        assert det.log2_q88(1 << exponent) == 256 * exponent, exponent
    print(f"log2 checked at 0 and 2**0 to 2**{det.ACC_WIDTH - 1}")


def test_log2_hand_values():
    # 3 = 1.5 * 2**1, log2(1.5) * 256 = 149.75
    assert det.log2_q88(3) == 256 + 150
    # 2**39 - 1 keeps the largest fraction
    assert det.log2_q88((1 << 39) - 1) == 38 * 256 + 255
    # 257 * 2 has mantissa 1 below the leading one at bit 9
    assert det.log2_q88(514) == 9 * 256 + det.LOG2_FRACTION[1]
    assert det.LOG2_FRACTION[0] == 0
    assert det.LOG2_FRACTION[128] == 150
    assert det.LOG2_FRACTION[255] == 255
    with pytest.raises(ValueError):
        det.log2_q88(1 << 39)


def test_log2_table_rounding():
    for m in range(256):
        exact = 256 * math.log2(1 + m / 256)
        assert abs(det.LOG2_FRACTION[m] - exact) <= 0.5 + 1e-9, m
    values = det.log2_q88(np.arange(1, 1 << 14, dtype=np.int64))
    assert (np.diff(values) >= 0).all(), "map value must not fall as power rises"


def test_reciprocal_values():
    assert det.RECIPROCAL[1] == 65536
    assert det.RECIPROCAL[2] == 32768
    assert det.RECIPROCAL[3] == 21845
    assert det.RECIPROCAL[6] == 10923
    assert det.RECIPROCAL[7] == 9362
    assert det.RECIPROCAL[64] == 1024
    assert len(det.RECIPROCAL) == 65


def test_integrate_and_power():
    i = np.array([[[-32768, 3], [1, 0]]])
    q = np.array([[[-32768, 4], [0, 0]]])
    assert det.power(-32768, -32768) == 1 << 31
    acc = det.integrate(i, q)
    assert acc.tolist() == [[(1 << 31) + 1, 25]]
    assert det.detection_map(i, q).tolist() == [[31 * 256, 4 * 256 + det.LOG2_FRACTION[144]]]


# ---------------------------------------------------------------------------
# CFAR by hand


def flat_map(bins=16, loops=16, level=100):
    return np.full((bins, loops), level, dtype=np.int64)


def test_range_pass_edge_cell_average():
    value = flat_map()
    value[2, 5] = 300
    value[3, 5] = 500
    window = det.Window(train=2, guard=1, rank=1, offset=10)
    bits, statistic, count = det.range_pass(value, window, CA)

    # k = 0 uses only k' = 2 and 3
    assert count[0, 5] == 2
    assert statistic[0, 5] == ((300 + 500) * 32768) >> 16
    # k = 1 uses k' = 3 and 4
    assert count[1, 5] == 2 and statistic[1, 5] == (500 + 100) // 2
    # k = 15 uses k' = 13 and 12
    assert count[15, 5] == 2 and statistic[15, 5] == 100
    # k = 4 uses 1, 2 on the left and 6, 7 on the right
    assert count[4, 5] == 4 and statistic[4, 5] == (100 + 300 + 100 + 100) // 4
    # k = 13 has 3 training cells, (100 * 3) * 21845 >> 16 = 99
    assert count[14, 0] == 2 and count[13, 0] == 3 and statistic[13, 0] == 99
    # k = 2 uses k' = 0, 4 and 5, so 300 > 99 + 10
    assert count[2, 5] == 3 and statistic[2, 5] == 99
    assert bits[3, 5] and bits[2, 5] and not bits[4, 5]


def test_range_pass_edge_ordered_statistic():
    value = flat_map()
    value[:, 0] = np.arange(16) * 10
    window = det.Window(train=2, guard=0, rank=3, offset=0)
    bits, statistic, count = det.range_pass(value, window, OS)

    # k = 0 sees 10, 20 only, so RANK 3 takes the largest
    assert count[0, 0] == 2 and statistic[0, 0] == 20
    # k = 5 sees 30, 40, 60, 70, the third smallest is 60
    assert count[5, 0] == 4 and statistic[5, 0] == 60
    # k = 15 sees 130, 140
    assert statistic[15, 0] == 140
    assert bits[15, 0] and not bits[5, 0]


def test_doppler_pass_wraps():
    value = flat_map()
    value[4, 14] = 700
    value[4, 13] = 300
    window = det.Window(train=2, guard=1, rank=4, offset=0)

    # d = 0 uses 13, 14 and 2, 3
    _, statistic, _ = det.doppler_pass(value, window, CA)
    assert statistic[4, 0] == (300 + 700 + 100 + 100) // 4
    _, statistic, _ = det.doppler_pass(value, window, OS)
    assert statistic[4, 0] == 700
    _, statistic, _ = det.doppler_pass(value, det.Window(train=2, guard=1, rank=1, offset=0), OS)
    assert statistic[4, 0] == 100


def test_rank_limit():
    # RANK runs from 1 to 2 x TRAIN, and 64 fills the 7-bit field at bits 22:16
    for train, rank, allowed in ((32, 64, True), (32, 65, False), (32, 0, False), (1, 2, True), (1, 3, False),
                                 (20, 40, True), (20, 41, False)):
        window = det.Window(train=train, guard=1, rank=rank, offset=0)
        if allowed:
            window.check()
        else:
            with pytest.raises(ValueError):
                window.check()
    assert frame.window_register(det.Window(train=32, guard=8, rank=64, offset=0)) == 0x0040_0820
    refused = frame.FrameProfile(cfar=det.CfarSettings(range_window=det.Window(train=32, guard=1, rank=65)))
    assert refused.violations() == ["RANK 65 out of range"]
    taken = frame.FrameProfile(cfar=det.CfarSettings(range_window=det.Window(train=32, guard=1, rank=64),
                                                     doppler_window=det.Window(train=32, guard=1, rank=64)))
    assert taken.violations() == []


def test_doppler_window_wider_than_loops():
    rng = np.random.default_rng(3)
    value = rng.integers(0, 5000, (16, 32))

    # L = 32 reaches 15 bins, so GUARD 8 and TRAIN 32 keep the offsets 9 to 15 on each side
    window = det.Window(train=32, guard=8, rank=64, offset=0)
    _, average, count = det.doppler_pass(value, window, CA)
    _, largest, _ = det.doppler_pass(value, window, OS)
    assert (count == 14).all()
    for d in range(32):
        columns = [(d + sign * j) % 32 for sign in (-1, 1) for j in range(9, 16)]
        cells = value[:, columns]
        assert (average[:, d] == (cells.sum(axis=1) * det.RECIPROCAL[14]) >> 16).all(), d
        assert (largest[:, d] == cells.max(axis=1)).all(), d


# ---------------------------------------------------------------------------
# Cyclic Doppler window


def spec_per_side(guard, train, loops):
    """TD of the detection chapter, section CFAR."""
    return min(guard + train, (loops - 1) // 2) - guard


def doppler_cells_seen(loops, guard, train):
    """Recover the training cells of every d from the ordered statistic at each RANK.

    Column d holds the value 100 + d, so the RANK-th smallest names one column.
    """
    value = (100 + np.arange(loops, dtype=np.int64))[None, :]
    ranks = []
    for rank in range(1, 2 * train + 1):
        _, statistic, count = det.doppler_pass(value, det.Window(train, guard, rank, 0), OS)
        ranks.append(statistic[0])
    return np.array(ranks).T - 100, count[0]


@pytest.mark.parametrize("loops", [8, 16, 32, 64, 128])
def test_doppler_cells_counted_once(loops):
    """GUARD 0 to 8 with TRAIN from 1 to 32, against the offsets of the detection chapter."""
    checked = 0
    for guard in range(det.MAX_GUARD + 1):
        for train in (1, 2, 5, 7, 8, 23, 24, det.MAX_TRAIN):
            per_side = spec_per_side(guard, train, loops)
            if per_side < 1:
                continue
            seen, count = doppler_cells_seen(loops, guard, train)
            assert (count == 2 * per_side).all(), (loops, guard, train)
            for d in range(loops):
                n = 2 * per_side
                used = seen[d, :n].tolist()

                # every cell once, none of the cell under test or its guard cells
                assert len(set(used)) == n, (loops, guard, train, d, used)
                near = {(d + step) % loops for step in range(-guard, guard + 1)}
                assert not near & set(used), (loops, guard, train, d, used)
                wanted = {(d + sign * j) % loops for sign in (-1, 1) for j in range(guard + 1, guard + per_side + 1)}
                assert set(used) == wanted, (loops, guard, train, d)

                # RANK above n takes the largest
                assert (seen[d, n:] == max(used)).all(), (loops, guard, train, d)
            checked += 1

            # the average takes the same n
            value = (100 + np.arange(loops, dtype=np.int64))[None, :]
            _, average, _ = det.doppler_pass(value, det.Window(train, guard, 1, 0), CA)
            sums = (seen[:, :2 * per_side] + 100).sum(axis=1)
            expected = ((sums * det.RECIPROCAL[2 * per_side]) >> 16).tolist()
            assert average[0].tolist() == expected, (loops, guard, train)
    print(f"L = {loops}: {checked} Doppler windows, each cell counted once, no guard cell or cell under test")
    assert checked


# Maps of 8 Doppler bins check the rule only, because a TDM frame has 16 loops or more
@pytest.mark.parametrize("loops, guard, train, count", [
    # GUARD 8 and TRAIN 32
    (8, 8, 32, None),
    (16, 8, 32, None),
    (32, 8, 32, 14),
    (64, 8, 32, 46),
    (128, 8, 32, 64),
    # the last GUARD with a training cell, and the first without
    (8, 2, 32, 2),
    (8, 3, 1, None),
    (16, 6, 32, 2),
    (16, 7, 1, None),
    (16, 0, 32, 14),
    (16, 2, 8, 10),
    # small windows as before
    (8, 1, 2, 4),
    (8, 0, 3, 6),
    (16, 2, 5, 10),
    (16, 1, 6, 12),
    (32, 2, 8, 16),
    (32, 8, 7, 14),
])
def test_doppler_training_count(loops, guard, train, count):
    rng = np.random.default_rng(loops + guard + train)
    value = rng.integers(0, 4000, (3, loops))
    window = det.Window(train, guard, 2 * train, 0)
    if count is None:
        with pytest.raises(ValueError):
            det.doppler_pass(value, window, CA)
        print(f"L = {loops}, GUARD {guard}, TRAIN {train}: no training cell")
        return
    for mode in (CA, OS):
        _, _, seen = det.doppler_pass(value, window, mode)
        assert (seen == count).all(), (mode, seen)
    print(f"L = {loops}, GUARD {guard}, TRAIN {train}: n = {count}")


@pytest.mark.parametrize("mode", [CA, OS])
def test_target_not_in_own_statistic(mode):
    # L = 16, GUARD 1 and TRAIN 32 once reached the cell under test at offsets 16 and 32
    value = flat_map(bins=4, loops=16, level=1000)
    value[2, 5] = 6000
    value[2, 4] = value[2, 6] = 5000
    settings = det.CfarSettings(
        mode=mode,
        doppler_enable=True,
        range_window=det.Window(train=1, guard=0, rank=1, offset=0x300),
        doppler_window=det.Window(train=32, guard=1, rank=64, offset=0x300),
    )
    _, statistic, count = det.doppler_pass(value, settings.doppler_window, mode)
    flat = (12 * 1000 * det.RECIPROCAL[12]) >> 16 if mode == CA else 1000
    assert count[2, 5] == 12 and statistic[2, 5] == flat
    result = det.detect(value, settings)
    assert result.doppler_pass[2, 5] and result.detected[2, 5]
    assert result.peaks == [(2, 5)]


def test_doppler_window_refusal():
    def profile(log_loops, guard, train=det.MAX_TRAIN, **fields):
        doppler = det.Window(train=train, guard=guard, rank=2 * train)
        return frame.FrameProfile(log_loops=log_loops, bin_count=64, group_chirps=16, group_count=3 << log_loops >> 4,
                                  cfar=det.CfarSettings(doppler_window=doppler), **fields)

    # refused at L = 16 with GUARD 7 or 8, whatever POST_ENABLE and DOPPLER_ENABLE hold
    for guard in (7, 8):
        assert profile(4, guard).violations() == ["Doppler GUARD leaves no training cell"], guard
        assert profile(4, guard, train=1).violations() == ["Doppler GUARD leaves no training cell"], guard
        assert profile(4, guard, post_enable=False).violations() == ["Doppler GUARD leaves no training cell"]
        off = profile(4, guard)
        off.cfar.doppler_enable = False
        assert off.violations() == ["Doppler GUARD leaves no training cell"]
        with pytest.raises(ValueError):
            det.detect(flat_map(), off.cfar)

    # taken with a training cell left, and never for the range window
    assert profile(4, 6).violations() == []
    for log_loops in range(5, 10):
        assert profile(log_loops, det.MAX_GUARD).violations() == [], log_loops
    wide_range = profile(4, 2)
    wide_range.cfar.range_window = det.Window(train=32, guard=8, rank=64)
    assert wide_range.violations() == []

    # the frame-start keeps the previous profile and flags the error
    model = rp.RangePathModel()
    kept = profile(5, 8)
    model.commit(kept)
    model.frame_start()
    model.commit(profile(4, 8))
    result = model.frame_start()
    assert result.profile == kept
    assert model.counters["config_errors"] == 1
    assert model.irq_status & rp.IRQ_CONFIG_ERROR
    print("GUARD 7 and 8 at L = 16 refused, GUARD 6 at L = 16 and GUARD 8 at L = 32 to 512 taken")


def test_threshold_is_strict_and_offset_adds():
    value = flat_map(level=0)
    value[8, 8] = 0x300
    settings = det.CfarSettings(
        mode=CA,
        doppler_enable=True,
        range_window=det.Window(train=4, guard=1, rank=1, offset=0x300),
        doppler_window=det.Window(train=4, guard=1, rank=1, offset=0x2FF),
    )
    result = det.detect(value, settings)
    assert not result.detected[8, 8], "equal to the threshold must not pass"
    assert result.doppler_pass[8, 8]
    settings.range_window.offset = 0x2FF
    result = det.detect(value, settings)
    assert result.detected[8, 8]
    assert result.peaks == [(8, 8)]


def test_doppler_enable_gates_detection():
    value = flat_map(level=1000)
    value[:, 3] = 2000
    settings = det.CfarSettings(
        mode=CA,
        doppler_enable=False,
        range_window=det.Window(train=2, guard=0, rank=1, offset=1),
        doppler_window=det.Window(train=2, guard=0, rank=1, offset=300),
    )

    # a ridge along k is flat in range, so nothing passes the range pass
    # Note that 3 training cells average one below a flat level, hence offset 1.
    assert not det.detect(value, settings).detected.any()
    value[6, 9] = 1500
    assert det.detect(value, settings).detected[6, 9]
    settings.doppler_enable = True
    assert det.detect(value, settings).detected[6, 9]
    value[6, 8] = 1500
    value[6, 10] = 1500
    assert not det.detect(value, settings).detected[6, 9]


# ---------------------------------------------------------------------------
# Peak rule


def all_detected(value):
    return np.ones(value.shape, dtype=bool)


def test_plateau_gives_first_cell():
    value = flat_map(level=10)
    value[5:7, 3:5] = 90
    peak = det.peak_mask(value, all_detected(value))
    plateau = [(k, d) for k, d in det.peak_list(peak) if value[k, d] == 90]
    assert plateau == [(5, 3)]


def test_plateau_across_doppler_wrap():
    value = flat_map(level=10)
    value[9, 15] = 90
    value[9, 0] = 90
    peaks = det.peak_list(det.peak_mask(value, all_detected(value)))
    assert [(k, d) for k, d in peaks if value[k, d] == 90] == [(9, 0)]


def test_undetected_neighbour_still_counts():
    value = flat_map(level=10)
    value[3, 7] = 50
    value[4, 8] = 60
    detected = np.zeros(value.shape, dtype=bool)
    detected[3, 7] = True
    assert det.peak_list(det.peak_mask(value, detected)) == []
    value[4, 8] = 50
    assert det.peak_list(det.peak_mask(value, detected)) == [(3, 7)]


def test_edge_rows_have_no_outside_neighbours():
    value = flat_map(level=10)
    value[0, 4] = 70
    value[15, 4] = 70
    detected = np.zeros(value.shape, dtype=bool)
    detected[0, 4] = detected[15, 4] = True
    assert det.peak_list(det.peak_mask(value, detected)) == [(0, 4), (15, 4)]


@pytest.mark.parametrize("mode", [CA, OS])
def test_model_matches_naive_rule(mode):
    rng = np.random.default_rng(11 + mode)
    for trial in range(6):
        bins, loops = 16 * int(rng.integers(1, 3)), 16 << int(rng.integers(0, 2))
        value = rng.integers(2000, 2400, (bins, loops))
        value[rng.integers(0, bins, 5), rng.integers(0, loops, 5)] += 600
        train = int(rng.integers(1, 12)) if trial < 4 else det.MAX_TRAIN

        # keep the Doppler GUARD below floor((L - 1) / 2), as the commit check does
        doppler_guard = int(rng.integers(0, min(det.MAX_GUARD + 1, (loops - 1) // 2)))
        settings = det.CfarSettings(
            mode=mode,
            doppler_enable=bool(trial % 2),
            range_window=det.Window(train, int(rng.integers(0, 9)), int(rng.integers(1, 2 * train + 1)), 40),
            doppler_window=det.Window(train, doppler_guard, int(rng.integers(1, 2 * train + 1)), 40),
        )
        detected, statistic, peaks = naive_detect(value, settings)
        result = det.detect(value, settings)
        assert (result.detected == detected).all(), trial
        assert (result.statistic == statistic).all(), trial
        assert result.peaks == peaks, trial
        print(f"mode {mode} trial {trial}: {bins} x {loops}, Doppler GUARD {doppler_guard} TRAIN {train}, "
              f"{len(peaks)} peaks agree")


# ---------------------------------------------------------------------------
# Doppler input, records and header


def test_doppler_input_window_and_missing_chirps():
    loops = 16
    table = np.arange(loops // 2) * 1000 + 65536
    weights = det.doppler_weights(table, loops, True)
    assert weights[0] == weights[loops - 1] == 65536
    assert weights[7] == weights[8] == 65536 + 7000
    assert (det.doppler_weights(table, loops, False) == det.WINDOW_UNITY).all()

    # 2 TX slots of 2 lanes, chirp (t = 1, l = 3) missing
    cube_i = np.full((1, 4, loops), 1001)
    cube_q = np.full((1, 4, loops), -32768)
    stored = np.ones((2, loops), dtype=bool)
    stored[1, 3] = False
    read_ok = np.ones((1, 4, loops), dtype=bool)
    read_ok[0, 0, 5] = False
    y_i, y_q = det.doppler_input(cube_i, cube_q, weights, stored, 2, read_ok)
    assert y_i[0, 0, 0] == 500 and y_q[0, 0, 0] == -16384
    assert y_i[0, 2, 3] == 0 and y_i[0, 3, 3] == 0 and y_i[0, 1, 3] != 0
    assert y_i[0, 0, 5] == 0 and y_q[0, 0, 5] == 0
    # -32768 * 1.5 clamps
    weights[1] = 3 << 16
    y_i, y_q = det.doppler_input(cube_i, cube_q, weights, stored, 2)
    # 1501.5 rounds to the even 1502
    assert y_i[0, 0, 1] == 1502 and y_q[0, 0, 1] == -32768


def test_record_and_header_bits():
    word = det.record(100, 5, 17, 0x1234, 0x0ABC)
    assert word == 105 | 17 << 16 | 0x1234 << 32 | 0x0ABC << 48
    assert det.unpack_record(word)["rest"] == 0
    flags = det.HeaderFlags(read_error=True, dropped_chirps=3)
    head = det.header(7, 4096, 12, flags)
    assert head & 0xFFFFFFFF == 7
    assert (head >> 32) & 0x1FFF == 4096
    # overflow 48, read error 51, chirps dropped 53
    assert (head >> 48) & 0x7F == 0b0101001
    assert (head >> 64) & 0xFFFFFFFF == 3
    assert (head >> 96) & 0xFFFFFFFF == 12
    assert head >> 128 == 0
    assert det.header(1, 0, 0) == 1


def test_table_truncates_at_limit():
    value = np.zeros((64, 512), dtype=np.int64)

    # a grid of isolated maxima gives 8,192 peaks
    value[0::2, 0::2] = 100
    settings = det.CfarSettings(
        mode=OS,
        doppler_enable=False,
        range_window=det.Window(train=1, guard=0, rank=1, offset=0),
        doppler_window=det.Window(train=1, guard=0, rank=1, offset=0),
    )
    result = det.detect(value, settings)
    assert len(result.peaks) == 32 * 256
    assert result.table == result.peaks[: det.MAX_DETECTIONS]
    assert len(result.table) == det.MAX_DETECTIONS
    assert result.overflow == len(result.peaks) - det.MAX_DETECTIONS > 0
    print(f"{len(result.peaks)} peaks, {result.overflow} beyond the table")


# ---------------------------------------------------------------------------
# Point target


@pytest.mark.parametrize("mode", [CA, OS])
def test_point_target_in_noise(mode):
    rng = np.random.default_rng(5 + mode)
    bins, channels, loops = 32, 8, 32
    target_k, target_d = 19, 11
    table = np.rint(65536 * (1 - np.cos(2 * np.pi * (np.arange(loops // 2) + 0.5) / loops))).astype(np.int64)

    # noise everywhere, one on-bin target
    sigma = 200.0
    cube_i = np.rint(rng.normal(0, sigma, (bins, channels, loops))).astype(np.int64)
    cube_q = np.rint(rng.normal(0, sigma, (bins, channels, loops))).astype(np.int64)
    phase = 2 * np.pi * target_d * np.arange(loops) / loops + rng.uniform(0, 2 * np.pi, channels)[:, None]
    cube_i[target_k] += np.rint(3000 * np.cos(phase)).astype(np.int64)
    cube_q[target_k] += np.rint(3000 * np.sin(phase)).astype(np.int64)

    # Doppler pass and map
    stored = np.ones((2, loops), dtype=bool)
    weights = det.doppler_weights(table, loops, True)
    formed_i, formed_q = det.doppler_input(cube_i, cube_q, weights, stored, 4)
    out_i, out_q, overflow = det.doppler_output(formed_i, formed_q, [0] * 7, 0)
    assert not overflow.any()
    value = det.detection_map(out_i, out_q)

    # detect
    settings = det.CfarSettings(
        mode=mode,
        doppler_enable=True,
        range_window=det.Window(train=8, guard=2, rank=12, offset=0x300),
        doppler_window=det.Window(train=8, guard=2, rank=12, offset=0x300),
    )
    result = det.detect(value, settings)
    near = [(k, d) for k, d in result.peaks if abs(k - target_k) <= 1 and min((d - target_d) % loops, (target_d - d) % loops) <= 1]
    print(f"mode {mode}: peaks {result.peaks}, target at {(target_k, target_d)}")
    assert len(near) == 1, result.peaks
    assert len(result.peaks) <= 2
    words = det.records(result, 40)
    fields = det.unpack_record(words[result.peaks.index(near[0])])
    assert fields["range_bin"] == 40 + near[0][0] and fields["doppler_bin"] == near[0][1]
