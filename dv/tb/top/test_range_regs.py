"""Register map, access errors, commit and a refused profile"""

from dataclasses import replace

import cocotb

from mrs_model import range_path as rp
from mrs_model import frame as fm
from top_env import RESET_VALUES, TopEnv, frame_budget, frame_events, report, seed_for, start_range, CUBE_BASES

READ_ONLY = (rp.REG_ID, rp.REG_VERSION, rp.REG_STATUS, rp.REG_BANK_BUSY, rp.REG_FRAME_NUMBER, fm.REG_ABORTED_FRAME)
UNMAPPED = (0x02C, 0x0FC, 0x148, 0x14C, 0x18C, 0x1FC, 0x258, 0x300, 0x1000, 0x3FFC,
            0x9000 + 4 * 192, 0x9000 + 4 * 255, 0xA000 + 4 * 200, 0xB000, 0xFFFC)
MISALIGNED = (0x002, 0x101, 0x4003)
BUSY_RANGE_WINDOW_BANK_0 = 0x4000

PROFILE = rp.Profile(
    lane_mask=0x0101,
    log_size=6,
    tx_slots=2,
    log_loops=4,
    bin_start=0,
    bin_count=64,
    group_chirps=32,
    group_count=1,
    range_window_bank=1,
    post_enable=False,
    range_cube_bases=CUBE_BASES,
)

# Bin window past N, refused at the frame-start
REFUSED = replace(PROFILE, bin_start=16)


@cocotb.test()
async def test_registers(dut):
    """Reset values, PSLVERR cases, COMMIT cleared by a shadow write, a refused commit keeps the profile."""
    env = TopEnv(dut, seed_for("regs"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, 2) + 20_000, "registers")
    errors = []

    env.progress(f"reading {len(RESET_VALUES)} reset values")
    for address, value in RESET_VALUES.items():
        seen = await env.read(address)
        if seen != value:
            errors.append(f"reset value of {address:#05x}: expected {value:#010x}, seen {seen:#010x}")

    env.progress("writes to read-only registers")
    for address in READ_ONLY:
        before = await env.read(address)
        _, slave_error = await env.access(address, ~before & 0xFFFF_FFFF)
        after = await env.read(address)
        if not slave_error:
            errors.append(f"write to read-only {address:#05x} without PSLVERR")
        if after != before:
            errors.append(f"read-only {address:#05x} changed from {before:#x} to {after:#x}")

    env.progress(f"{len(UNMAPPED) + len(MISALIGNED)} unmapped or misaligned addresses")
    for address in UNMAPPED + MISALIGNED:
        for value in (None, 0x5A5A_5A5A):
            _, slave_error = await env.access(address, value)
            if not slave_error:
                errors.append(f"{'read' if value is None else 'write'} of {address:#06x} without PSLVERR")
    env.progress("write to range window bank 0, busy after reset")
    _, slave_error = await env.access(BUSY_RANGE_WINDOW_BANK_0, 0x1234)
    if not slave_error:
        errors.append("write to busy range window bank 0 without PSLVERR")
    env.progress("a counter write clears without an error")
    _, slave_error = await env.access(rp.REG_CHIRPS_STORED, 0xFFFF)
    if slave_error:
        errors.append("counter write returned PSLVERR")

    env.progress("COMMIT is set by 1 and cleared by a shadow write")
    await env.write(rp.REG_COMMIT, 1)
    if await env.read(rp.REG_COMMIT) != 1:
        errors.append("COMMIT.PENDING not set by a write of 1")
    await env.write(rp.REG_LANE_MASK, 0x000F)
    if await env.read(rp.REG_COMMIT) != 0:
        errors.append("COMMIT.PENDING not cleared by a shadow write")
    for address, value in RESET_VALUES.items():
        if address not in (rp.REG_ID, rp.REG_VERSION):
            continue
        if await env.read(address) != value:
            errors.append(f"{address:#05x} changed after the error accesses")
    report(errors, "register map")

    # Run a frame with a good profile
    env.progress("frame 0 with a committed profile")
    await start_range(env, PROFILE, irq_enable=rp.IRQ_CONFIG_ERROR)
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 100_000, "frame 0 FRAME_DONE")
    await env.write(rp.REG_IRQ_STATUS, 0xFFFF_FFFF)
    env.model.irq_status = 0

    # Refuse a bad profile and keep the old one
    env.progress("frame 1 after committing BIN_START + K > N")
    await env.set_profile(REFUSED)
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE | rp.IRQ_CONFIG_ERROR, 100_000, "frame 1 FRAME_DONE")
    errors = env.check_memory()
    errors += await env.check_counters()
    if env.model.frames[1].profile != PROFILE:
        errors.append("model did not keep the previous profile")
    if await env.read(rp.REG_COMMIT) != 0:
        errors.append("COMMIT.PENDING still set after the refusal")
    if not int(dut.irq.value):
        errors.append("irq low with CONFIG_ERROR enabled and set")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != env.model.irq_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {env.model.irq_status:#x}")
    if await env.read(rp.REG_FRAME_NUMBER) != 1:
        errors.append("FRAME_NUMBER is not 1 after two frames")
    env.stop_watchdog()
    report(errors, "refused commit")


ANGLE_ENABLE_AZIMUTH_256 = 0x381
ARRAY_MAP_BANK_1 = 1 << 12
ARRAY_MAP_BUSY_1 = 1 << 13
ARRAY_MAP_ENABLE = 1 << 31


class TooManyRows(rp.Profile):
    """A set whose named array-map bank has more populated rows than fit 256 azimuth cells."""

    def violations(self) -> list[str]:
        return super().violations() + ["populated rows times the azimuth size exceed 4,096"]


@cocotb.test()
async def test_array_map_rows_refused(dut):
    """A set naming an array-map bank with 17 populated rows and 256 azimuth cells is refused at the frame-start."""
    env = TopEnv(dut, seed_for("regs_map_rows"))
    await env.reset()
    env.start_watchdog(frame_budget(PROFILE, 2) + 20_000, "array-map rows")
    errors = []

    env.progress("frame 0 with a committed profile")
    await start_range(env, PROFILE, irq_enable=rp.IRQ_CONFIG_ERROR)
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE, 100_000, "frame 0 FRAME_DONE")
    await env.write(rp.REG_IRQ_STATUS, 0xFFFF_FFFF)
    env.model.irq_status = 0

    env.progress("array-map bank 1 with 17 rows, angle pass on with 256 azimuth cells")
    for channel in range(17):
        await env.write(0xA000 + 0x400 + 4 * channel, ARRAY_MAP_ENABLE | channel << 8 | channel)
    for address, value in PROFILE.registers():
        if address == rp.REG_TABLE_SELECT:
            value |= ARRAY_MAP_BANK_1
        if address == rp.REG_FRAME_CTRL:
            value = 1
        await env.write(address, value)
    await env.write(0x13C, ANGLE_ENABLE_AZIMUTH_256)
    env.model.shadow_write()
    await env.write(rp.REG_COMMIT, 1)
    env.model.commit(TooManyRows(**{name: getattr(PROFILE, name) for name in PROFILE.__dataclass_fields__}))
    if await env.read(rp.REG_BANK_BUSY) & ARRAY_MAP_BUSY_1 == 0:
        errors.append("array-map bank 1 not busy while the set is pending")

    env.progress("frame 1 refuses the set and keeps the range-only profile")
    await env.run(frame_events(env.rng, PROFILE))
    await env.wait_irq(rp.IRQ_FRAME_DONE | rp.IRQ_CONFIG_ERROR, 100_000, "frame 1 FRAME_DONE")
    errors += env.check_memory()
    errors += await env.check_counters()
    if await env.read(rp.REG_COMMIT) != 0:
        errors.append("COMMIT.PENDING still set after the refusal")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != env.model.irq_status:
        errors.append(f"IRQ_STATUS {status:#x}, expected {env.model.irq_status:#x}")
    if await env.read(rp.REG_CONFIG_ERRORS) != 1:
        errors.append("CONFIG_ERRORS is not 1 after the refused set")
    env.stop_watchdog()
    report(errors, "array-map rows refused")
