"""Range load, R = 13 with valids 8 cycles apart"""

import cocotb

from load_env import check_kept_gaps
from test_range_load import run_case
from top_env import report


@cocotb.test()
async def test_range_load_r13_81(dut):
    """R = 13 at 1,024 points, valids 8 cycles apart, the lead-in frame's post-processing fits."""
    await run_case(dut, "r13_81")


@cocotb.test()
async def test_range_load_r13_81_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the case above."""
    report(check_kept_gaps(["range load r13_81"]), "range load idle gaps")
