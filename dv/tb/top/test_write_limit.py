"""Cube writer at its limit of outstanding write bursts"""

import cocotb
from cocotb.triggers import FallingEdge

from mrs_model import range_path as rp
from top_env import (CUBE_BASES, MAX_WRITE_BURSTS, TopEnv, frame_budget, frame_events, report, seed_for,
                     start_range)

# One group of 16 lanes x 16 chirps fills a chirp-buffer half, 1,024 tiles
PROFILE = rp.Profile(
    lane_mask=0xFFFF,
    log_size=6,
    tx_slots=1,
    log_loops=4,
    bin_start=0,
    bin_count=64,
    group_chirps=16,
    group_count=1,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

# Tiles leave at up to one per 8 cycles, so 1,500 cycles of B latency asks for about 190 bursts in flight
B_LATENCY = (1400, 1600)


class BurstCount:
    """Write bursts between AW and B handshakes at the AXI port, sampled every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.outstanding = 0
        self.highest = 0
        self.cycles_at_limit = 0
        self.first_at_limit = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self.outstanding += 1
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                self.outstanding -= 1
            self.highest = max(self.highest, self.outstanding)
            if self.outstanding == MAX_WRITE_BURSTS:
                self.cycles_at_limit += 1
                if self.first_at_limit is None:
                    self.first_at_limit = int(dut.cycle_count.value)


@cocotb.test()
async def test_write_limit(dut):
    """Long B latency holds 128 write bursts outstanding, the range cube stays exact."""
    env = TopEnv(dut, seed_for("write_limit"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE) + 40_000, "write limit")
    env.memory.latency = B_LATENCY
    count = BurstCount(dut)

    # Play one frame and wait for its last response
    await start_range(env, PROFILE)
    env.progress(f"frame 0: {PROFILE.lanes} lanes, {PROFILE.positions} chirps of {PROFILE.points} points, "
                 f"B latency {B_LATENCY[0]} to {B_LATENCY[1]} cycles")
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 60_000, "frame 0 FRAME_DONE")
    count.task.cancel()

    # Check the cube, the counters and the burst count at the port
    errors = env.check_memory()
    errors += await env.check_counters()
    env.progress(f"write bursts outstanding at the AXI port: at most {count.highest}, {count.cycles_at_limit} cycles "
                 f"at {MAX_WRITE_BURSTS}, first at cycle {count.first_at_limit}")
    if count.highest < MAX_WRITE_BURSTS:
        errors.append(f"stimulus: at most {count.highest} write bursts outstanding, the limit "
                      f"{MAX_WRITE_BURSTS} was never reached")
    if count.highest > MAX_WRITE_BURSTS:
        errors.append(f"{count.highest} write bursts outstanding, more than {MAX_WRITE_BURSTS}")
    if count.outstanding != 0:
        errors.append(f"{count.outstanding} write bursts still outstanding after FRAME_DONE")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != env.model.irq_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {env.model.irq_status:#x}")
    env.stop_watchdog()
    report(errors, "write limit")
