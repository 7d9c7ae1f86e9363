"""Angle pass of more than 1,000 detections under range load"""

import cocotb

from test_angle_load import FULL, run_load


@cocotb.test()
async def test_angle_load_long(dut):
    """About 1,250 detections in the angle pass while the next frame runs range at 80 % load."""
    await run_load(dut, FULL, "angle_load_long")
