"""Long frame of 4,096 points followed by short frames"""

import cocotb

from sequence_env import CELL_AVERAGING, ORDERED
from test_frame_sequence import run_frames, sequence_profiles
from top_env import report

LONG = dict(lane_mask=0x000F, log_size=12, log_loops=4, group_chirps=1, group_count=16, bin_start=1000,
            bin_count=512, range_schedule=(0, 1, 0, 0, 0, 0, 0), range_out_shift=5,
            doppler_schedule=(0, 0, 0, 0, 0, 0, 1), doppler_out_shift=2, cfar=CELL_AVERAGING)
SHORT = dict(lane_mask=0x0F00, log_size=7, log_loops=5, group_chirps=32, group_count=1, bin_start=16,
             bin_count=64, range_schedule=(0, 0, 0, 0, 0, 0, 1), range_out_shift=3,
             doppler_schedule=(0, 0, 0, 0, 0, 0, 0), doppler_out_shift=2, cfar=ORDERED)
SHORT_FRAMES = 4


@cocotb.test()
async def test_long_then_short_4k(dut):
    """4,096 points with 512 bins kept, then four frames of 128 points and 32 loops, none aborted, all exact."""
    env, errors, _ = await run_frames(dut, "long then short 4k", sequence_profiles(LONG, SHORT, SHORT_FRAMES))
    env.stop_watchdog()
    report(errors, "long then short 4k")
