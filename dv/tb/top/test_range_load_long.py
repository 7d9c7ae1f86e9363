"""Range load, every frame at 1,024 points"""

import cocotb

from load_env import check_kept_gaps, kept_gaps
from test_range_load import run_case
from top_env import report


@cocotb.test()
async def test_range_load_long_r16_80(dut):
    """R = 16, valids 10 cycles apart, three full frames, each post-processing fits in the next frame."""
    await run_case(dut, "r16_80", full=True)


@cocotb.test()
async def test_range_load_long_r16_84(dut):
    """R = 16, valids 9 and 10 cycles apart, three full frames, Doppler and angle work queued throughout."""
    await run_case(dut, "r16_84", full=True)


@cocotb.test()
async def test_range_load_long_r16_85(dut):
    """R = 16, valids 9, 9, 10, 9 and 10 cycles apart, three full frames at 85 %, Doppler and angle work queued."""
    await run_case(dut, "r16_85", full=True)


@cocotb.test()
async def test_range_load_long_r15_83(dut):
    """R = 15, valids 9 cycles apart, three full frames, Doppler and angle work queued throughout."""
    await run_case(dut, "r15_83", full=True)


@cocotb.test()
async def test_range_load_long_r13_81(dut):
    """R = 13, valids 8 cycles apart, three full frames, each post-processing fits in the next frame."""
    await run_case(dut, "r13_81", full=True)


@cocotb.test()
async def test_range_load_long_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the R = 16 and R = 15 cases."""
    report(check_kept_gaps([f"range load {key}" for key in ("r16_80", "r16_84", "r15_83")]), "range load idle gaps")


@cocotb.test()
async def test_range_load_long_r13_81_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the R = 13 case."""
    label = "range load r13_81"
    if label not in kept_gaps:
        raise RuntimeError(f"{label}: idle gaps never measured, its test did not get that far")
    report(check_kept_gaps([label]), "range load idle gaps")


@cocotb.test()
async def test_range_load_long_r16_85_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the 85 % case."""
    report(check_kept_gaps(["range load r16_85"]), "range load idle gaps")
