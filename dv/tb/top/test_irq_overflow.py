"""LIST_OVERFLOW as an interrupt source"""

import cocotb

from frame_env import LIST_BASES
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from test_header_overflow import PROFILE as OVERFLOW_PROFILE, lattice_events
from test_irq import ALL_BITS, irq_after_settle
from top_env import TopEnv, report, seed_for

# The overflowing frame takes some 274,000 cycles of input, then its post-processing
OVERFLOW_CYCLES = 200_000
OVERFLOW_WATCHDOG_CYCLES = 600_000


@cocotb.test()
async def test_irq_list_overflow(dut):
    """LIST_OVERFLOW from one frame of 6,144 peaks: set with its enable off, raises irq once enabled, cleared by W1C."""
    env = TopEnv(dut, seed_for("irq_list_overflow"))
    await env.reset()
    env.start_watchdog(OVERFLOW_WATCHDOG_CYCLES, "list overflow interrupt")
    await env.set_profile(OVERFLOW_PROFILE)
    await env.write(rp.REG_IRQ_ENABLE, 0)
    await env.enable()
    errors = []

    # One frame whose list overflows, the interrupt masked
    await env.play_segment(lattice_events(env.rng, OVERFLOW_PROFILE))
    status = await env.wait_irq(rp.IRQ_FRAME_DONE, OVERFLOW_CYCLES, "overflowing frame")
    header = int.from_bytes(env.memory.read(LIST_BASES[0], fm.BEAT_BYTES), "little")
    fields = fm.unpack_header(header)
    env.progress(f"list header {fields}")
    if not fields["overflow"] or fields["count"] != det.MAX_DETECTIONS or fields["frame"] != 0:
        errors.append(f"list header {fields}, expected frame 0 with bit 48 and a count of {det.MAX_DETECTIONS}")
    if not status & rp.IRQ_LIST_OVERFLOW:
        errors.append(f"IRQ_STATUS {status:#x} lacks LIST_OVERFLOW")
    if await irq_after_settle(env):
        errors.append("irq high with every enable off")
    count = await env.read(fm.REG_LIST_OVERFLOWS)
    if count != 1:
        errors.append(f"LIST_OVERFLOWS {count}, expected 1")

    # Enable it, then clear it by W1C
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_LIST_OVERFLOW)
    if not await irq_after_settle(env):
        errors.append("irq low with LIST_OVERFLOW set and enabled")
    await env.write(rp.REG_IRQ_STATUS, ~rp.IRQ_LIST_OVERFLOW & ALL_BITS)
    if not await env.read(rp.REG_IRQ_STATUS) & rp.IRQ_LIST_OVERFLOW:
        errors.append("LIST_OVERFLOW cleared by a W1C write of the other bits")
    await env.write(rp.REG_IRQ_STATUS, rp.IRQ_LIST_OVERFLOW)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status & rp.IRQ_LIST_OVERFLOW or await irq_after_settle(env):
        errors.append(f"LIST_OVERFLOW or irq still set after its W1C write (IRQ_STATUS {status:#x})")
    env.progress(f"LIST_OVERFLOWS {count}, IRQ_STATUS {status:#x} after the W1C write")
    env.stop_watchdog()
    report(errors, "list overflow interrupt")
