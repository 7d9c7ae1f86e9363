"""Frames faster than post-processing, full length"""

import cocotb

from test_overload import run_dense
from test_overload_sweep import sweep_end, sweep_grant

LONG_FRAMES = 16
END_WINDOW = range(-7, 9)
GRANT_WINDOW = range(-32, 17)


@cocotb.test()
async def test_overload_back_to_back_long(dut):
    """Sixteen frames with the angle pass and long lists, back to back."""
    await run_dense(dut, "back to back", "overload back to back long", LONG_FRAMES)


@cocotb.test()
async def test_overload_middle_long(dut):
    """Sixteen such frames 12,000 cycles apart."""
    await run_dense(dut, "middle", "overload middle long", LONG_FRAMES)


@cocotb.test()
async def test_end_sweep_long(dut):
    """Frame-start at every cycle from 7 before to 8 after the last valid of a frame."""
    await sweep_end(dut, END_WINDOW, "end sweep long")


@cocotb.test()
async def test_grant_sweep_long(dut):
    """Frame-start at every cycle from 32 before to 16 after the first Doppler read of a waiting frame."""
    await sweep_grant(dut, GRANT_WINDOW, "grant sweep long")
