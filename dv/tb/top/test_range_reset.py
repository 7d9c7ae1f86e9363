"""Reset in mid-traffic"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from mrs_model import range_path as rp
from top_env import (CUBE_BASES, RESET_VALUES, TopEnv, frame_budget, frame_events, report, seed_for, start_range)

PROFILE = rp.Profile(
    lane_mask=0x3000,
    log_size=7,
    tx_slots=3,
    log_loops=4,
    bin_start=32,
    bin_count=64,
    group_chirps=24,
    group_count=2,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

RESET_AFTER = 30_000
RESET_LOW_CYCLES = 3
APB_WAIT_LIMIT = 16
AXI_OUTPUTS = ("axi_awvalid", "axi_wvalid", "axi_bready", "axi_arvalid", "axi_rready")


def quiet_outputs(dut):
    """Return the outputs that reset must hold low and are high."""
    names = AXI_OUTPUTS + ("apb_pready", "irq")
    return [name for name in names if int(getattr(dut, name).value)]


async def first_cycle_read(env, address):
    """Start an APB read in the first cycle with rst_n high and wait for its completion."""
    dut = env.dut
    errors = []
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = address
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for cycle in range(APB_WAIT_LIMIT):
        await FallingEdge(dut.clk)
        if cycle == 0 and quiet_outputs(dut):
            errors.append(f"in the internal reset: {quiet_outputs(dut)} high")
        if int(dut.apb_pready.value):
            value = int(dut.apb_prdata.value)
            error = int(dut.apb_pslverr.value)
            await RisingEdge(dut.clk)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            env.progress(f"first-cycle read completed after {cycle + 1} wait cycles")
            if cycle == 0:
                errors.append("pready already high in the first cycle, inside the internal reset")
            if error:
                errors.append("first-cycle read got PSLVERR")
            return value, errors
    errors.append(f"first-cycle read not completed in {APB_WAIT_LIMIT} cycles")
    return None, errors


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during a frame, an APB read in the first cycle after rst_n rises, then an exact frame."""
    env = TopEnv(dut, seed_for("reset"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, 2), "reset")
    env.memory.latency = (0, 200)
    await start_range(env, PROFILE)

    # Reset the block in the middle of a frame
    player = cocotb.start_soon(env.play_segment(frame_events(env.rng, PROFILE)))
    await env.clock_cycles(RESET_AFTER)
    env.progress(f"reset asserted at cycle {env.cycles()}")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    player.cancel()
    errors = []
    for cycle in range(RESET_LOW_CYCLES):
        await FallingEdge(dut.clk)
        if quiet_outputs(dut):
            errors.append(f"during reset: {quiet_outputs(dut)} high")
    value, more = await first_cycle_read(env, rp.REG_ID)
    errors += more
    if value != RESET_VALUES[rp.REG_ID]:
        errors.append(f"first-cycle read of ID returned {value}")

    # Check reset values and a plain access
    env.model.reset()
    for address in (rp.REG_CTRL, rp.REG_TABLE_SELECT, rp.REG_LANE_MASK, rp.REG_IRQ_ENABLE, rp.REG_CHIRPS_STORED):
        seen = await env.read(address)
        if seen != RESET_VALUES[address]:
            errors.append(f"{address:#05x} reads {seen:#x} after reset, expected {RESET_VALUES[address]:#x}")
    await env.write(rp.REG_IRQ_ENABLE, 0x7FF)
    if await env.read(rp.REG_IRQ_ENABLE) != 0x7FF:
        errors.append("IRQ_ENABLE write lost after reset")
    report(errors, "reset")

    # Run a whole frame on fresh memory
    env.memory.fill(env.rng)
    env.fill = env.memory.words().copy()
    env.progress("full frame after reset")
    await start_range(env, PROFILE)
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 100_000, "FRAME_DONE")
    errors = env.check_memory()
    errors += await env.check_counters()
    env.stop_watchdog()
    report(errors, "frame after reset")
