"""Numeric quality and saturation of the FFT output"""

import numpy as np

import cocotb

from fft_env import FFT_WIDTH, NUM_STAGES, FftEnv, Xform, natural_order, noise_xform, random_desc, run_stream
from mrs_model import fft as model_fft
from mrs_model import reorder as model_reorder

NOISE_LEVEL_DB = -12
SQNR_TARGET_DB = {9: 90.0, 12: 84.0}
MEAN_ERROR_LIMIT = 0.02
MEAN_ERROR_OUTPUTS = 100_000
RAIL_HIGH = (1 << (FFT_WIDTH - 1)) - 1
RAIL_LOW = -(1 << (FFT_WIDTH - 1))


def float_reference(xform):
    """Return numpy.fft.fft of the input, scaled by the FFT shift."""
    shift = model_fft.fft_shift_total(xform.n, xform.schedule)
    return np.fft.fft(xform.re.astype(np.float64) + 1j * xform.im.astype(np.float64)) / 2.0**shift


@cocotb.test()
async def test_sqnr_default_schedule(dut):
    """SQNR and mean rounding error at the 24-bit output for noise 12 dB below full scale."""
    rng = np.random.default_rng(301)
    env = FftEnv(dut)
    await env.reset()
    xforms = [noise_xform(rng, 9, NOISE_LEVEL_DB) for _ in range(40)]
    xforms += [noise_xform(rng, 12, NOISE_LEVEL_DB) for _ in range(20)]
    run = await run_stream(env, xforms, watch_fft=True, label="noise")
    run.check_fft()

    # measure against the float reference in natural order
    groups, _ = run.fft_outputs()
    signal = {n: 0.0 for n in SQNR_TARGET_DB}
    noise = {n: 0.0 for n in SQNR_TARGET_DB}
    errors_re, errors_im = [], []
    for xform, group in zip(xforms, groups):
        reference = float_reference(xform)
        output = natural_order(group["re"], xform.n) + 1j * natural_order(group["im"], xform.n)
        error = output - reference
        signal[xform.n] += float(np.sum(np.abs(reference) ** 2))
        noise[xform.n] += float(np.sum(np.abs(error) ** 2))
        errors_re.append(error.real)
        errors_im.append(error.imag)
    errors_re = np.concatenate(errors_re)
    errors_im = np.concatenate(errors_im)
    assert errors_re.size >= MEAN_ERROR_OUTPUTS, f"only {errors_re.size} outputs measured"

    failures = []
    for n, target in SQNR_TARGET_DB.items():
        sqnr = 10 * np.log10(signal[n] / noise[n])
        dut._log.info("SQNR at %d points: %.2f dB (target at least %.1f dB)", 1 << n, sqnr, target)
        if sqnr < target:
            failures.append(f"SQNR {sqnr:.2f} dB at {1 << n} points")
    mean_re = float(np.mean(errors_re))
    mean_im = float(np.mean(errors_im))
    dut._log.info(
        "mean error over %d outputs: re %.2e LSB, im %.2e LSB (limit %.2f)",
        errors_re.size,
        mean_re,
        mean_im,
        MEAN_ERROR_LIMIT,
    )
    if abs(mean_re) >= MEAN_ERROR_LIMIT or abs(mean_im) >= MEAN_ERROR_LIMIT:
        failures.append(f"mean error re {mean_re:.5f} im {mean_im:.5f}")
    assert not failures, "; ".join(failures)


def constant_xform(rng, re_value, im_value):
    size = 1 << 12
    desc = random_desc(rng, 12, job=model_reorder.JOB_DOPPLER, out_shift=0)
    return Xform(
        n=12,
        re=np.full(size, re_value, dtype=np.int64),
        im=np.full(size, im_value, dtype=np.int64),
        schedule=[0] * NUM_STAGES,
        desc=desc,
    )


@cocotb.test()
async def test_saturation_no_wrap(dut):
    """Full-scale 4,096-point inputs clamp to the rail of the right sign and flag overflow."""
    rng = np.random.default_rng(302)
    env = FftEnv(dut)
    await env.reset()
    size = 1 << 12
    xforms = [
        constant_xform(rng, 32767, 32767),
        constant_xform(rng, RAIL_HIGH, RAIL_HIGH),
        constant_xform(rng, RAIL_LOW, RAIL_LOW),
    ]

    # add a full-scale 16-bit tone at bin 1,000 with its phase in the fourth quadrant
    tone = constant_xform(rng, 0, 0)
    phase = 2 * np.pi * 1000 * np.arange(size) / size - np.pi / 4
    tone.re = np.rint(32767 * np.cos(phase)).astype(np.int64)
    tone.im = np.rint(32767 * np.sin(phase)).astype(np.int64)
    xforms.append(tone)

    run = await run_stream(env, xforms, watch_fft=True, label="full scale")
    run.check_fft()

    # every part beyond 24 bits in the float reference sits on the rail of its sign
    groups, _ = run.fft_outputs()
    failures = []
    for number, (xform, group) in enumerate(zip(xforms, groups)):
        reference = float_reference(xform)
        assert group["overflow"].any(), f"transform {number} raised no overflow flag"
        clamped = 0
        for part, values in (("re", reference.real), ("im", reference.imag)):
            output = natural_order(group[part], xform.n)
            large = np.abs(values) > RAIL_HIGH
            rail = np.where(values[large] > 0, RAIL_HIGH, RAIL_LOW)
            wrong = np.flatnonzero(output[large] != rail)
            clamped += int(large.sum())
            if wrong.size:
                failures.append(f"transform {number} {part}: {wrong.size} parts off the rail")
        dut._log.info("transform %d: %d parts clamped to the correct rail", number, clamped)
        assert clamped > 0, "no clamped part to check"
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_mean_error_late_shift(dut):
    """Mean rounding error over 100,000 outputs at each size, one shift in S5 and one in S6."""
    rng = np.random.default_rng(303)
    env = FftEnv(dut)
    await env.reset()
    schedule = [0, 0, 0, 0, 0, 1, 1]
    xforms = []
    for n in SQNR_TARGET_DB:
        count = -(-MEAN_ERROR_OUTPUTS // (1 << n))
        xforms += [noise_xform(rng, n, NOISE_LEVEL_DB, schedule=list(schedule)) for _ in range(count)]
    run = await run_stream(env, xforms, watch_fft=True, label="late shift")
    run.check_fft()

    # measure the mean of the output error per size against the float reference
    groups, _ = run.fft_outputs()
    errors = {n: [] for n in SQNR_TARGET_DB}
    for xform, group in zip(xforms, groups):
        reference = float_reference(xform)
        output = natural_order(group["re"], xform.n) + 1j * natural_order(group["im"], xform.n)
        errors[xform.n].append(output - reference)
    failures = []
    for n, parts in errors.items():
        error = np.concatenate(parts)
        assert error.size >= MEAN_ERROR_OUTPUTS, f"only {error.size} outputs at {1 << n} points"
        mean_re = float(np.mean(error.real))
        mean_im = float(np.mean(error.imag))
        dut._log.info(
            "late-shift mean error at %d points over %d outputs: re %.4f LSB, im %.4f LSB (limit %.2f)",
            1 << n,
            error.size,
            mean_re,
            mean_im,
            MEAN_ERROR_LIMIT,
        )
        if abs(mean_re) >= MEAN_ERROR_LIMIT or abs(mean_im) >= MEAN_ERROR_LIMIT:
            failures.append(f"{1 << n} points: mean error re {mean_re:.5f} im {mean_im:.5f}")
    assert not failures, "; ".join(failures)
