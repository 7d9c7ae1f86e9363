"""Unit testbench set-up"""

import os
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

PACKAGE_PATH = os.path.join(os.path.dirname(__file__), "..", "..", "rtl", "pkg", "mrs_pkg.sv")


def load_package():
    """Return the integer localparams of mrs_pkg."""
    with open(PACKAGE_PATH, encoding="utf-8") as handle:
        text = handle.read()
    values = {}
    pattern = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);")
    for name, expression in pattern.findall(text):
        values[name] = eval(expression.replace("/", "//"), {}, dict(values))
    return values


async def reset_after_falling_edge(dut, period_ps, cycles):
    """Hold rst_n low for cycles clock edges, with the clock started after its falling edge."""
    # Start the clock only after rst_n has fallen, so no flop leaves its random state on a clock edge
    dut.rst_n.value = 1
    await Timer(period_ps, unit="ps")
    dut.rst_n.value = 0
    await Timer(period_ps, unit="ps")
    cocotb.start_soon(Clock(dut.clk, period_ps, unit="ps").start(start_high=False))
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def start_in_reset(dut, period_ns, cycles, idle=()):
    """Start the clock with rst_n low and the idle inputs at 0, and release rst_n after cycles edges."""
    cocotb.start_soon(Clock(dut.clk, period_ns, unit="ns").start())
    dut.rst_n.value = 0
    for name in idle:
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, cycles)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
