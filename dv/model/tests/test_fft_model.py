"""FFT and reorder model checks"""

import sys
import time
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import fft, reorder  # noqa: E402
from mrs_model.fixed import rhe, sat  # noqa: E402

FULL_SCALE_16 = 2**15
NOISE_RMS = FULL_SCALE_16 / 4
MEAN_OUTPUTS = 100_000
MAX_24 = 2**23 - 1
MIN_24 = -(2**23)
DEFAULT_SCHEDULE = [0] * 7
SCALING_SCHEDULE = [1, 2, 2, 2, 2, 2, 1]
SQNR_TARGETS = {9: 90.0, 12: 84.0}
MEAN_ERROR_TARGET = 0.02
MAX_CALLS_PER_OUTPUT = 4


def natural_order(re, im, n):
    """Return the complex output indexed by frequency bin."""
    size = 1 << n
    out = np.empty(re.shape, dtype=complex)
    out[..., fft.bitrev(np.arange(size), n)] = re + 1j * im
    return out


def gaussian_input(rng, count, size):
    """Return complex Gaussian noise 12 dB below 16-bit full scale."""
    part_sigma = NOISE_RMS / np.sqrt(2)
    parts = np.rint(rng.normal(0, part_sigma, (2, count, size)))
    parts = np.clip(parts, -FULL_SCALE_16, FULL_SCALE_16 - 1).astype(np.int64)
    return parts[0], parts[1]


# Rounding and clamping


def test_rhe_ties():
    cases = {
        (3, 1): 2,
        (1, 1): 0,
        (-3, 1): -2,
        (5, 2): 1,
        (6, 2): 2,
        (-1, 1): 0,
        (-5, 2): -1,
        (7, 0): 7,
    }
    for (value, shift), expected in cases.items():
        assert rhe(value, shift) == expected, (value, shift)


def test_rhe_matches_exact_rounding():
    values = np.arange(-4096, 4097, dtype=np.int64)
    for shift in range(0, 18):
        got = rhe(values, shift)
        expected = np.array([round(Fraction(int(v), 2**shift)) for v in values], dtype=np.int64)
        assert np.array_equal(got, expected), shift
    big = np.array([2**40 + 2**16, -(2**40) - 2**16, 3 * 2**16, -3 * 2**16], dtype=np.int64)
    assert list(rhe(big, 17)) == [2**23, -(2**23), 2, -2]


def test_sat():
    clamped, changed = sat(np.array([2**23, MAX_24, MIN_24, MIN_24 - 1, 0]), 24)
    assert list(clamped) == [MAX_24, MAX_24, MIN_24, MIN_24, 0]
    assert list(changed) == [True, False, False, True, False]
    assert sat(40000, 16) == (32767, True)
    assert sat(-32768, 16) == (-32768, False)


# Twiddles


def test_twiddle_table():
    table = fft.TWIDDLE_TABLE
    assert len(table) == 1025
    assert table[0] == 131072
    assert table[1024] == 0
    assert table[512] == 92682
    assert all(a >= b for a, b in zip(table, table[1:]))


def test_twiddle_quadrants():
    assert fft.twiddle(4, 0) == (131072, 0)
    assert fft.twiddle(4, 1) == (0, -131072)
    assert fft.twiddle(4, 2) == (-131072, 0)
    assert fft.twiddle(4, 3) == (0, 131072)
    assert fft.twiddle(8, 1) == (92682, -92682)
    assert fft.twiddle(8, 3) == (-92682, -92682)

    # compare every twiddle of the finest resolution with the exact value
    exponent = np.arange(4096)
    wr, wi = fft.twiddle(4096, exponent)
    exact = np.exp(-2j * np.pi * exponent / 4096) * 2**17
    assert np.abs(wr - exact.real).max() <= 0.5
    assert np.abs(wi - exact.imag).max() <= 0.5


def test_cmul_identity_and_clamp():
    x = np.array([MAX_24, MIN_24, 12345, -1])
    re, im, ov = fft.cmul(x, x[::-1], 131072, 0)
    assert np.array_equal(re, x) and np.array_equal(im, x[::-1]) and not ov.any()
    re, im, ov = fft.cmul(MIN_24, MIN_24, *fft.twiddle(8, 1))
    assert (int(re), int(im)) == (MIN_24, 0) and bool(ov)


# Transform against numpy


@pytest.mark.parametrize("n", range(3, 13))
def test_transform_matches_numpy(n):
    size = 1 << n
    rng = np.random.default_rng(n)
    count = max(1, 2**15 // size)
    re = rng.integers(-(2**21), 2**21, (count, size))
    im = rng.integers(-(2**21), 2**21, (count, size))
    out_re, out_im, overflow = fft.transform(re, im, SCALING_SCHEDULE)
    shift = fft.fft_shift_total(n, SCALING_SCHEDULE)
    error = natural_order(out_re, out_im, n) - np.fft.fft(re + 1j * im) / 2**shift
    worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
    rms = np.sqrt(np.mean(error.real**2 + error.imag**2) / 2)
    print(f"n={n} shift={shift} worst={worst:.2f} LSB rms={rms:.2f} LSB")
    assert not overflow.any()
    assert worst <= 4.0
    assert rms <= 1.0


@pytest.mark.parametrize("n", range(3, 13))
def test_default_schedule_matches_numpy(n):
    size = 1 << n
    rng = np.random.default_rng(100 + n)
    re, im = gaussian_input(rng, max(1, 2**14 // size), size)
    out_re, out_im, overflow = fft.transform(re, im, DEFAULT_SCHEDULE)
    error = natural_order(out_re, out_im, n) - np.fft.fft(re + 1j * im)
    assert not overflow.any()

    # rounding noise grows with the size after the first multiplier
    rms = np.sqrt(np.mean(np.abs(error) ** 2) / 2)
    print(f"n={n} rms error {rms:.2f} LSB")
    assert rms <= np.sqrt(size / 4)


def test_batch_equals_single():
    rng = np.random.default_rng(7)
    re = rng.integers(-(2**22), 2**22, (3, 256))
    im = rng.integers(-(2**22), 2**22, (3, 256))
    schedule = [2, 1, 3, 0, 1, 2, 1]
    batch = fft.transform(re, im, schedule)
    for row in range(3):
        single = fft.transform(re[row], im[row], schedule)
        for got, expected in zip(single, batch):
            assert np.array_equal(got, expected[row])


def test_schedule_rules():
    assert [fft.first_active_stage(n) for n in range(3, 13)] == [5, 4, 4, 3, 3, 2, 2, 1, 1, 0]
    assert fft.fft_shift_total(12, [3] * 7) == 14
    assert fft.fft_shift_total(3, [3, 3, 3, 3, 3, 1, 2]) == 3
    assert fft.fft_shift_total(9, [1, 1, 2, 0, 1, 3, 0]) == 5

    rng = np.random.default_rng(8)
    for n in range(3, 13):
        size = 1 << n
        re = rng.integers(-(2**20), 2**20, size)
        im = rng.integers(-(2**20), 2**20, size)
        first = fft.first_active_stage(n)

        # inactive entries are ignored
        active = [1, 0, 2, 1, 0, 2, 1]
        noisy = [3 if k < first else code for k, code in enumerate(active)]
        for got, expected in zip(fft.transform(re, im, noisy), fft.transform(re, im, active)):
            assert np.array_equal(got, expected)

        # code 3 acts as 2
        with_three = [3 if code == 2 else code for code in active]
        for got, expected in zip(fft.transform(re, im, with_three), fft.transform(re, im, active)):
            assert np.array_equal(got, expected)


# Clamping


@pytest.mark.parametrize("level", [MAX_24, MIN_24])
def test_constant_input_clamps(level):
    size = 4096
    constant = np.full(size, level)
    re, im, overflow = fft.transform(constant, constant, DEFAULT_SCHEDULE)
    print(f"level {level} flagged samples {int(overflow.sum())}")
    assert overflow.any()
    assert overflow[0]
    rail = MAX_24 if level > 0 else MIN_24
    assert (re[0], im[0]) == (rail, rail)
    assert not re[1:].any() and not im[1:].any()


def test_alternating_input_clamps_without_wrap():
    n = 12
    size = 1 << n
    signal = np.where(np.arange(size) % 2 == 0, MAX_24, -MAX_24)
    re, im, overflow = fft.transform(signal, signal, DEFAULT_SCHEDULE)
    spectrum = natural_order(re, im, n)
    assert overflow.any()
    assert spectrum[size // 2] == MAX_24 + 1j * MAX_24
    assert re.min() >= MIN_24 and re.max() <= MAX_24
    assert im.min() >= MIN_24 and im.max() <= MAX_24


def test_overflow_flag_modes():
    rng = np.random.default_rng(9)
    re = rng.integers(MIN_24, MAX_24, (4, 1024))
    im = rng.integers(MIN_24, MAX_24, (4, 1024))
    _, _, position = fft.transform(re, im, DEFAULT_SCHEDULE)
    _, _, propagated = fft.transform(re, im, DEFAULT_SCHEDULE, propagate=True)
    assert position.any(axis=-1).all()
    assert np.array_equal(position.any(axis=-1), propagated.any(axis=-1))
    assert not (position & ~propagated).any()


# Numeric targets


@pytest.mark.parametrize("n", sorted(SQNR_TARGETS))
def test_default_schedule_targets(n):
    size = 1 << n
    rng = np.random.default_rng(1000 + n)
    count = -(-MEAN_OUTPUTS // size)
    re, im = gaussian_input(rng, count, size)
    out_re, out_im, overflow = fft.transform(re, im, DEFAULT_SCHEDULE)
    reference = np.fft.fft(re + 1j * im)
    error = natural_order(out_re, out_im, n) - reference

    # measure SQNR and the mean error of each part
    sqnr = 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))
    mean_re = error.real.mean()
    mean_im = error.imag.mean()
    print(f"n={n} outputs={error.size} SQNR={sqnr:.2f} dB (target {SQNR_TARGETS[n]} dB)")
    print(f"n={n} mean error re={mean_re:+.2e} im={mean_im:+.2e} LSB "
          f"(target below {MEAN_ERROR_TARGET})")

    assert error.size >= MEAN_OUTPUTS
    assert not overflow.any()
    assert sqnr >= SQNR_TARGETS[n]
    assert abs(mean_re) < MEAN_ERROR_TARGET
    assert abs(mean_im) < MEAN_ERROR_TARGET


@pytest.mark.parametrize("n", sorted(SQNR_TARGETS))
def test_rounding_bias(n):
    size = 1 << n
    rng = np.random.default_rng(2000 + n)
    count = -(-MEAN_OUTPUTS // size)
    re, im = gaussian_input(rng, count, size)
    reference = np.fft.fft(re + 1j * im)

    # check part of the spectrum, because the mean over all bins cancels here
    out_re, out_im, _ = fft.transform(re, im, DEFAULT_SCHEDULE)
    half = (natural_order(out_re, out_im, n) - reference)[:, 1 : size // 2]
    print(f"n={n} default schedule, mean error over bins 1 to N/2-1: "
          f"re={half.real.mean():+.4f} im={half.imag.mean():+.4f} LSB")
    assert abs(half.real.mean()) < 0.1 and abs(half.imag.mean()) < 0.1

    # check every bin with shifts in S5 and S6
    for schedule in ([0, 0, 0, 0, 0, 1, 1], [0, 0, 0, 0, 0, 2, 2]):
        out_re, out_im, overflow = fft.transform(re, im, schedule)
        shift = fft.fft_shift_total(n, schedule)
        error = natural_order(out_re, out_im, n) - reference / 2**shift
        print(f"n={n} schedule {schedule}, mean error "
              f"re={error.real.mean():+.4f} im={error.imag.mean():+.4f} LSB")
        assert not overflow.any()
        assert abs(error.real.mean()) < MEAN_ERROR_TARGET
        assert abs(error.imag.mean()) < MEAN_ERROR_TARGET


# Reorder


def test_convert():
    re = np.array([3, 40000 * 4, -5])
    im = np.array([-3, 8, -(2**23)])
    i16, q16, clamped = reorder.convert(re, im, 2)
    assert list(i16) == [1, 32767, -1]
    assert list(q16) == [-1, 2, -32768]
    assert list(clamped) == [False, True, True]
    with pytest.raises(ValueError):
        reorder.convert(0, 0, 9)


def test_range_window_output():
    n = 8
    size = 1 << n
    rng = np.random.default_rng(11)
    re = rng.integers(-(2**15), 2**15, size)
    im = rng.integers(-(2**15), 2**15, size)
    schedule = [0, 0, 0, 0, 0, 1, 1]
    desc = reorder.Descriptor(job=reorder.JOB_RANGE, frame=2, channel=77, index=1234, aux=5,
                              out_shift=3, bin_start=10, bin_count=100)
    samples, saturated = reorder.transform_output(re, im, schedule, desc)

    # compare with the FFT model in natural order
    out_re, out_im, _ = fft.transform(re, im, schedule)
    spectrum = natural_order(out_re, out_im, n)
    assert [s.bin for s in samples] == list(range(10, 110))
    assert [s.first for s in samples] == [True] + [False] * 99
    assert [s.last for s in samples] == [False] * 99 + [True]
    for sample in samples:
        value = spectrum[sample.bin]
        assert sample.i == sat(rhe(int(value.real), 3), 16)[0]
        assert sample.q == sat(rhe(int(value.imag), 3), 16)[0]
        tag = (sample.job, sample.frame, sample.channel, sample.index, sample.aux)
        assert tag == (0, 2, 77, 1234, 5)
        assert sample.size == n and sample.shift_total == 2 + 3
        assert not sample.overflow and not sample.ecc_error
    assert saturated == 0


def test_saturate_count_scope():
    size = 64
    signal = np.zeros(size, dtype=np.int64)
    signal[0] = 2**20
    desc = reorder.Descriptor(job=reorder.JOB_RANGE, out_shift=0, bin_start=0, bin_count=8)

    # an impulse clamps every bin, inside and outside the window
    _, written = reorder.transform_output(signal, signal, DEFAULT_SCHEDULE, desc)
    _, read = reorder.transform_output(signal, signal, DEFAULT_SCHEDULE, desc, count_unread=False)
    assert written == size
    assert read == 8


class CallCounter:
    """Count the function calls the interpreter makes, Python and built-in."""

    def __init__(self):
        self.calls = 0

    def _event(self, frame, event, arg):
        if event in ("call", "c_call"):
            self.calls += 1

    def __enter__(self):
        sys.setprofile(self._event)
        return self

    def __exit__(self, *exc):
        sys.setprofile(None)
        return False


def test_pipeline_model_order_and_speed():
    rng = np.random.default_rng(12)
    model = reorder.PipelineModel()
    sizes = [3, 12, 5, 9, 4, 12, 7, 10, 11, 6, 8] * 9

    # start from empty twiddle caches so the count does not depend on test order
    fft._pair_twiddles.cache_clear()
    fft._radix2_twiddles.cache_clear()

    start = time.perf_counter()
    with CallCounter() as counter:
        for count, n in enumerate(sizes):
            size = 1 << n
            re = rng.integers(-(2**15), 2**15, size)
            im = rng.integers(-(2**15), 2**15, size)
            job = reorder.JOB_DOPPLER if count % 2 else reorder.JOB_RANGE
            desc = reorder.Descriptor(job=job, index=count, bin_start=1 if job == 0 else 0,
                                      bin_count=size - 2 if job == 0 else 0, out_shift=count % 9)
            model.push(re, im, DEFAULT_SCHEDULE, desc)
        samples = model.expected()
    elapsed = time.perf_counter() - start
    per_sample = counter.calls / len(samples)
    print(f"{len(sizes)} transforms, {len(samples)} outputs, {counter.calls} calls "
          f"({per_sample:.2f} per output) in {elapsed:.2f} s")

    # transforms leave in issue order with one first and one last each
    indices = [s.index for s in samples if s.first]
    assert indices == list(range(len(sizes)))
    assert sum(s.last for s in samples) == len(sizes)
    assert len(samples) > 100_000

    # Bound the work by calls, not seconds, so a busy machine cannot fail it.
    # Tagging an output takes two calls, and any per-sample arithmetic in
    # Python (a butterfly, a rounding or a clamp) would add several more.
    assert per_sample < MAX_CALLS_PER_OUTPUT
