"""Sequencer built with 16-point transforms: reset profile"""

import cocotb

from test_sequencer_frames import run_reset_profile

FFT_LOG_MAX_SIZE = 4
ANGLE_LOG_MAX_AZIMUTH = 8


@cocotb.test()
async def test_reset_profile(dut):
    """Frames before the first commit run with 16 points, 16 bins and a 16-point azimuth, as the registers reset."""
    await run_reset_profile(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)
