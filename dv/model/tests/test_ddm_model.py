"""DDM model checks"""

import dataclasses
import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import angle, ddm  # noqa: E402
from mrs_model import detection as det  # noqa: E402
from mrs_model import frame as fm  # noqa: E402
from mrs_model import range_path as rp  # noqa: E402

UNITY = 1 << angle.CALIBRATION_FRAC_BITS
IDENTITY = [angle.calibration_word(UNITY, 0)] * angle.MAX_CHANNELS
CUBE_BASES = (0x10_0000, 0x20_0000, 0x30_0000)
DOPPLER_BASE = 0x40_0000
LIST_BASES = (0x50_0000, 0x51_0000)
IMAGE_WORDS = 0x60_0000 // 4

# Near-tie margin of the float check: ties within it may resolve either way
TIE_MARGIN = 1e-9

# The map value keeps 8 bits below the leading one and rounds the table entry,
# so it lies within log2(1 + 1/256) plus half an LSB of the exact log2.
VALUE_BOUND = math.log2(1 + 1 / 256) + 0.5 / 256


def band_table(*bands):
    return tuple(bands) + (0,) * (ddm.MAX_TX - len(bands))


def map_value(total: int) -> int:
    """Q8.8 log2 of an unsigned sum, written from the text of the NCI rule."""
    if total == 0:
        return 0
    e = total.bit_length() - 1
    m = (total >> (e - 8) if e >= 8 else total << (8 - e)) & 0xFF
    return 256 * e + min(255, math.floor(256 * math.log2(1 + m / 256) + 0.5))


def naive_fold(totals, bands, tx_count, band_list):
    """Return (value, s*, scores) of one cell, loop by loop from the rule."""
    occupied = set(band_list[:tx_count])
    scores = []
    for s in range(bands):
        scores.append(sum(totals[n] for n in range(bands) if (n - s) % bands not in occupied))
    best = 0
    for s in range(1, bands):
        if scores[s] < scores[best]:
            best = s
    return map_value(sum(totals) - scores[best]), best, scores


def ddm_frame_profile(**fields):
    base = dict(lane_mask=0xF, log_size=6, tx_slots=3, log_loops=6, bin_count=32, group_chirps=16, group_count=4,
                range_window_enable=False, doppler_window_enable=False, range_cube_bases=CUBE_BASES,
                doppler_cube_base=DOPPLER_BASE, list_bases=LIST_BASES,
                cfar=det.CfarSettings(doppler_window=det.Window(train=4, guard=1)),
                ddm=ddm.DdmProfile(2, 3, band_table(0, 1, 2)))
    base.update(fields)
    return fm.FrameProfile(**base)


def run_frame(profile, chirps, angle_tables=None):
    """Run one frame through the range path and post-processing models."""
    model = rp.RangePathModel()
    model.commit(profile)
    frame = model.frame_start()
    fates = [model.chirp(chirp) for chirp in chirps]
    image = np.zeros(IMAGE_WORDS, dtype=np.int64)
    fm.overlay_range(image, frame)
    return frame, fates, fm.post_process(frame, image, {}, angle_tables=angle_tables)


# ---------------------------------------------------------------------------
# Profile limits


ACCEPTED = ddm.DdmProfile(2, 3, band_table(0, 1, 2))

LIMIT_CASES = [
    ("m = 0", dict(profile=ddm.DdmProfile(0, 1, band_table(0))), ddm.REFUSE_LOG_BANDS),
    ("m = 5", dict(profile=ddm.DdmProfile(5, 3, band_table(0, 1, 2)), log_loops=9), ddm.REFUSE_LOG_BANDS),
    ("T = 0", dict(profile=ddm.DdmProfile(2, 0, band_table())), ddm.REFUSE_TX_COUNT),
    ("T = 13", dict(profile=ddm.DdmProfile(4, 13, band_table(*range(12)))), ddm.REFUSE_TX_COUNT),
    ("T = M", dict(profile=ddm.DdmProfile(2, 4, band_table(0, 1, 2, 3))), ddm.REFUSE_TX_BELOW),
    ("T above M", dict(profile=ddm.DdmProfile(1, 3, band_table(0, 1, 0))), ddm.REFUSE_TX_BELOW),
    ("band M", dict(profile=ddm.DdmProfile(2, 2, band_table(0, 4))), ddm.REFUSE_BAND_RANGE),
    ("repeated band", dict(profile=ddm.DdmProfile(3, 3, band_table(1, 4, 1))), ddm.REFUSE_BAND_REPEAT),
    ("L = 16 at M = 4", dict(log_loops=4, doppler_guard=0), ddm.REFUSE_FOLDED_BINS),
    ("b = (0, 2) at M = 4", dict(profile=ddm.DdmProfile(2, 2, band_table(0, 2))), ddm.REFUSE_SYMMETRIC),
    ("b = (0, 4) at M = 8", dict(profile=ddm.DdmProfile(3, 2, band_table(0, 4))), ddm.REFUSE_SYMMETRIC),
    ("b = (1, 3, 5, 7) at M = 8", dict(profile=ddm.DdmProfile(3, 4, band_table(1, 3, 5, 7))), ddm.REFUSE_SYMMETRIC),
    ("G x GROUP_COUNT = 3 L", dict(group_count=12), ddm.REFUSE_GROUPS),
    ("K x L / M above 65,536", dict(bin_count=4096, log_loops=7), ddm.REFUSE_CELLS),
    ("GUARD at floor((Ld - 1) / 2)", dict(log_loops=6, doppler_guard=7), ddm.REFUSE_GUARD),
]


def refusals(profile=ACCEPTED, log_loops=7, bin_count=256, doppler_guard=2, group_chirps=16, group_count=None):
    loops = 1 << log_loops
    group_count = loops // group_chirps if group_count is None else group_count
    return ddm.ddm_refusals(profile, log_loops, bin_count, doppler_guard, group_chirps, group_count)


@pytest.mark.parametrize("label, fields, reason", LIMIT_CASES, ids=[case[0] for case in LIMIT_CASES])
def test_limit_rule(label, fields, reason):
    print(f"{label}: refused for {reason}")
    assert reason in refusals(**fields)


def test_limits_accept():
    print("accepted sets at the edges of every rule")
    assert refusals() == []
    # L / M = 8 and GUARD one below floor(7 / 2)
    assert refusals(ddm.DdmProfile(4, 3, band_table(0, 1, 5)), log_loops=7, doppler_guard=2) == []
    # K x L / M = 65,536
    assert refusals(bin_count=4096, log_loops=8, profile=ddm.DdmProfile(4, 1, band_table(9))) == []
    # twelve transmitters at M = 16
    assert refusals(ddm.DdmProfile(4, 12, band_table(*range(12))), log_loops=8) == []
    # one transmitter at M = 2, and a band table whose rotations differ
    assert refusals(ddm.DdmProfile(1, 1, band_table(1)), log_loops=4, doppler_guard=0) == []
    assert refusals(ddm.DdmProfile(3, 3, band_table(0, 1, 3))) == []
    # entries at and above T are not checked
    assert refusals(ddm.DdmProfile(2, 2, (0, 1, 15, 15, 1, 0, 15, 15, 15, 15, 15, 15))) == []


def test_limits_frame_profile():
    print("DDM sets through the whole commit check")
    profile = ddm_frame_profile()
    assert profile.violations() == []

    # TX_SLOTS is ignored and T = 1 in the TDM rules
    assert dataclasses.replace(profile, tx_slots=0).violations() == []
    assert dataclasses.replace(profile, tx_slots=3, group_chirps=16, group_count=12).violations() == [ddm.REFUSE_GROUPS]

    # K x L = 131,072 passes at M = 4, and the TDM frame of the same shape is refused
    wide = ddm_frame_profile(log_size=12, bin_count=2048, log_loops=6, group_chirps=1, group_count=64)
    assert wide.violations() == []
    assert "K x L exceeds 65,536" in dataclasses.replace(wide, ddm=None, tx_slots=1).violations()

    # the Doppler window rule takes L / M
    tight = ddm_frame_profile(cfar=det.CfarSettings(doppler_window=det.Window(train=4, guard=7)))
    assert tight.violations() == [ddm.REFUSE_GUARD]
    assert dataclasses.replace(tight, ddm=None, tx_slots=1, group_count=4).violations() == []

    # DDM fields are not checked with ENABLE clear
    off = ddm_frame_profile(ddm=ddm.DdmProfile(0, 15, band_table(9, 9), enable=False), tx_slots=1)
    assert off.violations() == []


def test_refused_set_keeps_profile():
    print("a refused DDM set counts a configuration error and keeps the previous profile")
    model = rp.RangePathModel()
    good = ddm_frame_profile()
    model.commit(good)
    first = model.frame_start()
    assert first.profile.tx_slots == 1 and first.profile.channels == 4 and first.profile.ddm_enabled
    model.commit(ddm_frame_profile(ddm=ddm.DdmProfile(2, 2, band_table(0, 2))))
    second = model.frame_start()
    assert model.counters["config_errors"] == 1 and model.irq_status & rp.IRQ_CONFIG_ERROR
    assert second.profile == first.profile


def test_registers():
    print("DDM register words and the reset value")
    profile = ddm.DdmProfile(3, 5, band_table(1, 2, 4, 7, 0, 0, 0, 0, 6, 5, 3, 2))
    writes = dict(profile.registers())
    assert writes[ddm.REG_DDM_CTRL] == 1 | 3 << 4 | 5 << 8
    assert writes[ddm.REG_DDM_BANDS_LO] == 0x0000_7421
    assert writes[ddm.REG_DDM_BANDS_HI] == 0x2356
    assert ddm.DdmProfile.from_registers(*writes.values()) == profile
    reset = rp.reset_registers()
    assert reset[ddm.REG_DDM_CTRL] == 0x0000_0120
    assert ddm.DdmProfile.from_registers(reset[0x180], reset[0x184], reset[0x188]) == ddm.TDM
    assert ddm.TDM.log_bands == 2 and ddm.TDM.tx_count == 1


# ---------------------------------------------------------------------------
# Band resolution


def test_fold_hand_cases():
    print("fold of hand-worked cells")
    three = ddm.DdmProfile(2, 3, band_table(0, 1, 2))

    # band 3 empty at s = 0, so the score is P[3]
    value, rotation, scores = ddm.fold_cell([100, 200, 300, 5], three)
    assert scores == [5, 100, 200, 300] and rotation == 0
    assert value == 9 * 256 + 59

    # target in bands 2, 3, 0: rotation 2
    value, rotation, scores = ddm.fold_cell([400, 3, 500, 600], three)
    assert scores == [600, 400, 3, 500] and rotation == 2 and value == map_value(1500)

    # a tie picks the lowest s
    one = ddm.DdmProfile(2, 1, band_table(0))
    value, rotation, scores = ddm.fold_cell([7, 9, 9, 3], one)
    assert scores == [21, 19, 19, 25] and rotation == 1 and value == map_value(9)
    value, rotation, _ = ddm.fold_cell([4, 4, 4, 4], three)
    assert rotation == 0 and value == map_value(12)
    assert ddm.fold_cell([0, 0, 0, 0], three)[:2] == (0, 0)


def test_fold_two_and_sixteen_bands():
    print("fold at M = 2 and M = 16, the 40-bit sum included")
    two = ddm.DdmProfile(1, 1, band_table(1))
    value, rotation, scores = ddm.fold_cell([50, 2], two)
    assert scores == [50, 2] and rotation == 1 and value == map_value(50)
    assert ddm.fold_cell([2, 2], two)[1] == 0

    sixteen = ddm.DdmProfile(4, 3, band_table(0, 5, 6))
    totals = [1] * 16
    for n in (9, 14, 15):
        totals[n] = 1000
    value, rotation, scores = ddm.fold_cell(totals, sixteen)
    assert rotation == 9 and scores[9] == 13 and value == map_value(3000)

    # three totals of 2^38 make a 40-bit occupied sum, e = 39
    totals = [0] * 16
    for n in (9, 14, 15):
        totals[n] = 1 << 38
    value, rotation, _ = ddm.fold_cell(totals, sixteen)
    assert rotation == 9 and value == 39 * 256 + map_value(3 << 38) % 256 and value >> 8 == 39
    with pytest.raises(ValueError):
        ddm.fold_cell([1 << 39] * 16, sixteen)


@pytest.mark.parametrize("log_bands, tx_count", [(1, 1), (2, 3), (3, 5), (4, 12)])
def test_fold_map_against_naive(log_bands, tx_count):
    rng = np.random.default_rng(40 + log_bands)
    bands = 1 << log_bands
    while True:
        table = tuple(int(b) for b in rng.permutation(bands)[:tx_count])
        profile = ddm.DdmProfile(log_bands, tx_count, band_table(*table))
        if not refusals(profile, log_loops=8):
            break
    loops = 256
    folded = loops // bands
    print(f"fold map at M = {bands}, T = {tx_count}, b = {table}, against the cell-by-cell rule")
    acc = rng.integers(0, 1 << 35, (12, loops))
    # plant exact ties: every band equal in some cells
    acc[3, :] = 777
    value, rotation = ddm.fold_map(acc, profile)
    assert value.shape == rotation.shape == (12, folded)
    for k in range(12):
        for j in range(folded):
            expected = naive_fold([int(acc[k, j + n * folded]) for n in range(bands)], bands, tx_count, table)
            assert (int(value[k, j]), int(rotation[k, j])) == expected[:2], (k, j)
    assert (rotation[3] == 0).all()


def test_largest_folded_map():
    """K = 2,048, L = 512, M = 16 fills the 65,536 cells of the map, with rotations up to 15."""
    print("fold and detection of 65,536 folded cells")
    profile = ddm.DdmProfile(4, 3, band_table(0, 1, 5))
    assert refusals(profile, log_loops=9, bin_count=2048) == []
    assert ddm.REFUSE_CELLS in refusals(profile, log_loops=9, bin_count=2056)
    rng = np.random.default_rng(21)
    acc = rng.integers(1000, 2000, (2048, 512))
    for t in range(3):
        acc[2000, (31 + 15 * 32 + profile.bands[t] * 32) % 512] += 1 << 30
    value, rotation = ddm.fold_map(acc, profile)
    assert value.shape == (2048, 32) and rotation[2000, 31] == 15
    settings = det.CfarSettings(range_window=det.Window(train=8, guard=2), doppler_window=det.Window(train=8, guard=2))
    found = ddm.detect_ddm(value, rotation, settings, profile, 512)
    words = det.records(found, 0)
    fields = det.unpack_record(words[found.table.index((2000, 31))])
    assert (fields["doppler_bin"], fields["rotation"]) == (511, 15)


def test_fold_read_order():
    print("the fold engine takes acc(k, j + n x Ld), n fastest")
    profile = ddm.DdmProfile(2, 3, band_table(0, 1, 2))
    order = ddm.fold_read_order(profile, 32)
    assert order[:8] == [0, 8, 16, 24, 1, 9, 17, 25] and sorted(order) == list(range(32))


def test_resolved_and_transmitter_bins():
    print("resolved bins and the bins of every transmitter")
    profile = ddm.DdmProfile(2, 3, band_table(0, 1, 2))
    assert ddm.resolved_bin(11, 1, profile, 128) == 43
    assert ddm.transmitter_bins(43, profile, 128) == [43, 75, 107]
    assert ddm.transmitter_bins(100, profile, 128) == [100, 4, 36]
    shifted = ddm.DdmProfile(3, 2, band_table(5, 2))
    assert ddm.transmitter_bins(ddm.resolved_bin(3, 6, shifted, 64), shifted, 64) == [3 + 3 * 8, 3]


def test_two_targets_one_folded_cell():
    """Two targets Ld apart share a cell: the smaller score wins and the weaker target is lost."""
    print("targets at r = 5 and r = 21 of one range bin, L = 64, M = 4, b = (0, 1, 2)")
    profile = ddm.DdmProfile(2, 3, band_table(0, 1, 2))
    loops, folded = 64, 16
    acc = np.full((16, loops), 50, dtype=np.int64)
    for d, power in ((5, 100_000), (21, 10_000)):
        for t in range(3):
            acc[8, (d + profile.bands[t] * folded) % loops] += power
    value, rotation = ddm.fold_map(acc, profile)
    assert rotation[8, 5] == 0
    assert int(value[8, 5]) == map_value(3 * 100_000 + 2 * 10_000 + 3 * 50)
    settings = det.CfarSettings(range_window=det.Window(train=4, guard=1), doppler_window=det.Window(train=4, guard=1))
    found = ddm.detect_ddm(value, rotation, settings, profile, loops)
    assert [(k, found.resolved(k, j)) for k, j in found.table] == [(8, 5)]

    # equal powers tie between s = 0 and s = 1, and the lowest s is reported
    acc = np.full((16, loops), 50, dtype=np.int64)
    for d in (5, 21):
        for t in range(3):
            acc[8, (d + profile.bands[t] * folded) % loops] += 100_000
    _, rotation = ddm.fold_map(acc, profile)
    assert rotation[8, 5] == 0


# ---------------------------------------------------------------------------
# Detection


def naive_peaks(value, detected, rotation, loops):
    """Peaks of a folded map, cell by cell from the DDM neighbour rule."""
    bins, folded = value.shape
    peaks = []
    for j in range(folded):
        for k in range(bins):
            if not detected[k, j]:
                continue
            r = j + rotation[k, j] * folded
            order = j * bins + k
            best = True
            for step_k in (-1, 0, 1):
                for step_j in (-1, 0, 1):
                    near_k, near_j = k + step_k, (j + step_j) % folded
                    if (step_k, step_j) == (0, 0) or not 0 <= near_k < bins:
                        continue
                    if (near_j + rotation[near_k, near_j] * folded - r) % loops not in (0, 1, loops - 1):
                        continue
                    near = value[near_k, near_j]
                    if near_j * bins + near_k < order:
                        best &= value[k, j] > near
                    else:
                        best &= value[k, j] >= near
            if best:
                peaks.append((k, j))
    return peaks


def test_neighbour_rule_review_case():
    """Targets at (100, 10) and (100, 43), 3 dB weaker, fold to j = 10 and j = 11 with s* 0 and 1."""
    print("L = 128, M = 4, T = 3, b = (0, 1, 2): both targets reported")
    profile = ddm.DdmProfile(2, 3, band_table(0, 1, 2))
    loops, folded, bins = 128, 32, 128
    rng = np.random.default_rng(19)
    acc = rng.integers(800, 1200, (bins, loops))
    for d, power in ((10, 2_000_000), (43, 1_000_000)):
        for t in range(3):
            acc[100, (d + profile.bands[t] * folded) % loops] += power
    value, rotation = ddm.fold_map(acc, profile)
    assert (rotation[100, 10], rotation[100, 11]) == (0, 1)
    settings = det.CfarSettings(range_window=det.Window(train=8, guard=2), doppler_window=det.Window(train=8, guard=2))
    found = ddm.detect_ddm(value, rotation, settings, profile, loops)
    reported = [(k, found.resolved(k, j), found.cell_rotation(k, j)) for k, j in found.table]
    assert (100, 10, 0) in reported and (100, 43, 1) in reported
    assert found.peaks == naive_peaks(value, found.detected, rotation, loops)

    # the TDM 3 x 3 rule on the same map keeps only the stronger one
    tdm_peaks = det.peak_list(det.peak_mask(value, found.detected))
    assert (100, 10) in tdm_peaks and (100, 11) not in tdm_peaks

    # the records carry the resolved bin and ROTATION
    words = det.records(found, 3)
    fields = det.unpack_record(words[found.table.index((100, 11))])
    assert (fields["range_bin"], fields["doppler_bin"], fields["rotation"], fields["rest"]) == (103, 43, 1, 0)
    assert fields["value"] == int(value[100, 11])


def test_neighbour_rule_random_maps():
    rng = np.random.default_rng(5)
    for log_bands, tx_count, table in ((1, 1, (0,)), (2, 3, (0, 1, 2)), (3, 2, (0, 3)), (4, 5, (0, 1, 4, 9, 11))):
        profile = ddm.DdmProfile(log_bands, tx_count, band_table(*table))
        loops = max(64, 8 << log_bands)
        folded = loops >> log_bands
        print(f"random folded maps at M = {1 << log_bands}, Ld = {folded}, against the cell-by-cell peak rule")
        for _ in range(4):
            value = rng.integers(1000, 1030, (24, folded))
            rotation = rng.integers(0, 1 << log_bands, (24, folded))
            settings = det.CfarSettings(mode=det.MODE_ORDERED_STATISTIC,
                                        range_window=det.Window(train=2, guard=0, rank=1, offset=0),
                                        doppler_window=det.Window(train=2, guard=0, rank=1, offset=0))
            found = ddm.detect_ddm(value, rotation, settings, profile, loops)
            assert found.detected.any()
            assert found.peaks == naive_peaks(value, found.detected, rotation, loops)
            # the CFAR of the folded map is the TDM CFAR of Ld bins
            assert (found.detected == det.detect(value, settings).detected).all()


def test_cfar_window_at_eight_folded_bins():
    """At Ld = 8 the cyclic window keeps 3 cells per side whatever TRAIN asks for."""
    print("L = 128, M = 16: TD = min(GUARD + TRAIN, 3) - GUARD")
    profile = ddm.DdmProfile(4, 3, band_table(0, 1, 5))
    assert refusals(profile, log_loops=7, doppler_guard=2) == []
    assert ddm.REFUSE_GUARD in refusals(profile, log_loops=7, doppler_guard=3)
    value = np.full((16, 8), 1000, dtype=np.int64)
    value[5, 3] = 5000
    rotation = np.zeros((16, 8), dtype=np.int64)
    settings = det.CfarSettings(range_window=det.Window(train=4, guard=1),
                                doppler_window=det.Window(train=32, guard=2, rank=1))
    found = ddm.detect_ddm(value, rotation, settings, profile, 128)
    _, statistic, count = det.doppler_pass(value, settings.doppler_window, settings.mode)
    assert count[5, 3] == 2 and statistic[5, 3] == 1000
    assert found.table == [(5, 3)]


def test_record_fields():
    print("ROTATION in bits 198:195, TDM records unchanged")
    word = det.record(100, 5, 77, 0x1234, 0x0ABC, rotation=9)
    assert word == 105 | 77 << 16 | 0x1234 << 32 | 0x0ABC << 48 | 9 << 195
    assert det.record(100, 5, 17, 0x1234, 0x0ABC) == 105 | 17 << 16 | 0x1234 << 32 | 0x0ABC << 48
    fields = det.unpack_record(word)
    assert fields["rotation"] == 9 and fields["rest"] == 0 and fields["doppler_bin"] == 77
    peaks = [angle.AnglePeak(azimuth=1, elevation=2, power=3)]
    packed = angle.pack_record(word | 1 << 250, peaks, True)
    assert det.unpack_record(packed)["rotation"] == 9 and det.unpack_record(packed)["rest"] == 0


# ---------------------------------------------------------------------------
# Angle pass


def ddm_setup(lanes, tx_count, log_loops, table, log_bands=2, **fields):
    amap = [0] * angle.MAX_CHANNELS
    for v in range(tx_count * lanes):
        amap[v] = angle.array_map_word(True, v, 0)
    base = dict(lanes=lanes, tx_slots=tx_count, log_loops=log_loops, bin_start=0, bin_count=64, azimuth_log_size=4,
                elevation_log_size=3, phase_step=0, calibration=IDENTITY, array_map=amap,
                doppler_cube_base=DOPPLER_BASE, ddm=ddm.DdmProfile(log_bands, tx_count, band_table(*table)))
    base.update(fields)
    return angle.AngleSetup(**base)


def test_gather_split_review_case():
    """R = 3, L = 64, M = 4: transmitter 0 of a detection at r = 17, k = 5 reads group 42 across byte 4,096."""
    print("DDM gathers at R = 3 split at 512-byte boundaries")
    setup = ddm_setup(3, 3, 6, (0, 1, 2))
    word = det.record(0, 5, 17, 0x800, 0x100, rotation=1)
    gather = setup.gather(word)
    base = DOPPLER_BASE
    assert gather.starts == [base + 42 * 96, base + 44 * 96, base + 46 * 96]
    assert gather.bursts == [(base + 4032, 2), (base + 4096, 1), (base + 4224, 3), (base + 4416, 3)]
    assert gather.lane == 1
    assert gather.beats == [start + 32 * r for start in gather.starts for r in range(3)]
    for start, length in gather.bursts:
        assert start // 512 == (start + 32 * length - 1) // 512


def test_gather_values_and_no_compensation():
    print("channel v = t x R + r read at d[t], with no phase compensation")
    rng = np.random.default_rng(22)
    setup = ddm_setup(3, 3, 6, (0, 1, 2), phase_step=angle.phase_step(3, 64))
    cube_i = rng.integers(-3000, 3000, (64, 3, 64))
    cube_q = rng.integers(-3000, 3000, (64, 3, 64))
    word = det.record(0, 5, 17, 0x800, 0x100, rotation=1)
    bins = [17, 33, 49]
    gathered = setup.gather_from_cube(word, cube_i, cube_q, error_beats={DOPPLER_BASE + 44 * 96 + 32})
    assert [entry[:2] for entry in gathered] == [(int(cube_i[5, r, bins[t]]), int(cube_q[5, r, bins[t]]))
                                                 for t in range(3) for r in range(3)]
    assert [entry[2] for entry in gathered] == [False, False, False, False, True, False, False, False, False]
    z_i, z_q, read_error = setup.compensate(17, gathered)
    expected = [(0, 0) if entry[2] else entry[:2] for entry in gathered]
    assert list(zip(z_i.tolist(), z_q.tolist())) == expected and read_error
    result = setup.detection(word, gathered, 0)
    assert result.word >> angle.RECORD_ROTATION_SHIFT & 0xF == 1 and result.word & angle.RECORD_READ_ERROR


def test_angle_of_steered_copies():
    print("copies steered over V = T x R virtual channels give the azimuth bin")
    setup = ddm_setup(4, 3, 6, (0, 1, 2), azimuth_out_shift=3, elevation_out_shift=1)
    cube_i = np.zeros((64, 4, 64), dtype=np.int64)
    cube_q = np.zeros((64, 4, 64), dtype=np.int64)
    azimuth = 5
    word = det.record(0, 7, 40, 0x900, 0x100, rotation=2)
    for t, bin_ in enumerate(ddm.transmitter_bins(40, setup.ddm, 64)):
        for r in range(4):
            phase = 2 * math.pi * azimuth * (t * 4 + r) / 16
            cube_i[7, r, bin_] = round(2000 * math.cos(phase))
            cube_q[7, r, bin_] = round(2000 * math.sin(phase))
    result = setup.detection(word, setup.gather_from_cube(word, cube_i, cube_q), 0)
    assert result.peaks and result.peaks[0].azimuth == azimuth


# ---------------------------------------------------------------------------
# Whole frames and the float check


def float_powers(profile, chirps):
    """Float64 range and Doppler transforms of a frame's chirps, power summed over the lanes, no fixed point."""
    ranks = [lane for lane in range(16) if profile.lane_mask >> lane & 1]
    mean = np.zeros(len(ranks), dtype=complex)
    rows = []
    for chirp in chirps:
        raw = chirp.i[ranks, :profile.points] + 1j * chirp.q[ranks, :profile.points]
        spectrum = np.fft.fft(raw - mean[:, None], axis=1)[:, profile.bin_start:profile.bin_start + profile.bin_count]
        mean = raw.mean(axis=1)
        rows.append(spectrum)
    cube = np.stack(rows, axis=-1)
    doppler = np.fft.fft(cube, axis=-1)
    return (np.abs(doppler) ** 2).sum(axis=0)


def test_float_bound_of_integer_totals():
    print("bit-exact fold bounded by float64 resolution of the same totals")
    rng = np.random.default_rng(55)
    sets = ((1, 1, (1,)), (2, 3, (0, 1, 2)), (3, 3, (0, 1, 3)), (4, 7, (0, 2, 3, 7, 8, 9, 12)))
    for log_bands, tx_count, table in sets:
        profile = ddm.DdmProfile(log_bands, tx_count, band_table(*table))
        assert refusals(profile, log_loops=log_bands + 3, doppler_guard=0) == []
        loops = 8 << log_bands
        acc = rng.integers(0, 1 << 34, (32, loops))
        # near ties: copy one band over another in some rows
        acc[5::7, :loops // 2] = acc[5::7, loops // 2:]
        acc[6::7, 1::2] = acc[6::7, 0::2] + 1
        value, rotation = ddm.fold_map(acc, profile)
        reference = ddm.float_resolution(acc.astype(np.float64), profile)
        clear = reference.margin > TIE_MARGIN
        print(f"  M = {1 << log_bands}: {int(clear.sum())} of {clear.size} cells clear of a tie")
        assert (rotation[clear] == reference.rotation[clear]).all()
        resolved = np.arange(loops >> log_bands)[None, :] + rotation * (loops >> log_bands)
        assert (resolved[clear] == reference.resolved[clear]).all()
        error = np.abs(value / 256 - reference.log2_occupied)
        print(f"  largest value error {error[clear].max() * 256:.2f} / 256")
        assert (error[clear] <= VALUE_BOUND).all()


def test_float_bound_of_frame():
    """A DDM scene through the whole model against float64 transforms of the same samples."""
    profile = ddm_frame_profile(log_loops=7, group_count=8, range_out_shift=3, doppler_out_shift=5)
    rng = np.random.default_rng(77)
    targets = ddm.random_targets(rng, profile, 6, snr_db=(20.0, 26.0))
    targets.append(ddm.DdmTarget(12, 100, 24.0))
    chirps = ddm.scene_chirps(rng, profile, targets)
    print(f"float check of a frame with targets at {[(t.k, t.d) for t in targets]}")
    _, _, result = run_frame(profile, chirps)
    reference = ddm.float_resolution(float_powers(profile, chirps), profile.ddm)
    strong = reference.log2_occupied > np.median(reference.log2_occupied) + 6
    clear = strong & (reference.margin > 0.05)
    print(f"  {int(clear.sum())} strong cells clear of a tie")
    assert clear.sum() >= len(targets)
    assert result.overflow.sum() == 0 and result.saturations == 0
    assert (result.rotation[clear] == reference.rotation[clear]).all()

    # both output shifts scale the power by 2^-16
    scale = 2 * (profile.range_out_shift + profile.doppler_out_shift)
    error = np.abs(result.value[clear] / 256 - (reference.log2_occupied[clear] - scale))
    print(f"  largest value error {error.max() * 256:.2f} / 256")
    assert (error <= VALUE_BOUND).all()


def test_frame_scene_with_angles():
    print("DDM frame of point targets beyond L / (2M) bins, with the angle pass")
    profile = ddm_frame_profile(log_loops=7, group_count=8, angle_enable=True, azimuth_log_size=4,
                                elevation_log_size=3, azimuth_out_shift=3, elevation_out_shift=1)
    amap = [0] * angle.MAX_CHANNELS
    for v in range(12):
        amap[v] = angle.array_map_word(True, v, 0)
    rng = np.random.default_rng(91)
    targets = [ddm.DdmTarget(6, 3, 26.0, azimuth=2), ddm.DdmTarget(14, 70, 26.0, azimuth=9),
               ddm.DdmTarget(22, 127, 26.0, azimuth=13), ddm.DdmTarget(22, 50, 26.0, azimuth=4)]
    chirps = ddm.scene_chirps(rng, profile, targets, array_map=amap)
    frame, fates, result = run_frame(profile, chirps, {"calibration": {0: IDENTITY}, "array_map": {0: amap}})

    # one TX slot, every chirp its own loop whatever its TX-slot input
    assert all(fate.stored and fate.loop == number and fate.tx_slot == 0 for number, fate in enumerate(fates))
    assert len({chirp.tx_slot for chirp in chirps}) > 1
    assert frame.profile.channels == 4 and result.doppler_i.shape == (32, 4, 128)
    assert result.value.shape == (32, 32) and result.overflow.sum() == 0

    found = {(fields["range_bin"], fields["doppler_bin"]): fields
             for fields in (det.unpack_record(word) for word in result.records)}
    for target in targets:
        fields = found.get((target.k, target.d))
        assert fields is not None, f"target ({target.k}, {target.d}) not reported: {sorted(found)}"
        assert fields["rotation"] == target.d // 32 and fields["first_valid"]
        assert fields["first_azimuth"] == target.azimuth
    assert len(result.gather_bursts) >= 3 * len(result.records)
    header = fm.unpack_header(result.header)
    assert header["count"] == len(result.records)


def test_mode_change_between_frames():
    print("a TDM profile after a DDM one drops chirps of a repeated TX slot again")
    model = rp.RangePathModel()
    model.commit(ddm_frame_profile())
    model.frame_start()
    rng = np.random.default_rng(3)
    chirps = ddm.scene_chirps(rng, ddm_frame_profile(), [])
    assert all(model.chirp(chirp).stored for chirp in chirps[:8])
    tdm = ddm_frame_profile(ddm=ddm.TDM, tx_slots=3, group_count=12)
    assert tdm.violations() == [] and dict(tdm.registers())[ddm.REG_DDM_CTRL] == 0x120
    model.commit(tdm)
    frame = model.frame_start()
    assert frame.profile.channels == 12
    chirps[0].tx_slot = chirps[1].tx_slot = 1
    assert model.chirp(chirps[0]).stored
    assert not model.chirp(chirps[1]).stored
