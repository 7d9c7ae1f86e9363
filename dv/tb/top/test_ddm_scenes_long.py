"""DDM point-target acceptance over 200 scenes"""

import cocotb

from test_ddm_scenes import run_ddm_scenes

SCENES = 200
BATCH = 20


@cocotb.test()
async def test_ddm_scenes_long(dut):
    """200 DDM scenes of one to three targets at 18 to 24 dB, at least 95 % found within one bin in all three."""
    await run_ddm_scenes(dut, "ddm_scenes_long", SCENES, BATCH, False)
