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
    """Bit 48, the count of 4,096, the excess in bits 127:96, LIST_OVERFLOWS and its interrupt."""
    env = FrameEnv(dut, seed_for("header_list_overflow"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE) + OVERFLOW_CYCLES, "list overflow")
    await env.start_frames(PROFILE, irq_enable=rp.IRQ_LIST_OVERFLOW)
    await env.run(lattice_events(env.rng, PROFILE))
    found = env.result(0)
    env.progress(f"model: {len(found.detection.peaks)} peaks, {found.detection.overflow} beyond the table")
    await env.wait_frames_done(1, OVERFLOW_CYCLES, "frame 0")

    errors = env.check_captured(0)
    errors += env.check_cube(0)
    errors += env.check_memory()
    header = fm.unpack_header(found.header)
    if header["count"] != det.MAX_DETECTIONS or not header["overflow"] or header["overflow_count"] == 0:
        errors.append(f"the scene does not overflow the list in the model: {header}")
    count = await env.read(fm.REG_LIST_OVERFLOWS)
    if count != 1:
        errors.append(f"LIST_OVERFLOWS {count}, expected 1")
    status = await env.read(rp.REG_IRQ_STATUS)
    if not status & rp.IRQ_LIST_OVERFLOW:
        errors.append(f"IRQ_STATUS {status:#x} lacks LIST_OVERFLOW")
    if not int(dut.irq.value):
        errors.append("irq low with LIST_OVERFLOW set and enabled")
    env.stop_watchdog()
    report(errors, "list overflow")
