"""Saturating counter at a reduced width"""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from unit_bench import start_in_reset

WIDTH = int(os.environ["COUNTER_WIDTH"])
INC_WIDTH = int(os.environ["COUNTER_INC_WIDTH"])
LIMIT = (1 << WIDTH) - 1
CLOCK_NS = 10
WATCHDOG_CYCLES = 20_000


async def start(dut):
    await start_in_reset(dut, CLOCK_NS, 3, ("clear", "increment"))
    await FallingEdge(dut.clk)


def next_count(count, clear, increment):
    """A clear and the events of the same cycle leave the count of those events."""
    return min(LIMIT, (0 if clear else count) + increment)


async def drive(dut, steps, label):
    """Apply (clear, increment) per cycle and compare the count after every edge."""
    expected = int(dut.count.value)
    for cycle, (clear, increment) in enumerate(steps):
        dut.clear.value = clear
        dut.increment.value = increment
        await FallingEdge(dut.clk)
        expected = next_count(expected, clear, increment)
        seen = int(dut.count.value)
        assert seen == expected, (f"{label} cycle {cycle}: clear {clear} increment {increment}, "
                                  f"count {seen}, expected {expected}")
    dut.clear.value = 0
    dut.increment.value = 0
    await FallingEdge(dut.clk)
    return expected


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_saturation(dut):
    """Count to the limit one event at a time, stay there, clear, and meet a clear with an event."""
    await start(dut)
    assert int(dut.count.value) == 0, f"count {int(dut.count.value)} after reset"
    cocotb.log.info(f"counter of {WIDTH} bits, limit {LIMIT}")

    count = await drive(dut, [(0, 1)] * (LIMIT + 5), "single events")
    assert count == LIMIT
    cocotb.log.info(f"held at {int(dut.count.value)} after {LIMIT + 5} events")
    await drive(dut, [(0, (1 << INC_WIDTH) - 1)] * 3, "largest increments at the limit")
    await drive(dut, [(1, 0)], "clear at the limit")
    await drive(dut, [(0, 1), (0, 1), (1, 1), (0, 0)], "clear with an event")
    await drive(dut, [(0, 3)] * (LIMIT // 3) + [(0, 2), (0, 1)], "increments across the limit")
    await drive(dut, [(1, 0), (0, 0)], "clear")
    cocotb.log.info("single events, limit, clear and clear with an event passed")


@cocotb.test(timeout_time=WATCHDOG_CYCLES * CLOCK_NS, timeout_unit="ns")
async def test_random(dut):
    """Random clears and increments against the reference, with long runs at the limit."""
    await start(dut)
    rng = random.Random(11)
    steps = []
    for _ in range(4000):
        clear = int(rng.random() < 0.005)
        increment = rng.choice([0, 0, 1, 1, 2, rng.randrange(1 << INC_WIDTH)])
        steps.append((clear, increment))
    limit_cycles = 0
    expected = 0
    for clear, increment in steps:
        expected = next_count(expected, clear, increment)
        limit_cycles += expected == LIMIT
    assert limit_cycles > 100, f"stimulus reaches the limit in only {limit_cycles} cycles"
    await drive(dut, steps, "random")
    cocotb.log.info(f"{len(steps)} random cycles passed, {limit_cycles} of them at the limit")
