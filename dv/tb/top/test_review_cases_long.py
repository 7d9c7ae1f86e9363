"""Design review cases of the range path, full length"""

import cocotb

from test_review_cases import LOAD_60_LONG, run_60_percent


@cocotb.test()
async def test_short_last_group_60_percent_long(dut):
    """R = 12, N = 256, T = 3, L = 32 at 60 % load, G = 4, two frames back to back, then G = 5 refused."""
    await run_60_percent(dut, LOAD_60_LONG, "review_60")
