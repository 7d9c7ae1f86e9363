"""List overflow: a frame with more than 4,096 peaks"""

import cocotb
import numpy as np

from frame_env import FrameEnv, frame_profile, post_budget
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import ChirpStart, FrameStart, report, seed_for

NOISE = 1000.0
OVERFLOW_CYCLES = 400_000

# 48 bins by 512 loops; a two-window training set with no guard and no offset
PROFILE = frame_profile(lane_mask=0x0001, log_size=6, tx_slots=1, log_loops=9, bin_start=0, bin_count=48,
                        group_chirps=256, group_count=2, dc_enable=False, range_out_shift=2, doppler_out_shift=5,
                        cfar=det.CfarSettings(mode=det.MODE_CELL_AVERAGE, doppler_enable=False,
                                              range_window=det.Window(train=1, guard=0, rank=1, offset=0)))


def lattice_events(rng, profile):
    """Return a frame whose chirps repeat after N/2 samples and L/2 loops.

    Such a signal has power only in even range and even Doppler bins, so every
    even cell is a strict local maximum among cells of zero: K x L / 4 peaks.
    """
    half_points, half_loops = profile.points // 2, profile.loops // 2
    base_i = np.rint(rng.normal(0, NOISE, (half_loops, half_points))).astype(np.int64)
    base_q = np.rint(rng.normal(0, NOISE, (half_loops, half_points))).astype(np.int64)
    events = [FrameStart()]
    for position in range(profile.positions):
        loop = position % half_loops
        i = np.tile(np.tile(base_i[loop], 2), (ingest.NUM_LANES, 1))
        q = np.tile(np.tile(base_q[loop], 2), (ingest.NUM_LANES, 1))
        gaps = np.array([4] + [ingest.MIN_VALID_SPACING] * (profile.points - 1), dtype=np.int64)
        events.append(ChirpStart(ingest.Chirp(tx_slot=0, i=i, q=q, gaps=gaps), 24))
    return events


@cocotb.test()
async def test_header_list_overflow(dut):
    """Bit 48, the count of 4,096, the excess in bits 127:96, LIST_OVERFLOWS and its interrupt, over two frames."""
    env = FrameEnv(dut, seed_for("header_list_overflow"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 2) + 2 * OVERFLOW_CYCLES, "list overflow")
    await env.start_frames(PROFILE, irq_enable=0)
    errors = []

    # Frame 0 with the interrupt masked
    await env.run(lattice_events(env.rng, PROFILE))
    found = env.result(0)
    env.progress(f"model: {len(found.detection.peaks)} peaks, {found.detection.overflow} beyond the table")
    await env.wait_frames_done(1, OVERFLOW_CYCLES, "frame 0")
    errors += env.check_captured(0)
    errors += env.check_cube(0)
    header = fm.unpack_header(found.header)
    if header["count"] != det.MAX_DETECTIONS or not header["overflow"] or header["overflow_count"] == 0:
        errors.append(f"the scene does not overflow the list in the model: {header}")
    await expect_overflow(env, errors, count=1, enabled=False)

    # Enable, clear by W1C, then frame 1 sets it again
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_LIST_OVERFLOW)
    await env.clock_cycles(4)
    if not int(dut.irq.value):
        errors.append("irq low once LIST_OVERFLOW is enabled")
    await env.write(rp.REG_IRQ_STATUS, rp.IRQ_LIST_OVERFLOW)
    await env.clock_cycles(4)
    if int(dut.irq.value) or await env.read(rp.REG_IRQ_STATUS) & rp.IRQ_LIST_OVERFLOW:
        errors.append("LIST_OVERFLOW or irq still set after the W1C write")
    await env.run(lattice_events(env.rng, PROFILE))
    await env.wait_frames_done(2, OVERFLOW_CYCLES, "frame 1")
    errors += env.check_captured(1)
    errors += env.check_memory()
    await expect_overflow(env, errors, count=2, enabled=True)
    env.stop_watchdog()
    report(errors, "list overflow")


async def expect_overflow(env, errors, count, enabled):
    seen = await env.read(fm.REG_LIST_OVERFLOWS)
    if seen != count:
        errors.append(f"LIST_OVERFLOWS {seen}, expected {count}")
    status = await env.read(rp.REG_IRQ_STATUS)
    if not status & rp.IRQ_LIST_OVERFLOW:
        errors.append(f"IRQ_STATUS {status:#x} lacks LIST_OVERFLOW after overflow {count}")
    await env.clock_cycles(4)
    if int(env.dut.irq.value) != enabled:
        errors.append(f"irq {int(env.dut.irq.value)} after overflow {count} with the enable {int(enabled)}")
    env.progress(f"overflow {count}: LIST_OVERFLOWS {seen}, IRQ_STATUS {status:#x}")
