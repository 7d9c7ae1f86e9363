"""Two-port RAM tests with FIFO-like access against a Python memory."""

import os
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from unit_bench import start_in_reset

WIDTH = int(os.environ["UNIT_WIDTH"])
DEPTH = int(os.environ["UNIT_DEPTH"])
CLOCK_NS = 10


async def start(dut):
    await start_in_reset(dut, CLOCK_NS, 3, ("we", "re", "waddr", "raddr", "wdata"))


async def stream(dut, rng, cycles, write_rate, read_rate, state):
    """Write and read consecutive addresses, check every read one cycle later."""
    memory = state["memory"]
    written = state["written"]
    read = state["read"]
    expected = None
    reads = 0
    writes = 0
    parked = 0
    for _ in range(cycles):
        # Read only what was written, write only what was read
        do_read = read < written and rng.random() < read_rate
        do_write = written - read < DEPTH + int(do_read) and rng.random() < write_rate
        waddr = written % DEPTH
        raddr = read % DEPTH
        wdata = rng.getrandbits(WIDTH)
        dut.we.value = do_write
        dut.waddr.value = waddr
        dut.wdata.value = wdata
        dut.re.value = do_read
        dut.raddr.value = raddr
        await ReadOnly()
        parked += int(dut.write_blocked.value)
        if expected is not None:
            got = int(dut.rdata.value)
            assert got == expected[1], f"read of {expected[0]} gave {got:x}, expected {expected[1]:x}"
            reads += 1
        expected = (raddr, memory[raddr]) if do_read else None
        if do_write:
            memory[waddr] = wdata
            written += 1
            writes += 1
        if do_read:
            read += 1
        await RisingEdge(dut.clk)
    dut.we.value = 0
    dut.re.value = 0
    await ReadOnly()
    if expected is not None:
        got = int(dut.rdata.value)
        assert got == expected[1], f"read of {expected[0]} gave {got:x}, expected {expected[1]:x}"
        reads += 1
    await RisingEdge(dut.clk)
    state["written"] = written
    state["read"] = read
    state["parked"] = state.get("parked", 0) + parked
    return writes, reads


@cocotb.test()
async def test_stream(dut):
    """Consecutive writes and reads at random and full rates."""
    await start(dut)
    rng = random.Random(21)
    state = {"memory": [None] * DEPTH, "written": 0, "read": 0}
    for write_rate, read_rate in [(1.0, 0.0), (0.0, 1.0), (0.6, 0.6), (1.0, 1.0), (0.9, 0.4), (0.4, 0.9)]:
        writes, reads = await stream(dut, rng, 1000, write_rate, read_rate, state)
        dut._log.info(
            "rates %.1f/%.1f: %d writes, %d reads checked, %d words held",
            write_rate, read_rate, writes, reads, state["written"] - state["read"],
        )
        assert writes + reads > 0, "no access in this phase"
    dut._log.info("%d writes were parked", state["parked"])
    assert state["parked"] > 0, "no write was parked"


@cocotb.test()
async def test_full_rate(dut):
    """A write and a read every cycle, with the read close behind the write."""
    await start(dut)
    rng = random.Random(22)
    state = {"memory": [None] * DEPTH, "written": 0, "read": 0}
    for lag in (1, 2, 3, DEPTH // 2, DEPTH - 1):
        # Let the write pointer run ahead by the lag
        while state["written"] - state["read"] < lag:
            await stream(dut, rng, 1, 1.0, 0.0, state)
        writes, reads = await stream(dut, rng, 500, 1.0, 1.0, state)
        dut._log.info("lag %d: %d writes, %d reads checked", lag, writes, reads)
        assert writes == 500 and reads == 500, "full rate not kept"
    dut._log.info("%d writes were parked", state["parked"])
    assert state["parked"] > 0, "no write was parked"


@cocotb.test()
async def test_parked_read(dut):
    """Reads of a parked address and of an address written in the same cycle."""
    await start(dut)
    rng = random.Random(23)
    memory = {}

    async def cycle(write=None, read=None):
        dut.we.value = write is not None
        dut.re.value = read is not None
        if write is not None:
            dut.waddr.value = write[0]
            dut.wdata.value = write[1]
        if read is not None:
            dut.raddr.value = read
        await ReadOnly()
        blocked = int(dut.write_blocked.value)
        hit = int(dut.read_hits_park.value)
        expected = memory.get(read) if read is not None else None
        if write is not None:
            memory[write[0]] = write[1]
        await RisingEdge(dut.clk)
        return blocked, hit, expected

    async def check(expected):
        dut.we.value = 0
        dut.re.value = 0
        await ReadOnly()
        got = int(dut.rdata.value)
        assert got == expected, f"read gave {got:x}, expected {expected:x}"

    # Fill every address
    for address in range(DEPTH):
        await cycle(write=(address, rng.getrandbits(WIDTH)))

    checked = 0
    for address in range(2, DEPTH):
        # Park a write behind a read of the same bank, then read it back
        blocked, _, expected = await cycle(write=(address, rng.getrandbits(WIDTH)), read=address - 2)
        assert blocked, f"write of {address} not parked"
        _, hit, _ = await cycle(read=address)
        assert hit, f"read of {address} missed the parking register"
        await check(memory[address])
        await RisingEdge(dut.clk)

        # Keep the parked write waiting behind a second read of its bank
        if address >= 4:
            await cycle(write=(address, rng.getrandbits(WIDTH)), read=address - 2)
            _, hit, expected = await cycle(read=address - 4)
            assert not hit, f"read of {address - 4} hit the parking register"
            await check(expected)
            await RisingEdge(dut.clk)
            await cycle(read=address)
            await check(memory[address])
            await RisingEdge(dut.clk)
            checked += 2

        # Read and write one address in the same cycle
        _, _, expected = await cycle(write=(address, rng.getrandbits(WIDTH)), read=address)
        await check(expected)
        await RisingEdge(dut.clk)
        checked += 2
    dut._log.info("%d directed reads checked", checked)
