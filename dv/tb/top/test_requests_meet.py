"""W1C writes, counter clears and counter reads meeting an event in the same cycle"""

import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import ChirpStart, TopEnv, player_records, report, seed_for

WATCHDOG_CYCLES = 100_000
STRAY_DELAY = 200
OFFSETS = range(-4, 12)
SETTLE_CYCLES = 40


def stray_chirp():
    """A chirp-start and one valid outside any frame: one EXTRA_SAMPLES event and one EXTRA_CHIRPS event."""
    zero = np.zeros((ingest.NUM_LANES, 1), dtype=np.int64)
    return [ChirpStart(ingest.Chirp(tx_slot=0, i=zero, q=zero.copy(), gaps=np.array([4], dtype=np.int64)),
                       STRAY_DELAY)]


class Host:
    """APB writes driven pin by pin, so their access cycle is known exactly."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    async def wait_cycle(self, cycle):
        """Return at the rising edge after which cycle_count reads cycle."""
        while int(self.dut.cycle_count.value) < cycle:
            await RisingEdge(self.dut.clk)
        if int(self.dut.cycle_count.value) != cycle:
            raise AssertionError(f"cycle {cycle} already passed")

    async def write_at(self, address, value, access_cycle):
        """Write with the access phase in access_cycle; return the cycle in which pready was 1."""
        dut = self.dut
        await self.wait_cycle(access_cycle - 1)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = value
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.apb_pready.value):
                done = int(dut.cycle_count.value)
                break
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return done

    async def read_at(self, address, access_cycle):
        """Read with the access phase in access_cycle; return the data of the cycle in which pready was 1."""
        dut = self.dut
        await self.wait_cycle(access_cycle - 1)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = address
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        while True:
            await FallingEdge(dut.clk)
            if int(dut.apb_pready.value):
                data = int(dut.apb_prdata.value)
                break
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return data

    async def load_player(self, events):
        """Start the player and return the cycle of its load pulse."""
        env, dut = self.env, self.dut
        records = player_records(events)
        os.makedirs(os.path.dirname(env.player_file) or ".", exist_ok=True)
        np.savetxt(env.player_file, records, fmt="%08x", delimiter="")
        dut.player_length.value = len(records)
        dut.player_load.value = 1
        await RisingEdge(dut.clk)
        dut.player_load.value = 0
        return int(dut.cycle_count.value)


async def valid_latency(env, host):
    """Return the cycles from the player load to the stray valid."""
    load = await host.load_player(stray_chirp())
    while not int(env.dut.fe_valid.value):
        await FallingEdge(env.dut.clk)
    latency = int(env.dut.cycle_count.value) - load
    await env.clock_cycles(SETTLE_CYCLES)
    return latency


async def sweep(env, host, latency, address, clear_value, read_address, label):
    """Return, per offset of the clearing write from the valid, what read_address holds afterwards."""
    outcome = {}
    for offset in OFFSETS:
        # Set the bit or count once, then meet a second event with the clearing write
        await host.load_player(stray_chirp())
        await env.clock_cycles(STRAY_DELAY + SETTLE_CYCLES)
        load = await host.load_player(stray_chirp())
        done = await host.write_at(address, clear_value, load + latency + offset)
        await env.clock_cycles(SETTLE_CYCLES)
        outcome[offset] = await env.read(read_address)
        env.progress(f"{label}: write done in cycle {done - load - latency:+d} from the valid, "
                     f"reads {outcome[offset]:#x} after it")
    return outcome


def last_survivor(outcome, kept):
    """Return the last offset at which the event survives the clear, or None without a single step.

    A write before the event leaves it standing and a write after it clears it,
    so the outcomes must be one run of survivors followed by one run of clears.
    """
    survived = [offset for offset in OFFSETS if kept(outcome[offset])]
    if not survived or survived != list(range(OFFSETS[0], survived[-1] + 1)) or survived[-1] == OFFSETS[-1]:
        return None
    return survived[-1]


@cocotb.test()
async def test_w1c_meets_event(dut):
    """The W1C write of EXTRA_SAMPLES and its event meet where the counter clear and the same event meet."""
    env = TopEnv(dut, seed_for("requests_meet"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "requests meet")
    host = Host(env)
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    latency = await valid_latency(env, host)
    env.progress(f"stray valid {latency} cycles after the player load")

    # The counter's own tie rule is checked by the counter unit test, so its step is the reference for the W1C
    irq = await sweep(env, host, latency, rp.REG_IRQ_STATUS, rp.IRQ_EXTRA_SAMPLES, rp.REG_IRQ_STATUS, "W1C")
    count = await sweep(env, host, latency, rp.REG_EXTRA_SAMPLES, 0, rp.REG_EXTRA_SAMPLES, "counter clear")
    errors = []
    irq_step = last_survivor(irq, lambda value: value & rp.IRQ_EXTRA_SAMPLES)
    count_step = last_survivor(count, lambda value: value == 1)
    env.progress(f"the event survives the W1C up to offset {irq_step} and the counter clear up to {count_step}")
    if irq_step is None or count_step is None:
        errors.append(f"no single step seen: W1C {irq}, counter clear {count}")
    elif irq_step != count_step:
        errors.append(f"the event survives the W1C up to offset {irq_step} but the counter clear up to {count_step}")
    env.stop_watchdog()
    report(errors, "requests meet")


@cocotb.test()
async def test_read_meets_event(dut):
    """A counter read in the cycle of an event returns the count before it, as the clear sweep places that cycle."""
    env = TopEnv(dut, seed_for("requests_meet_read"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "read meets event")
    host = Host(env)
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE)
    latency = await valid_latency(env, host)

    # Find the event's cycle by the clear sweep, in which a clear still leaves the count of the event
    count = await sweep(env, host, latency, rp.REG_EXTRA_SAMPLES, 0, rp.REG_EXTRA_SAMPLES, "counter clear")
    event_offset = last_survivor(count, lambda value: value == 1)

    # Read across the event, each time from a cleared counter
    reads, after = {}, {}
    for offset in OFFSETS:
        await env.write(rp.REG_EXTRA_SAMPLES, 0)
        await env.clock_cycles(SETTLE_CYCLES)
        load = await host.load_player(stray_chirp())
        reads[offset] = await host.read_at(rp.REG_EXTRA_SAMPLES, load + latency + offset)
        await env.clock_cycles(STRAY_DELAY + SETTLE_CYCLES)
        after[offset] = await env.read(rp.REG_EXTRA_SAMPLES)
        env.progress(f"read at offset {offset:+d} from the valid returns {reads[offset]}, then {after[offset]}")
    errors = [f"offset {offset:+d}: EXTRA_SAMPLES {value} after the stray valid, expected 1"
              for offset, value in after.items() if value != 1]
    before_event = [offset for offset in OFFSETS if reads[offset] == 0]
    if event_offset is None:
        errors.append(f"no single step in the clear sweep: {count}")
    elif before_event != list(range(OFFSETS[0], event_offset + 1)):
        errors.append(f"reads return the count before the event at offsets {before_event}, expected "
                      f"{OFFSETS[0]:+d} to {event_offset:+d}, the last being the event's cycle from the clear sweep")
    env.progress(f"the event's cycle is offset {event_offset}, reads see the count before it up to offset "
                 f"{before_event[-1] if before_event else None}")
    env.stop_watchdog()
    report(errors, "read meets event")
