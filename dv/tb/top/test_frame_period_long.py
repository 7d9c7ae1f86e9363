"""Frames of 4,096 points at and below the shortest frame period"""

import cocotb

from frame_env import frame_profile
from mrs_model import detection as det
from test_frame_period import TARGETS, Case, run_at_period, run_below

# Four lanes at 4,096 points, K = 4,096 and a Doppler CFAR window cut to its widest reach at L = 16 (TD = 5
# after GUARD 2), so that P_min exceeds the chirps
LONG_PROFILE = frame_profile(lane_mask=0x000F, log_size=12, tx_slots=1, log_loops=4, bin_start=0, bin_count=4096,
                             group_chirps=1, group_count=16, range_out_shift=4,
                             cfar=det.CfarSettings(doppler_window=det.Window(train=32, guard=2, rank=32)))
LONG_CASE = Case("4,096 points", LONG_PROFILE, detections=TARGETS)
LONG_FRAMES = 3


@cocotb.test()
async def test_period_keeps_up_4096(dut):
    """N = 4,096 and K = 4,096 at P_min: every frame exact, none waits, each pass as the formula gives."""
    await run_at_period(dut, LONG_CASE, count=LONG_FRAMES)


@cocotb.test()
async def test_period_queues_4096(dut):
    """N = 4,096 one cycle faster than its passes: each frame after the first waits for the one before."""
    await run_below(dut, LONG_CASE, count=LONG_FRAMES)
