"""Point-target acceptance with the angle pass over 200 scenes"""

import cocotb

from test_angle_scenes import run_angle_scenes

SCENES = 200
BATCH = 20


@cocotb.test()
async def test_angle_scenes_long(dut):
    """200 scenes of one to three targets at 18 to 24 dB, at least 95 % found within one bin in all three."""
    await run_angle_scenes(dut, "angle_scenes_long", SCENES, BATCH, False)
