"""Bit-exact reference model of the Mersing-RSP FFT and reorder."""

from . import fft, fixed, reorder

__all__ = ["fft", "fixed", "reorder"]
