"""Bit-exact reference model of the Mersing-RSP FFT and reorder."""

from . import angle, fft, fixed, reorder

__all__ = ["angle", "fft", "fixed", "reorder"]
