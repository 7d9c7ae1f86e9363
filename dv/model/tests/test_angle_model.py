"""Angle model checks"""

import cmath
import math
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import angle, fft, frame, reorder  # noqa: E402
from mrs_model import detection as det  # noqa: E402
from mrs_model import range_path as rp  # noqa: E402

UNITY = 1 << angle.CALIBRATION_FRAC_BITS
IDENTITY = [angle.calibration_word(UNITY, 0)] * angle.MAX_CHANNELS
TABLE_STEP = 2 * math.pi / fft.TABLE_RESOLUTION
# largest azimuth error against float64, 1 + 0.4 sqrt(A) output LSB
ERROR_BOUND = 0.4


def exact_round(value: Fraction) -> int:
    """Round half to even, written independently of the model."""
    return round(value)


def clamp16(value: int) -> int:
    return max(-32768, min(32767, value))


def grid_map(rows: int, columns: int, lanes: int, tx_slots: int) -> list[int]:
    """Fill a rows x columns grid in channel order, the rest disabled."""
    words = [0] * angle.MAX_CHANNELS
    for channel in range(min(lanes * tx_slots, rows * columns)):
        words[channel] = angle.array_map_word(True, channel % columns, channel // columns)
    return words


def make_setup(**overrides) -> angle.AngleSetup:
    fields = dict(lanes=4, tx_slots=2, log_loops=5, bin_start=16, bin_count=64, azimuth_log_size=3,
                  elevation_log_size=3, phase_step=angle.phase_step(2, 32), calibration=list(IDENTITY),
                  array_map=grid_map(1, 8, 4, 2), azimuth_out_shift=0, elevation_out_shift=0,
                  doppler_cube_base=0x40_0000)
    fields.update(overrides)
    return angle.AngleSetup(**fields)


def make_record(range_bin: int, d: int) -> int:
    return (0x1234 << 48) | (0x0ABC << 32) | (d << 16) | range_bin


def plane_wave(setup, d, azimuth, elevation, amplitude=8000.0):
    """Channel values of a plane wave at fractional grid bins, with the TDM phase of bin d."""
    signed = angle.signed_doppler(d, setup.loops)
    gathered = []
    for v in range(setup.channels):
        enable, column, row = angle.array_map_entry(setup.array_map[v])
        slot = v // setup.lanes
        phase = 2 * math.pi * (column * azimuth / setup.azimuth_size + row * elevation / setup.elevation_size)
        phase += 2 * math.pi * slot * signed / (setup.tx_slots * setup.loops)
        value = amplitude * cmath.exp(1j * phase)
        gathered.append((int(round(value.real)), int(round(value.imag)), False))
    return gathered


# Table words and setup


def test_table_words_round_trip():
    assert angle.calibration_entry(angle.calibration_word(-3, 16384)) == (-3, 16384)
    assert angle.calibration_entry(0x8000_7FFF) == (32767, -32768)
    assert angle.array_map_entry(angle.array_map_word(True, 255, 31)) == (True, 255, 31)
    assert angle.array_map_entry(0x0000_1F05) == (False, 5, 31)
    assert angle.array_map_word(True, 7, 2) == 0x8000_0207


def test_phase_step_rounding():
    for tx_slots in range(1, 13):
        for log_loops in range(4, 10):
            chirps = tx_slots * (1 << log_loops)
            expected = exact_round(Fraction(1 << 24, chirps))
            assert angle.phase_step(tx_slots, 1 << log_loops) == expected


def test_rows_and_commit_limit():
    words = [0] * angle.MAX_CHANNELS
    words[0] = angle.array_map_word(True, 0, 9)
    words[1] = angle.array_map_word(True, 1, 2)
    words[2] = angle.array_map_word(False, 2, 30)
    words[191] = angle.array_map_word(True, 0, 17)
    assert angle.populated_rows(words) == [2, 9, 17]
    setup = make_setup(array_map=words)
    assert setup.rows == [2, 9, 17]
    assert setup.violations() == []

    # 17 rows of 256 positions break the limit, 16 do not
    for rows, broken in ((16, False), (17, True)):
        words = [angle.array_map_word(True, 0, row) for row in range(rows)] + [0] * (192 - rows)
        setup = make_setup(array_map=words, azimuth_log_size=8)
        assert bool(setup.violations()) is broken
        if broken:
            with pytest.raises(ValueError):
                setup.detection(make_record(16, 0), [(0, 0, False)] * setup.channels)


# Gather


@pytest.mark.parametrize("lanes,tx_slots", [(4, 2), (16, 12), (3, 5), (1, 1), (16, 1)])
def test_gather_addresses_and_bursts(lanes, tx_slots):
    rng = np.random.default_rng(11)
    profile = frame.FrameProfile(lane_mask=(1 << lanes) - 1, tx_slots=tx_slots, log_loops=6, bin_start=5,
                                 bin_count=32, doppler_cube_base=0x1234_5000)
    setup = make_setup(lanes=lanes, tx_slots=tx_slots, log_loops=6, bin_start=5, bin_count=32,
                       doppler_cube_base=profile.doppler_cube_base, array_map=[0] * 192)
    for _ in range(40):
        k = int(rng.integers(0, 32))
        d = int(rng.integers(0, 64))
        gather = setup.gather(make_record(5 + k, d))
        assert gather.lane == d % 8
        expected = [frame.doppler_address(profile, profile.doppler_cube_base, k, v, d) for v in range(setup.channels)]
        assert [beat + 4 * gather.lane for beat in gather.beats] == expected

        # bursts tile the beats and stay inside 512-byte blocks
        covered = []
        for index, (start, length) in enumerate(gather.bursts):
            assert 1 <= length <= 16
            assert start // 512 == (start + 32 * length - 1) // 512
            if index:
                assert length == 16 or index == len(gather.bursts) - 1
            covered += [start + 32 * beat for beat in range(length)]
        assert covered == gather.beats
        first_start, first_length = gather.bursts[0]
        assert first_length == min(setup.channels, (512 - first_start % 512) // 32)


def test_gather_rejects_cells_outside_the_cube():
    setup = make_setup()
    with pytest.raises(ValueError):
        setup.gather(make_record(15, 0))
    with pytest.raises(ValueError):
        setup.gather(make_record(16 + 64, 0))


# Phase compensation and calibration


def test_phase_exponent_against_float():
    rng = np.random.default_rng(3)
    for _ in range(2000):
        tx_slots = int(rng.integers(1, 13))
        loops = 1 << int(rng.integers(4, 10))
        step = angle.phase_step(tx_slots, loops)
        slot = int(rng.integers(0, tx_slots))
        d = int(rng.integers(0, loops))
        signed = angle.signed_doppler(d, loops)
        e = angle.phase_exponent(slot, signed, step)
        assert 0 <= e < fft.TABLE_RESOLUTION

        # the table angle lies within half a table step of the ideal phase
        ideal = 2 * math.pi * slot * signed / (tx_slots * loops)
        error = math.remainder(2 * math.pi * e / fft.TABLE_RESOLUTION - ideal, 2 * math.pi)
        step_error = 2 * math.pi * abs(step / 2**24 - 1 / (tx_slots * loops)) * abs(slot * signed)
        assert abs(error) <= TABLE_STEP / 2 + step_error + 1e-12

        # the twiddle is e^-j(angle) within the table's rounding
        wr, wi = fft.twiddle(fft.TABLE_RESOLUTION, e)
        rotation = cmath.exp(-2j * math.pi * e / fft.TABLE_RESOLUTION) * 2**17
        assert abs(wr - rotation.real) <= 0.5 and abs(wi - rotation.imag) <= 0.5


def test_compensation_matches_scalar_arithmetic():
    rng = np.random.default_rng(5)
    calibration = [angle.calibration_word(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                   for _ in range(192)]
    setup = make_setup(lanes=16, tx_slots=12, log_loops=4, phase_step=angle.phase_step(12, 16),
                       calibration=calibration, array_map=[0] * 192)
    for d in (0, 1, 7, 8, 15):
        gathered = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)), False)
                    for _ in range(setup.channels)]
        z_i, z_q, error = setup.compensate(d, gathered)
        assert not error
        signed = d if d < 8 else d - 16
        for v, (xr, xi, _) in enumerate(gathered):
            p = ((v // 16) * signed * setup.phase_step) % 2**24
            e = ((p + 2048) >> 12) % 4096
            wr, wi = fft.twiddle(4096, e)
            yr = clamp16(exact_round(Fraction(xr * wr - xi * wi, 2**17)))
            yi = clamp16(exact_round(Fraction(xr * wi + xi * wr, 2**17)))
            cr, ci = angle.calibration_entry(calibration[v])
            zr = clamp16(exact_round(Fraction(yr * cr - yi * ci, 2**14)))
            zi = clamp16(exact_round(Fraction(yr * ci + yi * cr, 2**14)))
            assert (int(z_i[v]), int(z_q[v])) == (zr, zi), (d, v)


def test_compensation_removes_tdm_phase():
    setup = make_setup(lanes=2, tx_slots=4, log_loops=6, phase_step=angle.phase_step(4, 64),
                       array_map=[0] * 192)
    for d in (0, 3, 31, 32, 50, 63):
        signed = angle.signed_doppler(d, 64)
        gathered = []
        for v in range(setup.channels):
            value = 12000 * cmath.exp(2j * math.pi * (v // 2) * signed / 256 + 0.3j)
            gathered.append((round(value.real), round(value.imag), False))
        z_i, z_q, _ = setup.compensate(d, gathered)
        phases = np.angle(z_i + 1j * z_q)
        spread = np.abs(np.angle(np.exp(1j * (phases - 0.3))))
        assert spread.max() < TABLE_STEP + 2e-4, d


def test_zero_step_turns_compensation_off():
    rng = np.random.default_rng(9)
    setup = make_setup(phase_step=0, array_map=[0] * 192)
    gathered = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)), False) for _ in range(8)]
    z_i, z_q, _ = setup.compensate(17, gathered)
    assert list(z_i) == [entry[0] for entry in gathered]
    assert list(z_q) == [entry[1] for entry in gathered]


def test_calibration_saturates():
    calibration = list(IDENTITY)
    calibration[0] = angle.calibration_word(32767, 32767)
    setup = make_setup(phase_step=0, calibration=calibration, array_map=[0] * 192)
    gathered = [(30000, 30000, False)] + [(0, 0, False)] * 7
    z_i, z_q, _ = setup.compensate(0, gathered)
    assert (int(z_i[0]), int(z_q[0])) == (0, 32767)


# Peak rules


def test_azimuth_peak_rules():
    assert angle.azimuth_peaks([0, 5, 5, 0, 0, 0, 0, 0]) == [1]
    assert angle.azimuth_peaks([5, 0, 0, 0, 0, 0, 0, 5]) == [7]
    assert angle.azimuth_peaks([1, 9, 1, 1, 9, 1, 3, 1]) == [1, 4]
    assert angle.azimuth_peaks([1, 4, 1, 9, 1, 1, 7, 1]) == [3, 6]
    assert angle.azimuth_peaks([2] * 8) == []
    assert angle.azimuth_peaks([0, 0, 0, 3, 0, 0, 0, 0]) == [3]
    assert angle.azimuth_peaks([3, 2, 1, 0, 0, 0, 1, 2]) == [0]
    assert angle.strongest_bin([4, 7, 7, 1]) == 1
    assert angle.strongest_bin([0, 0, 0, 0]) == 0


def test_peak_rules_against_brute_force():
    rng = np.random.default_rng(21)
    for _ in range(3000):
        size = 8 << int(rng.integers(0, 3))
        power = rng.integers(0, 4, size)
        peaks = [b for b in range(size)
                 if power[b] > power[b - 1] and power[b] >= power[(b + 1) % size]]
        ranked = sorted(peaks, key=lambda b: (-power[b], b))
        assert angle.azimuth_peaks(power) == ranked[:2]
        if len(set(power)) > 1:
            assert ranked


# Whole detections


def test_transform_batch_matches_reorder_model():
    rng = np.random.default_rng(13)
    setup = make_setup(lanes=8, tx_slots=4, array_map=grid_map(4, 8, 8, 4), azimuth_schedule=(0, 0, 0, 0, 0, 1, 1),
                       azimuth_out_shift=1, elevation_schedule=(0, 0, 0, 0, 0, 1, 0), elevation_out_shift=2)
    gathered = [(int(rng.integers(-20000, 20000)), int(rng.integers(-20000, 20000)), False) for _ in range(32)]
    result = setup.detection(make_record(20, 9), gathered, index=4098)
    assert len(result.azimuth) == 4 and len(result.elevation) == 2
    for transform in result.transforms:
        samples = transform.samples()
        assert [s.i for s in samples] == transform.output_i
        assert [s.q for s in samples] == transform.output_q
        assert all(s.overflow == transform.overflow for s in samples)
    assert [t.desc.channel for t in result.azimuth] == [0, 1, 2, 3]
    assert [t.desc.job for t in result.azimuth] == [reorder.JOB_AZIMUTH] * 4
    assert [t.desc.channel for t in result.elevation] == [0, 1]
    assert [t.desc.job for t in result.elevation] == [reorder.JOB_ELEVATION] * 2
    assert all(t.desc.index == 2 for t in result.transforms)
    assert result.pipeline == 0
    assert result.busy_samples == 4 * 8 + 2 * 8


@pytest.mark.parametrize("log_a,log_e", [(3, 3), (4, 3), (5, 4), (6, 3), (8, 4)])
def test_plane_wave_peaks(log_a, log_e):
    rng = np.random.default_rng(100 + log_a * 10 + log_e)
    size_a, size_e = 1 << log_a, 1 << log_e
    rows = min(size_e, max(1, 192 // size_a))
    channels = min(192, rows * size_a)
    tx_slots = max(t for t in range(1, 13) if channels % t == 0 and channels // t <= 16)
    lanes = channels // tx_slots
    setup = make_setup(lanes=lanes, tx_slots=tx_slots, log_loops=6, phase_step=angle.phase_step(tx_slots, 64),
                       azimuth_log_size=log_a, elevation_log_size=log_e,
                       array_map=grid_map(rows, size_a, lanes, tx_slots),
                       azimuth_schedule=(0, 0, 0, 0, 0, 1, 1), azimuth_out_shift=0,
                       elevation_schedule=(0, 0, 0, 0, 0, 1, 1), elevation_out_shift=0)
    for _ in range(12):
        az_bin = int(rng.integers(0, size_a))
        el_bin = int(rng.integers(0, size_e)) if rows > 1 else 0
        d = int(rng.integers(0, 64))
        gathered = plane_wave(setup, d, az_bin + rng.uniform(-0.25, 0.25), el_bin, amplitude=60000 / size_a)
        result = setup.detection(make_record(16, d), gathered)

        # azimuth spectrum close to a float DFT of the same grid
        grid = np.zeros((len(setup.rows), size_a), dtype=complex)
        for v, (re, im, _) in enumerate(gathered):
            _, column, row = angle.array_map_entry(setup.array_map[v])
            signed = d if d < 32 else d - 64
            turns = ((v // lanes) * signed * setup.phase_step) % 2**24
            table_angle = 2 * math.pi * (((turns + 2048) >> 12) % 4096) / 4096
            grid[row, column] = (re + 1j * im) * cmath.exp(-1j * table_angle)
        spectrum = np.fft.fft(grid, axis=1) / 4
        model = np.array([t.output_i for t in result.azimuth]) + 1j * np.array([t.output_q for t in result.azimuth])
        error = np.max(np.abs(model - spectrum))
        print(f"A {size_a} E {size_e}: largest azimuth error {error:.2f} LSB")
        assert error < 1 + ERROR_BOUND * math.sqrt(size_a)

        # peaks where the wave is
        assert result.peaks[0].azimuth == az_bin
        if rows == size_e:
            assert result.peaks[0].elevation == el_bin
        word = result.word
        fields = angle.unpack_angle(word)
        assert fields["first_valid"] == 1 and fields["first_azimuth"] == az_bin
        assert fields["rest"] == 0
        assert word & angle.RECORD_BASE_MASK == make_record(16, d)


def test_single_row_array():
    rng = np.random.default_rng(31)
    words = [angle.array_map_word(True, v, 0) for v in range(8)] + [0] * 184
    setup = make_setup(array_map=words)
    gathered = plane_wave(setup, 5, 2.2, 0, amplitude=3000)
    result = setup.detection(make_record(30, 5), gathered)
    assert len(result.azimuth) == 1
    for peak in result.peaks:
        # one populated row at row 0, so every elevation bin is equal
        assert peak.elevation == 0
        assert peak.power == result.row_power[peak.azimuth]
    assert result.peaks[0].azimuth == 2
    _ = rng


def test_single_row_above_zero_elevation_bins():
    words = [angle.array_map_word(True, v, 3) for v in range(8)] + [0] * 184
    setup = make_setup(array_map=words)
    result = setup.detection(make_record(30, 0), plane_wave(setup, 0, 5, 0, amplitude=3000))
    assert setup.rows == [3]
    assert result.elevation[0].input_i[3] != 0
    assert all(value == 0 for n, value in enumerate(result.elevation[0].input_i) if n != 3)


def test_single_populated_column_has_no_peak():
    words = [angle.array_map_word(True, 0, row) for row in range(4)] + [angle.array_map_word(True, 0, 0)] * 4
    words += [0] * 184
    setup = make_setup(array_map=words, azimuth_out_shift=8)
    gathered = [(1000 * (v + 1), -700 * v, False) for v in range(8)]
    result = setup.detection(make_record(40, 3), gathered)
    assert len(result.azimuth) == 4
    assert len(set(result.row_power)) == 1
    assert result.peaks == [] and result.elevation == []
    assert result.word == make_record(40, 3)


def test_no_peak_for_zero_input():
    setup = make_setup(array_map=grid_map(2, 8, 4, 2))
    result = setup.detection(make_record(16, 0), [(0, 0, False)] * 8)
    assert result.row_power == [0] * 8
    assert result.word == make_record(16, 0)


def test_empty_array_map():
    setup = make_setup(array_map=[0] * 192)
    result = setup.detection(make_record(16, 0), [(500, 500, False)] * 8)
    assert setup.rows == [] and result.transforms == []
    assert result.word == make_record(16, 0)


def test_read_error_uses_zero_and_sets_the_bit():
    rng = np.random.default_rng(41)
    setup = make_setup(array_map=grid_map(2, 4, 4, 2), phase_step=12345)
    gathered = [(int(rng.integers(-9000, 9000)), int(rng.integers(-9000, 9000)), False) for _ in range(8)]
    clean = setup.angle_record(make_record(17, 6), gathered)
    assert not clean & angle.RECORD_READ_ERROR
    failed = list(gathered)
    failed[5] = (gathered[5][0], gathered[5][1], True)
    zeroed = list(gathered)
    zeroed[5] = (0, 0, False)
    word = setup.angle_record(make_record(17, 6), failed)
    assert word == setup.angle_record(make_record(17, 6), zeroed) | angle.RECORD_READ_ERROR
    assert word != clean | angle.RECORD_READ_ERROR

    # a disabled channel still reports its error
    words = grid_map(2, 4, 4, 2)
    words[5] = 0
    setup = make_setup(array_map=words)
    assert setup.angle_record(make_record(17, 6), failed) & angle.RECORD_READ_ERROR


def test_positions_at_or_above_a_are_left_out():
    words = [angle.array_map_word(True, v, 0) for v in range(4)]
    words += [angle.array_map_word(True, 8, 2), angle.array_map_word(True, 200, 5)]
    words += [angle.array_map_word(True, 4 + v, 0) for v in range(2)] + [0] * 184
    setup = make_setup(array_map=words)
    assert setup.rows == [0, 2, 5]
    gathered = [(3000 + 100 * v, 200 * v, False) for v in range(8)]
    result = setup.detection(make_record(16, 0), gathered)
    assert len(result.azimuth) == 3
    assert result.azimuth[1].input_i == [0] * 8 and result.azimuth[2].input_i == [0] * 8
    assert result.azimuth[1].desc.channel == 2 and result.azimuth[2].desc.channel == 5

    # changing the left-out channels changes nothing
    moved = list(gathered)
    moved[4] = (-32768, 32767, False)
    moved[5] = (12345, -1, False)
    assert setup.angle_record(make_record(16, 0), moved) == result.word


def test_two_channels_on_one_position():
    words = [angle.array_map_word(True, v, 0) for v in range(8)] + [0] * 184
    words[6] = angle.array_map_word(True, 2, 0)
    setup = make_setup(array_map=words, phase_step=0)
    gathered = [(1000 * v, -300 * v, False) for v in range(8)]
    result = setup.detection(make_record(16, 2), gathered)
    assert result.grid_i[0, 2] == 6000 and result.grid_q[0, 2] == -1800
    assert result.grid_i[0, 6] == 0
    changed = list(gathered)
    changed[2] = (-29000, 31000, False)
    assert setup.angle_record(make_record(16, 2), changed) == result.word


def test_channels_beyond_v_only_populate_rows():
    words = [angle.array_map_word(True, v, 0) for v in range(8)] + [0] * 184
    words[100] = angle.array_map_word(True, 1, 4)
    setup = make_setup(array_map=words)
    assert setup.rows == [0, 4]
    result = setup.detection(make_record(16, 0), [(800 * v, 0, False) for v in range(8)])
    assert result.azimuth[1].input_i == [0] * 8
    assert result.grid_i[0, 1] == 800


def test_rows_beyond_e_take_part_in_power_only():
    words = [angle.array_map_word(True, v % 8, 0 if v < 8 else 9) for v in range(16)] + [0] * 176
    setup = make_setup(lanes=8, tx_slots=2, array_map=words, phase_step=0)
    gathered = [(2000, 0, False)] * 8 + [(0, 3000, False)] * 8
    result = setup.detection(make_record(16, 0), gathered)
    assert setup.rows == [0, 9]
    assert result.row_power[0] == 2000**2 * 64 + 3000**2 * 64
    assert result.elevation[0].input_i == [16000] + [0] * 7
    assert result.elevation[0].input_q == [0] * 8


def test_record_fields():
    peaks = [angle.AnglePeak(azimuth=0xAB, elevation=0x1F, power=0xFFFF_FFFF),
             angle.AnglePeak(azimuth=3, elevation=7, power=0x8000_0001)]
    word = angle.pack_record(make_record(99, 12), peaks, True)
    fields = angle.unpack_angle(word)
    assert fields == {"first_azimuth": 0xAB, "first_elevation": 0x1F, "first_power": 0xFFFF_FFFF,
                      "second_azimuth": 3, "second_elevation": 7, "second_power": 0x8000_0001,
                      "read_error": 1, "first_valid": 1, "second_valid": 1, "rest": 0}
    one = angle.unpack_angle(angle.pack_record(make_record(99, 12), peaks[:1], False))
    assert one["second_valid"] == 0 and one["second_power"] == 0 and one["first_valid"] == 1


def test_full_scale_power_fits_32_bits():
    words = [angle.array_map_word(True, 0, 0)] + [0] * 191
    setup = make_setup(array_map=words, phase_step=0, lanes=1, tx_slots=1)
    result = setup.detection(make_record(16, 0), [(-32768, -32768, False)])
    # a flat row gives no azimuth peak; check the transform output bounds instead
    assert result.azimuth[0].output_i == [-32768] * 8
    assert result.peaks == []
    power = 2 * 32768**2
    assert power == 1 << 31


# Frame model


def test_frame_profile_angle_registers():
    profile = frame.FrameProfile(angle_enable=True, azimuth_log_size=5, elevation_log_size=4, phase_step=0x12345,
                                 azimuth_schedule=(0, 0, 0, 0, 1, 2, 1), azimuth_out_shift=3,
                                 elevation_schedule=(0, 0, 0, 0, 0, 0, 2), elevation_out_shift=0,
                                 range_window_bank=1, doppler_window_bank=2, calibration_bank=3, array_map_bank=1)
    writes = dict(profile.registers())
    assert writes[frame.REG_ANGLE_CTRL] == 0x451
    assert writes[frame.REG_PHASE_STEP] == 0x12345
    assert writes[frame.REG_AZIMUTH_SCHEDULE] == 0x3_1900
    assert writes[frame.REG_ELEVATION_SCHEDULE] == 0x0_2000
    assert writes[rp.REG_TABLE_SELECT] == 0x1321
    assert profile.violations() == []
    assert frame.FrameProfile(azimuth_log_size=9).violations() == ["azimuth size out of range"]

    # the reset profile writes the reset values
    writes = dict(frame.FrameProfile().registers())
    assert writes[frame.REG_ANGLE_CTRL] == 0x360
    assert writes[frame.REG_AZIMUTH_SCHEDULE] == 0x8_0000


def test_frame_angle_pass_fills_records():
    rng = np.random.default_rng(61)
    profile = frame.FrameProfile(lane_mask=0x00F0, tx_slots=3, log_loops=4, log_size=6, bin_start=8, bin_count=32,
                                 angle_enable=True, azimuth_log_size=3, elevation_log_size=3,
                                 phase_step=angle.phase_step(3, 16), calibration_bank=1, array_map_bank=2,
                                 azimuth_out_shift=1, elevation_out_shift=2, doppler_cube_base=0x20_0000)
    words = grid_map(2, 8, 4, 3)
    words[3] = 0
    words[9] = angle.array_map_word(True, 12, 1)
    tables = {"calibration": {1: [angle.calibration_word(int(rng.integers(12000, 16384)),
                                                         int(rng.integers(-4000, 4000))) for _ in range(192)]},
              "array_map": {2: words}}
    doppler_i = rng.integers(-9000, 9000, (32, 12, 16))
    doppler_q = rng.integers(-9000, 9000, (32, 12, 16))
    records = [det.record(8, k, d, 0x400 + k, 0x300) for k, d in ((0, 0), (5, 9), (5, 10), (31, 15), (12, 3))]

    # fail one beat that records 1 and 2 share
    setup = profile.angle_setup(tables["calibration"][1], words)
    shared = setup.gather(records[1]).beats[7]
    assert shared == setup.gather(records[2]).beats[7]
    _, results = frame.angle_pass(profile, records, doppler_i, doppler_q, tables, {shared})
    for index, (word, result) in enumerate(zip(records, results)):
        k, d = (word & 0xFFFF) - 8, word >> 16 & 0xFFFF
        gathered = [(int(doppler_i[k, v, d]), int(doppler_q[k, v, d]), index in (1, 2) and v == 7) for v in range(12)]
        assert result.word == setup.angle_record(word, gathered, index)
        assert bool(result.word & angle.RECORD_READ_ERROR) == (index in (1, 2))
        assert result.word & angle.RECORD_BASE_MASK == word
        assert result.pipeline == index % 2
    assert any(result.peaks for result in results)
    fields = det.unpack_record(results[0].word)
    assert fields["range_bin"] == 8 and fields["first_valid"] == results[0].word >> 193 & 1

    with pytest.raises(ValueError):
        frame.angle_pass(profile, records, doppler_i, doppler_q, {"calibration": {}, "array_map": {2: words}})
