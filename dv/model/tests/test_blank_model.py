"""Interference blanking model checks"""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import detection as det  # noqa: E402
from mrs_model import frame as fm  # noqa: E402
from mrs_model import ingest  # noqa: E402
from mrs_model.fixed import rhe  # noqa: E402
from mrs_model.range_path import Profile, RangePathModel  # noqa: E402

SPACING = 8


def reference_blank(d_i, d_q, threshold):
    """Sample-by-sample blanking, written from the table of gains with exact rational rounding."""
    points = len(d_i)
    bursts = [m for m in range(points) if max(abs(int(d_i[m])), abs(int(d_q[m]))) > threshold]
    out_i, out_q, changed = [], [], []
    for n in range(points):
        distance = min((abs(n - m) for m in bursts), default=4)
        values = []
        for d in (int(d_i[n]), int(d_q[n])):
            if distance == 0:
                values.append(0)
            elif distance <= 3:
                divisor = 1 << (4 - distance)
                quotient, remainder = divmod(d, divisor)
                if 2 * remainder > divisor or (2 * remainder == divisor and quotient % 2):
                    quotient += 1
                values.append(quotient)
            else:
                values.append(d)
        out_i.append(values[0])
        out_q.append(values[1])
        changed.append(values[0] != int(d_i[n]) or values[1] != int(d_q[n]))
    return out_i, out_q, changed


def check_against_reference(d_i, d_q, threshold):
    b_i, b_q, changed = ingest.blank(np.array([d_i]), np.array([d_q]), threshold)
    ref_i, ref_q, ref_changed = reference_blank(d_i, d_q, threshold)
    assert list(b_i[0]) == ref_i
    assert list(b_q[0]) == ref_q
    assert list(changed[0]) == ref_changed
    return b_i[0], b_q[0], changed[0]


def test_no_burst_passes():
    print("a chirp under the threshold passes unchanged")
    d = np.arange(-40, 40) * 100
    b_i, b_q, changed = ingest.blank(np.array([d]), np.array([-d]), 4000)
    assert (b_i[0] == d).all() and (b_q[0] == -d).all() and not changed.any()


def test_single_burst_ramp():
    print("one burst sample: zero, then gains 1/8, 1/4 and 1/2 on each side")
    d = np.full(20, 1000, dtype=np.int64)
    d[10] = 5000
    b_i, _, changed = check_against_reference(d, np.zeros(20, dtype=np.int64), 4999)
    assert list(b_i[6:15]) == [1000, 500, 250, 125, 0, 125, 250, 500, 1000]
    assert changed.sum() == 7


def test_threshold_is_strict():
    print("a part equal to the threshold is no burst, one above it is")
    d = np.zeros(16, dtype=np.int64)
    d[5] = -300
    _, _, changed = ingest.blank(np.array([d]), np.array([np.zeros(16)]), 300)
    assert not changed.any()
    _, _, changed = ingest.blank(np.array([d]), np.array([np.zeros(16)]), 299)
    assert changed[0, 5]
    full = np.full(16, -65535, dtype=np.int64)
    _, _, changed = ingest.blank(np.array([full]), np.array([full]), 65535)
    assert not changed.any()


def test_either_part_triggers():
    print("a burst in Q alone blanks I as well")
    d_i = np.full(12, 77, dtype=np.int64)
    d_q = np.zeros(12, dtype=np.int64)
    d_q[6] = 9000
    b_i, b_q, _ = check_against_reference(d_i, d_q, 8000)
    assert b_i[6] == 0 and b_q[6] == 0


def test_edges_and_overlap():
    print("bursts at both ends ramp inward only, and close bursts take the smaller gain")
    points = 32
    d_i = np.full(points, -999, dtype=np.int64)
    d_q = np.full(points, 333, dtype=np.int64)
    for n in (0, 14, 19, points - 1):
        d_i[n] = 20000
    b_i, _, _ = check_against_reference(d_i, d_q, 10000)
    assert b_i[0] == 0 and b_i[points - 1] == 0
    assert b_i[1] == rhe(-999, 3) and b_i[points - 2] == rhe(-999, 3)

    # Samples 15 to 18 lie between bursts 5 apart
    assert b_i[16] == rhe(-999, 2) and b_i[17] == rhe(-999, 2)
    assert b_i[15] == rhe(-999, 3) and b_i[18] == rhe(-999, 3)


def test_zero_samples_not_counted():
    print("a ramp sample whose parts are both 0 is not counted")
    d = np.zeros(12, dtype=np.int64)
    d[6] = 30000
    d[4] = 1
    _, _, changed = check_against_reference(d, np.zeros(12, dtype=np.int64), 100)
    assert changed.sum() == 2 and changed[6] and changed[4]


def test_random_against_reference():
    print("random chirps with bursts against the sample-by-sample reference")
    rng = np.random.default_rng(5)
    for _ in range(200):
        points = int(rng.choice([8, 16, 64]))
        d_i = rng.integers(-3000, 3001, points)
        d_q = rng.integers(-3000, 3001, points)
        for n in rng.integers(0, points, int(rng.integers(0, 5))):
            d_i[n] = int(rng.choice([-1, 1])) * int(rng.integers(4000, 65536))
        threshold = int(rng.integers(2500, 4500))
        check_against_reference(d_i, d_q, threshold)


def blank_profile(**fields):
    base = Profile(lane_mask=0b0110, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                   group_chirps=16, group_count=1, range_out_shift=0, dc_enable=False,
                   range_window_enable=False, blank_enable=True, blank_threshold=1000, post_enable=False,
                   range_cube_bases=(0x1000, 0x2000, 0x3000))
    return replace(base, **fields)


def burst_chirp(points, burst_at, valids=None, gaps=None, tx_slot=0):
    valids = points if valids is None else valids
    i = np.full((ingest.NUM_LANES, valids), 100, dtype=np.int64)
    q = np.full((ingest.NUM_LANES, valids), -100, dtype=np.int64)
    for n in burst_at:
        i[:, n] = 5000
    gaps = np.full(valids, SPACING, dtype=np.int64) if gaps is None else np.asarray(gaps, dtype=np.int64)
    return ingest.Chirp(tx_slot=tx_slot, i=i, q=q, gaps=gaps)


def test_stored_chirp_counts_stored_lanes():
    print("a stored chirp counts the blanked samples of its stored lanes only")
    fate = ingest.IngestModel().take(burst_chirp(16, [8]), 0, blank_profile(), None)
    assert fate.stored and fate.blanked == 2 * 7
    assert list(fate.y_i[0][4:13]) == [100, 50, 25, 12, 0, 12, 25, 50, 100]


def test_dropped_chirps_count_nothing():
    print("a chirp dropped for any cause counts none of its blanked samples")
    profile = blank_profile()

    # Burst at 5 with 7 valids: samples 0 to 3 are written, 2 and 3 are ramps
    fate = ingest.IngestModel().take(burst_chirp(16, [5], valids=7), 0, profile, None)
    assert fate.causes == {ingest.CAUSE_SHORT} and fate.blanked == 0

    # Valid 9 comes too soon: samples 0 to 5 are written, 2 to 5 are ramps or the burst
    gaps = [4] + [SPACING] * 8 + [3] + [SPACING] * 6
    fate = ingest.IngestModel().take(burst_chirp(16, [5], gaps=gaps), 0, profile, None)
    assert fate.causes == {ingest.CAUSE_SPACING} and fate.blanked == 0

    fate = ingest.IngestModel().take(burst_chirp(16, [5]), 0, profile, None, no_buffer=True)
    assert fate.causes == {ingest.CAUSE_NO_BUFFER} and fate.blanked == 0
    fate = ingest.IngestModel().take(burst_chirp(16, [5], tx_slot=1), 0, profile, None)
    assert fate.causes == {ingest.CAUSE_TX_SLOT} and fate.blanked == 0

    print("the same chirp stored counts its ramps and burst")
    fate = ingest.IngestModel().take(burst_chirp(16, [5]), 0, profile, None)
    assert fate.stored and fate.blanked == 2 * 7


def test_disabled_blanking_is_identity():
    print("with BLANK_ENABLE at 0 nothing is blanked and the samples match the plain path")
    profile = blank_profile(blank_enable=False)
    fate = ingest.IngestModel().take(burst_chirp(16, [3, 9]), 0, profile, None)
    assert fate.blanked == 0 and fate.y_i[0][3] == 5000


def test_frame_count_and_header():
    print("the frame count reaches BLANKED_SAMPLES and header bits 55 and 159:128")
    profile = blank_profile()
    model = RangePathModel()
    model.commit(profile)
    model.frame_start()
    for loop in range(profile.positions):
        model.chirp(burst_chirp(16, [loop % 16]))
    frame = model.frames[0]
    expected = sum(fate.blanked for fate in frame.fates)
    assert frame.blanked == expected == model.counters["blanked_samples"] > 0
    word = det.header(0, 0, 0, det.HeaderFlags(blanked=frame.blanked))
    fields = fm.unpack_header(word)
    assert fields["blanked"] == 1 and fields["blanked_count"] == expected and fields["rest"] == 0
    assert fm.unpack_header(det.header(0, 0, 0))["blanked"] == 0
    saturated = fm.unpack_header(det.header(0, 0, 0, det.HeaderFlags(blanked=1 << 33)))
    assert saturated["blanked_count"] == 0xFFFFFFFF and saturated["rest"] == 0


def test_threshold_register():
    print("BLANK_THRESHOLD sits in INGEST_CTRL bits 31:16")
    profile = blank_profile(blank_threshold=0xABCD)
    value = dict(profile.registers())[0x120]
    assert value >> 16 == 0xABCD and value & 0x8
