"""Range load, R = 15 with valids 9 cycles apart"""

import cocotb

from load_env import check_kept_gaps
from test_range_load import run_case
from top_env import report


@cocotb.test()
async def test_range_load_r15_83(dut):
    """R = 15 at 1,024 points, valids 9 cycles apart, Doppler and angle work queued throughout."""
    await run_case(dut, "r15_83")


@cocotb.test()
async def test_range_load_r15_83_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the case above."""
    report(check_kept_gaps(["range load r15_83"]), "range load idle gaps")
