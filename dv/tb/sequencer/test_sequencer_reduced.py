"""Sequencer built with 16-point transforms: reset profile and the stage shifts in the FFT input tags"""

import cocotb

from test_sequencer_frames import run_reset_profile, run_schedule_fields

FFT_LOG_MAX_SIZE = 4
ANGLE_LOG_MAX_AZIMUTH = 8


@cocotb.test()
async def test_reset_profile(dut):
    """Frames before the first commit run with 16 points, 16 bins and a 16-point azimuth, as the registers reset."""
    await run_reset_profile(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)


@cocotb.test()
async def test_schedule_fields(dut):
    """The 16-point pipelines take fields S4 to S6 of each schedule register at their positions 0 to 2."""
    await run_schedule_fields(dut, FFT_LOG_MAX_SIZE)
