"""Reorder and output tag model"""

from dataclasses import dataclass

import numpy as np

from . import fft
from .fixed import rhe, sat

SAMPLE_WIDTH = 16
MAX_OUT_SHIFT = 8
JOB_RANGE = 0
JOB_DOPPLER = 1
JOB_AZIMUTH = 2
JOB_ELEVATION = 3


@dataclass
class Descriptor:
    """Transform descriptor fields that reach the output."""

    job: int = JOB_RANGE
    frame: int = 0
    channel: int = 0
    index: int = 0
    aux: int = 0
    out_shift: int = 0
    bin_start: int = 0
    bin_count: int = 0


@dataclass
class OutSample:
    """One reorder output sample with its tag."""

    i: int
    q: int
    job: int
    frame: int
    channel: int
    index: int
    aux: int
    bin: int
    size: int
    shift_total: int
    overflow: bool
    ecc_error: bool
    first: bool
    last: bool


def convert(re24, im24, out_shift):
    """Scale 24-bit parts to 16-bit I and Q, flagging clamped samples."""
    if not 0 <= out_shift <= MAX_OUT_SHIFT:
        raise ValueError(f"out_shift {out_shift} out of range")
    i16, i_clamped = sat(rhe(re24, out_shift), SAMPLE_WIDTH)
    q16, q_clamped = sat(rhe(im24, out_shift), SAMPLE_WIDTH)
    return i16, q16, i_clamped | q_clamped


def read_bins(desc: Descriptor, size: int) -> range:
    """Return the natural bins that a transform sends."""
    if desc.job != JOB_RANGE:
        return range(size)
    if desc.bin_start < 0 or desc.bin_count < 0 or desc.bin_start + desc.bin_count > size:
        raise ValueError("range window exceeds the transform")
    return range(desc.bin_start, desc.bin_start + desc.bin_count)


def transform_output(re_in, im_in, schedule, desc: Descriptor, count_unread: bool = True):
    """Return the output samples of one transform and its saturate count.

    Every sample written to the ring is converted, so clamps in bins outside
    a range window are counted unless count_unread is cleared.
    """
    re_in = np.asarray(re_in, dtype=np.int64)
    if re_in.ndim != 1:
        raise ValueError("transform_output takes one transform")
    size = re_in.shape[0]
    n = size.bit_length() - 1

    # run the FFT in stream order
    re, im, overflow = fft.transform(re_in, im_in, schedule)
    any_overflow = bool(overflow.any())

    # place stream position m at bin bitrev(m)
    natural = fft.bitrev(np.arange(size, dtype=np.int64), n)
    bin_re = np.empty(size, dtype=np.int64)
    bin_im = np.empty(size, dtype=np.int64)
    bin_re[natural] = re
    bin_im[natural] = im

    # convert every written sample
    i16, q16, clamped = convert(bin_re, bin_im, desc.out_shift)

    # read the window in natural order
    bins = read_bins(desc, size)
    if count_unread:
        saturate_count = int(clamped.sum())
    else:
        saturate_count = int(clamped[bins.start:bins.stop].sum())
    shift_total = fft.fft_shift_total(n, schedule) + desc.out_shift

    # tag the samples
    samples = []
    for k in bins:
        samples.append(
            OutSample(
                i=int(i16[k]),
                q=int(q16[k]),
                job=desc.job,
                frame=desc.frame,
                channel=desc.channel,
                index=desc.index,
                aux=desc.aux,
                bin=k,
                size=n,
                shift_total=shift_total,
                overflow=any_overflow,
                ecc_error=False,
                first=k == bins.start,
                last=k == bins.stop - 1,
            )
        )
    return samples, saturate_count


class PipelineModel:
    """Expected output of one FFT and reorder pipeline, in issue order."""

    def __init__(self, count_unread: bool = True):
        self.count_unread = count_unread
        self.saturate_count = 0
        self._samples: list[OutSample] = []
        self.transforms = 0

    def push(self, re_in, im_in, schedule, desc: Descriptor):
        """Add a transform to the expected stream."""
        samples, saturated = transform_output(re_in, im_in, schedule, desc, self.count_unread)
        self._samples.extend(samples)
        self.saturate_count += saturated
        self.transforms += 1
        return samples

    def expected(self) -> list[OutSample]:
        """Return every expected sample of the pushed transforms."""
        return list(self._samples)
