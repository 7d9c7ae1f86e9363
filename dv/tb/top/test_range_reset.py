"""Reset in mid-traffic"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from abort_env import abort_post, wait_for
from frame_env import LIST_BASES, FrameEnv, check_frames, frame_profile, post_budget, random_targets, scene_events
from mrs_model import angle as angle_model
from mrs_model import frame as fm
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


# Frames with the post-processing passes. Reads answer after 3 to 4 us, longer than a 1 us memory, so that reads
# are still in flight when the reset comes.
POST_PROFILE = frame_profile(range_window_enable=True, doppler_window_enable=True)
POST_READ_LATENCY = (1200, 1600)
POST_TARGETS = 3
POST_SNR_DB = (20.0, 28.0)
FREE_ANGLE_BANK = 2
TABLE_CHANNELS = 8
CHANGED_SHADOW = (rp.REG_LANE_MASK, 0x00F0)

# Registers that the run before the reset must have moved, or the check after it proves nothing
MOVED_BEFORE_RESET = (rp.REG_CTRL, rp.REG_COMMIT, rp.REG_STATUS, rp.REG_IRQ_STATUS, rp.REG_IRQ_ENABLE,
                      rp.REG_BANK_BUSY, rp.REG_FRAME_NUMBER, fm.REG_ABORTED_FRAME, rp.REG_LANE_MASK,
                      rp.REG_TABLE_SELECT, rp.REG_CHIRPS_STORED, fm.REG_FRAMES_DONE, fm.REG_FRAMES_ABORTED,
                      rp.REG_BUSY_CYCLES_0, rp.REG_BUSY_CYCLES_1)


def forget_frames(env):
    """Drop every frame, result and log of the run before a reset that the test drove by hand."""
    env.model.ingest.lanes = env.lanes
    env.model.reset()
    env.results.clear()
    env.range_overflow.clear()
    env.known_slots.clear()
    env.waiting_aborts.clear()
    env._placed = None
    env._image = None
    env.memory.fill(env.rng)
    env.fill = env.memory.words().copy()
    env.reader.bursts.clear()
    env.bus.start()


@cocotb.test()
async def test_reset_in_post(dut):
    """Reset while an aborted Doppler pass drains: quiet ports, every register reset, tables kept, next frame exact."""
    env = FrameEnv(dut, seed_for("reset_post"))
    await env.reset()
    env.start_watchdog(post_budget(POST_PROFILE, 3), "reset in post-processing")
    env.memory.latency = (0, 200)
    env.reader.latency = POST_READ_LATENCY
    await env.start_frames(POST_PROFILE, irq_enable=0x7FF)

    # Fill a free calibration and array-map bank, which a reset keeps and clears
    calibration = [int(env.rng.integers(1, 1 << 32)) for _ in range(TABLE_CHANNELS)]
    array_map = [angle_model.array_map_word(True, channel, channel % 4) for channel in range(TABLE_CHANNELS)]
    for channel in range(TABLE_CHANNELS):
        await env.write(fm.calibration_address(FREE_ANGLE_BANK, channel), calibration[channel])
        await env.write(fm.array_map_address(FREE_ANGLE_BANK, channel), array_map[channel])

    # Complete frame 0, then leave a commit pending while frame 1 runs
    for number in range(2):
        targets = random_targets(env.rng, POST_PROFILE, POST_TARGETS, POST_SNR_DB)
        await env.run(scene_events(env.rng, POST_PROFILE, targets))
        if number == 0:
            await env.wait_frames_done(1, 60_000, "frame 0")
    await env.write(*CHANGED_SHADOW)
    await env.write(rp.REG_COMMIT, 1)

    # Read every register during frame 1's Doppler reads, then abort the pass with reads in flight
    reads_before = env.bus.ar
    await wait_for(env, lambda: env.bus.ar > reads_before, 60_000, "frame 1 Doppler reads")
    addresses = sorted(set(RESET_VALUES) | {fm.REG_ABORTED_FRAME})
    before = {address: await env.read(address) for address in addresses}
    await abort_post(env)
    for address in (fm.REG_ABORTED_FRAME, fm.REG_FRAMES_ABORTED):
        before[address] = await env.read(address)
    in_flight = env.bus.ar - env.bus.r_last
    reset_value = {address: RESET_VALUES.get(address, 0) for address in addresses}
    moved = [address for address in addresses if before[address] != reset_value[address]]
    env.progress(f"{len(moved)} registers away from their reset value, {in_flight} read bursts outstanding")
    errors = [f"stimulus: {address:#05x} still at its reset value before the reset"
              for address in MOVED_BEFORE_RESET if address not in moved]
    if not in_flight:
        errors.append("stimulus: no read burst outstanding at the reset")

    # Reset, then read in the first cycle after it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(RESET_LOW_CYCLES):
        await FallingEdge(dut.clk)
        if quiet_outputs(dut):
            errors.append(f"during reset: {quiet_outputs(dut)} high")
    value, more = await first_cycle_read(env, rp.REG_ID)
    errors += more
    if value != RESET_VALUES[rp.REG_ID]:
        errors.append(f"first-cycle read of ID returned {value}")

    # Check every register, the kept tables and the unwritten array map
    for address in addresses:
        seen = await env.read(address)
        if seen != reset_value[address]:
            errors.append(f"{address:#05x} reads {seen:#x} after the reset, expected {reset_value[address]:#x} "
                          f"(read {before[address]:#x} before it)")
    for channel in range(TABLE_CHANNELS):
        seen = await env.read(fm.calibration_address(FREE_ANGLE_BANK, channel))
        if seen != calibration[channel]:
            errors.append(f"calibration bank {FREE_ANGLE_BANK} entry {channel} reads {seen:#x} after the reset, "
                          f"expected the kept {calibration[channel]:#x}")
        seen = await env.read(fm.array_map_address(FREE_ANGLE_BANK, channel))
        if seen != 0:
            errors.append(f"array-map bank {FREE_ANGLE_BANK} entry {channel} reads {seen:#x} after the reset, "
                          "expected 0 until it is written again")
    for index in (0, 1, POST_PROFILE.points // 2 - 1):
        seen = await env.read(0x4000 + 0x2000 * POST_PROFILE.range_window_bank + 4 * index)
        if seen != env.tables[POST_PROFILE.range_window_bank][index]:
            errors.append(f"range window entry {index} reads {seen:#x} after the reset")
    report(errors, "reset in post-processing")

    # Run frame 0 after the reset on the windows loaded before it
    forget_frames(env)
    await env.set_profile(POST_PROFILE)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()
    targets = random_targets(env.rng, POST_PROFILE, POST_TARGETS, POST_SNR_DB)
    await env.run(scene_events(env.rng, POST_PROFILE, targets))
    await env.wait_frames_done(1, 60_000, "frame after the reset")
    errors = await check_frames(env, [0], 0)
    if env.result(0).list_base != LIST_BASES[0] or env.model.frames[0].slot != 0:
        errors.append(f"frame after the reset in slot {env.model.frames[0].slot}, list base "
                      f"{env.result(0).list_base:#x}, expected slot 0 and {LIST_BASES[0]:#x}")
    if await env.read(rp.REG_FRAME_NUMBER) != 0:
        errors.append("FRAME_NUMBER is not 0 for the first frame after the reset")
    env.stop_watchdog()
    report(errors, "frame after the reset")
