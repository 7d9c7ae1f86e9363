"""Host port built with 16-point transforms: size limits and reset sizes"""

import cocotb

from test_host import run_reset_profile, run_size_limits

FFT_LOG_MAX_SIZE = 4
ANGLE_LOG_MAX_AZIMUTH = 8


@cocotb.test()
async def test_reset_profile(dut):
    """Range, bin and azimuth sizes reset to 16, the largest of the build, and the reset set is valid."""
    await run_reset_profile(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)


@cocotb.test()
async def test_size_limits(dut):
    """Every transform is limited to 16 points, so a set one step above any limit is refused."""
    await run_size_limits(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)
