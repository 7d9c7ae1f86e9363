"""Host port built at the make gate-top sizes: size limits and reset sizes"""

import cocotb

from test_host import run_reset_profile, run_size_limits

FFT_LOG_MAX_SIZE = 8
ANGLE_LOG_MAX_AZIMUTH = 3
INGEST_NUM_LANES = 4


@cocotb.test()
async def test_reset_profile(dut):
    """The azimuth size resets to 8 points, the largest of the build, and the reset set is valid."""
    await run_reset_profile(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)


@cocotb.test()
async def test_size_limits(dut):
    """Sets at 256 points, 256 loops, 8 azimuth points and lane 3 are accepted, one step above is refused."""
    await run_size_limits(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH, INGEST_NUM_LANES)
