"""Fixed-point helpers"""

import numpy as np


def rhe(v, s: int):
    """Return v / 2**s rounded to the nearest integer, ties to even."""
    if s < 0:
        raise ValueError(f"negative shift {s}")
    if s == 0:
        return v
    scalar = not isinstance(v, np.ndarray)
    x = np.asarray(v, dtype=np.int64)

    # split into floor quotient and remainder
    quotient = x >> s
    remainder = x - (quotient << s)
    half = np.int64(1) << (s - 1)

    # round up above half, and at half when the quotient is odd
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    result = quotient + up.astype(np.int64)
    return int(result) if scalar else result


def sat(v, bits: int):
    """Clamp v to a two's complement range of the given width.

    Returns the clamped value and a mask of the values that changed.
    """
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if not isinstance(v, np.ndarray):
        value = int(v)
        clamped = min(max(value, low), high)
        return clamped, clamped != value
    clamped = np.clip(v, low, high).astype(np.int64)
    return clamped, clamped != v
