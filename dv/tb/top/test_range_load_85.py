"""Range load, R = 16 at the 85 % limit"""

import cocotb

from load_env import check_kept_gaps
from test_range_load import run_case
from top_env import report


@cocotb.test()
async def test_range_load_r16_85(dut):
    """R = 16 at 1,024 points, 84.7 to 85.0 % load, Doppler and angle work queued throughout."""
    await run_case(dut, "r16_85")


@cocotb.test()
async def test_range_load_r16_85_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the case above."""
    report(check_kept_gaps(["range load r16_85"]), "range load idle gaps")
