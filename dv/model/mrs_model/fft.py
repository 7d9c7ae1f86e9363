"""FFT arithmetic model"""

import math
from functools import lru_cache

import numpy as np

from .fixed import rhe, sat

FFT_WIDTH = 24
TWIDDLE_FRAC_BITS = 17
TABLE_RESOLUTION = 4096
QUARTER = TABLE_RESOLUTION // 4
LOG_MIN_SIZE = 3
LOG_MAX_SIZE = 12
NUM_STAGES = 7
LAST_STAGE = NUM_STAGES - 1

TWIDDLE_TABLE = [
    math.floor(math.cos(math.pi * k / 2048) * 2**TWIDDLE_FRAC_BITS + 0.5)
    for k in range(QUARTER + 1)
]
_TABLE = np.array(TWIDDLE_TABLE, dtype=np.int64)


def bitrev(m, n: int):
    """Return the n-bit reversal of m."""
    scalar = not isinstance(m, np.ndarray)
    value = np.asarray(m, dtype=np.int64)
    result = np.zeros_like(value)
    for bit in range(n):
        result |= ((value >> bit) & 1) << (n - 1 - bit)
    return int(result) if scalar else result


def twiddle(resolution: int, exponent):
    """Return (wr, wi) of W_resolution**exponent scaled by 2**17."""
    if resolution < 1 or TABLE_RESOLUTION % resolution:
        raise ValueError(f"bad twiddle resolution {resolution}")
    scalar = not isinstance(exponent, np.ndarray)
    e = np.asarray(exponent, dtype=np.int64)
    if np.any((e < 0) | (e >= resolution)):
        raise ValueError("twiddle exponent out of range")

    # fold onto the quarter-wave table
    position = e * (TABLE_RESOLUTION // resolution)
    quadrant = position >> 10
    offset = position & (QUARTER - 1)
    near = _TABLE[offset]
    far = _TABLE[QUARTER - offset]
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [near, -far, -near], far)
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [far, near, -far], -near)

    wr, wi = cosine, -sine
    if scalar:
        return int(wr), int(wi)
    return wr, wi


def cmul(xr, xi, wr, wi):
    """Multiply x by a twiddle, round and clamp each part to 24 bits."""
    xr = np.asarray(xr, dtype=np.int64)
    xi = np.asarray(xi, dtype=np.int64)
    re, re_clamped = sat(rhe(xr * wr - xi * wi, TWIDDLE_FRAC_BITS), FFT_WIDTH)
    im, im_clamped = sat(rhe(xr * wi + xi * wr, TWIDDLE_FRAC_BITS), FFT_WIDTH)
    return re, im, re_clamped | im_clamped


def first_active_stage(n: int) -> int:
    """Return the index k of the first active position Sk for 2**n points."""
    return (LOG_MAX_SIZE + 1 - n) >> 1


def _stage_shift(code: int) -> int:
    if code not in (0, 1, 2, 3):
        raise ValueError(f"bad schedule code {code}")
    return 2 if code == 3 else code


def fft_shift_total(n: int, schedule: list[int]) -> int:
    """Return the sum of the shifts of the active positions."""
    if len(schedule) != NUM_STAGES:
        raise ValueError("schedule needs one entry per position")
    first = first_active_stage(n)
    return sum(_stage_shift(code) for code in schedule[first:])


def _round_pair(re, im, s):
    re, re_clamped = sat(rhe(re, s), FFT_WIDTH)
    im, im_clamped = sat(rhe(im, s), FFT_WIDTH)
    return re, im, re_clamped | im_clamped


@lru_cache(maxsize=None)
def _pair_twiddles(size: int):
    quarter = size // 4
    t = np.arange(quarter, dtype=np.int64)
    exponent = np.stack([np.zeros_like(t), 2 * t, t, 3 * t])
    return twiddle(size, exponent)


@lru_cache(maxsize=None)
def _radix2_twiddles(size: int):
    return twiddle(size, np.arange(size // 2, dtype=np.int64))


def _radix2(re, im, ov, half, s, propagate):
    shape = re.shape
    blocked = shape[:-1] + (-1, 2, half)
    re = re.reshape(blocked)
    im = im.reshape(blocked)
    ov = ov.reshape(blocked)

    # add and subtract the two halves of every block
    a_re, b_re = re[..., 0, :], re[..., 1, :]
    a_im, b_im = im[..., 0, :], im[..., 1, :]
    sum_re, sum_im, sum_ov = _round_pair(a_re + b_re, a_im + b_im, s)
    diff_re, diff_im, diff_ov = _round_pair(a_re - b_re, a_im - b_im, s)

    # carry the flags
    if propagate:
        inherited = ov[..., 0, :] | ov[..., 1, :]
        sum_ov |= inherited
        diff_ov |= inherited
    else:
        sum_ov |= ov[..., 0, :]
        diff_ov |= ov[..., 1, :]

    out_re = np.stack([sum_re, diff_re], axis=-2).reshape(shape)
    out_im = np.stack([sum_im, diff_im], axis=-2).reshape(shape)
    out_ov = np.stack([sum_ov, diff_ov], axis=-2).reshape(shape)
    return out_re, out_im, out_ov


def _pair(re, im, ov, size, s, propagate):
    shape = re.shape
    quarter = size // 4
    blocked = shape[:-1] + (-1, 4, quarter)
    x_re = re.reshape(blocked)
    x_im = im.reshape(blocked)
    x_ov = ov.reshape(blocked)

    # first butterfly, exact
    u_re = [x_re[..., 0, :] + x_re[..., 2, :], x_re[..., 1, :] + x_re[..., 3, :],
            x_re[..., 0, :] - x_re[..., 2, :], x_re[..., 1, :] - x_re[..., 3, :]]
    u_im = [x_im[..., 0, :] + x_im[..., 2, :], x_im[..., 1, :] + x_im[..., 3, :],
            x_im[..., 0, :] - x_im[..., 2, :], x_im[..., 1, :] - x_im[..., 3, :]]

    # rotate the last quarter by -j
    u_re[3], u_im[3] = u_im[3], -u_re[3]

    # second butterfly with shift
    v = [
        _round_pair(u_re[0] + u_re[1], u_im[0] + u_im[1], s),
        _round_pair(u_re[0] - u_re[1], u_im[0] - u_im[1], s),
        _round_pair(u_re[2] + u_re[3], u_im[2] + u_im[3], s),
        _round_pair(u_re[2] - u_re[3], u_im[2] - u_im[3], s),
    ]
    v_re = np.stack([part[0] for part in v], axis=-2)
    v_im = np.stack([part[1] for part in v], axis=-2)
    v_ov = np.stack([part[2] for part in v], axis=-2)

    # carry the flags
    if propagate:
        v_ov |= np.any(x_ov, axis=-2, keepdims=True)
    else:
        v_ov |= x_ov

    # twiddle by quadrant
    wr, wi = _pair_twiddles(size)
    y_re, y_im, y_ov = cmul(v_re, v_im, wr, wi)
    y_ov |= v_ov
    return y_re.reshape(shape), y_im.reshape(shape), y_ov.reshape(shape)


def transform(re, im, schedule: list[int], propagate: bool = False):
    """Compute one transform, or a batch along the last axis, bit-exactly.

    The input holds 2**n signed 24-bit samples in input order. The output is
    in stream order (position m holds bin bitrev(m, n)) with a per-sample
    overflow flag. A flag follows its stream position by default and ORs in
    the flags of both butterfly operands when propagate is set.
    """
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    if re.shape != im.shape or re.ndim < 1:
        raise ValueError("re and im must have the same shape")
    size = re.shape[-1]
    n = size.bit_length() - 1
    if size != 1 << n or not LOG_MIN_SIZE <= n <= LOG_MAX_SIZE:
        raise ValueError(f"bad transform size {size}")
    if len(schedule) != NUM_STAGES:
        raise ValueError("schedule needs one entry per position")
    low, high = -(1 << (FFT_WIDTH - 1)), (1 << (FFT_WIDTH - 1)) - 1
    if re.min() < low or im.min() < low or re.max() > high or im.max() > high:
        raise ValueError("input exceeds 24 bits")
    shifts = [_stage_shift(code) for code in schedule]
    ov = np.zeros(re.shape, dtype=bool)

    # even sizes start with a radix-2 butterfly and its twiddle
    block = size
    if n % 2 == 0:
        first = first_active_stage(n)
        re, im, ov = _radix2(re, im, ov, size // 2, shifts[first], propagate)
        wr, wi = _radix2_twiddles(size)
        upper = slice(size // 2, size)
        rot_re, rot_im, rot_ov = cmul(re[..., upper], im[..., upper], wr, wi)
        re[..., upper] = rot_re
        im[..., upper] = rot_im
        ov[..., upper] |= rot_ov
        block = size // 2

    # run the pairs down to S5
    while block >= 8:
        stage = first_active_stage(block.bit_length() - 1)
        re, im, ov = _pair(re, im, ov, block, shifts[stage], propagate)
        block //= 4

    # finish with the radix-2 butterfly of S6
    re, im, ov = _radix2(re, im, ov, 1, shifts[LAST_STAGE], propagate)
    return re, im, ov
