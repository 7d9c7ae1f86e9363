"""FIFO tests against a Python queue, for mrs_fifo and mrs_fifo_ram."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from unit_bench import start_in_reset

WIDTH = int(os.environ["UNIT_WIDTH"])
DEPTH = int(os.environ["UNIT_DEPTH"])
CLOCK_NS = 10

# A pop attempt stalls if the oldest word went in this many cycles before
STALL_LATENCY = 3


async def start(dut):
    await start_in_reset(dut, CLOCK_NS, 3, ("in_valid", "in_data", "out_ready"))


class Scoreboard:
    """Reference queue, sampled once per cycle after the outputs settle."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = deque()
        self.pushes = 0
        self.pops = 0
        self.full_cycles = 0
        self.empty_cycles = 0

    def sample(self):
        dut = self.dut
        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)
        level = int(dut.level.value)
        assert level == len(self.queue), f"level {level}, expected {len(self.queue)}"
        assert in_ready == (len(self.queue) < DEPTH), f"in_ready {in_ready} at level {level}"
        if out_valid:
            assert self.queue, "out_valid while empty"
            got = int(dut.out_data.value)
            assert got == self.queue[0], f"out_data {got:x}, expected {self.queue[0]:x}"
        if len(self.queue) == DEPTH:
            self.full_cycles += 1
        if not self.queue:
            self.empty_cycles += 1
        push = int(dut.in_valid.value) and in_ready
        pop = out_valid and int(dut.out_ready.value)
        if pop:
            self.queue.popleft()
            self.pops += 1
        if push:
            self.queue.append(int(dut.in_data.value))
            self.pushes += 1
        return push, pop


@cocotb.test()
async def test_random(dut):
    """Random valid and ready at several rates, data order and flags checked."""
    await start(dut)
    rng = random.Random(11)
    board = Scoreboard(dut)
    phases = [(0.9, 0.2), (0.2, 0.9), (0.5, 0.5), (1.0, 1.0), (0.7, 0.6)]
    cycles_per_phase = max(400, 4 * DEPTH)
    data = rng.getrandbits(WIDTH)
    for in_rate, out_rate in phases:
        for _ in range(cycles_per_phase):
            valid = rng.random() < in_rate
            dut.in_valid.value = valid
            dut.in_data.value = data
            dut.out_ready.value = rng.random() < out_rate
            await ReadOnly()
            push, _ = board.sample()
            await RisingEdge(dut.clk)
            if push:
                data = rng.getrandbits(WIDTH)
            elif not valid:
                data = rng.getrandbits(WIDTH)
        dut._log.info(
            "rates %.1f/%.1f done: %d pushes, %d pops, level %d",
            in_rate, out_rate, board.pushes, board.pops, len(board.queue),
        )
    assert board.full_cycles > 0, "the FIFO never filled"
    assert board.empty_cycles > 0, "the FIFO never emptied"
    dut._log.info("full for %d cycles, empty for %d", board.full_cycles, board.empty_cycles)


@cocotb.test()
async def test_half_rate(dut):
    """One push and one pop every two cycles never stall, at every phase."""
    await start(dut)
    rng = random.Random(12)
    board = Scoreboard(dut)
    words = 200
    for backlog, offset in [(b, o) for b in (0, min(40, DEPTH - 3)) for o in range(4)]:
        # Drain whatever the last round left
        dut.in_valid.value = 0
        dut.out_ready.value = 1
        while True:
            await ReadOnly()
            board.sample()
            await RisingEdge(dut.clk)
            if not board.queue:
                break
        dut.out_ready.value = 0

        # Build a backlog so that pops come from the RAM
        start_cycle = -backlog
        for _ in range(backlog):
            dut.in_valid.value = 1
            dut.in_data.value = rng.getrandbits(WIDTH)
            await ReadOnly()
            board.sample()
            await RisingEdge(dut.clk)

        # Push every other cycle and pop every other cycle from a later start
        push_stalls = 0
        pop_stalls = 0
        pushed = 0
        popped = 0
        push_cycles = deque([start_cycle] * backlog)
        cycle = 0
        data = rng.getrandbits(WIDTH)
        while popped < words + backlog:
            want_push = pushed < words and cycle % 2 == 0
            want_pop = cycle >= offset + 2 and (cycle - offset) % 2 == 0
            dut.in_valid.value = want_push
            dut.in_data.value = data
            dut.out_ready.value = want_pop
            await ReadOnly()
            push, pop = board.sample()
            await RisingEdge(dut.clk)
            if want_push:
                if push:
                    pushed += 1
                    push_cycles.append(cycle)
                    data = rng.getrandbits(WIDTH)
                else:
                    push_stalls += 1
            if want_pop:
                if pop:
                    popped += 1
                    push_cycles.popleft()
                elif push_cycles and push_cycles[0] <= cycle - STALL_LATENCY:
                    pop_stalls += 1
            cycle += 1
        dut._log.info(
            "backlog %d, pop offset %d: %d words, %d push stalls, %d pop stalls",
            backlog, offset, words, push_stalls, pop_stalls,
        )
        assert push_stalls == 0 and pop_stalls == 0, f"stalls at backlog {backlog}, offset {offset}"
