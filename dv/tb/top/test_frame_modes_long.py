"""Mode changes between 4,096-point and 128-point frames"""

import cocotb

from sequence_env import CELL_AVERAGING, ORDERED
from test_frame_modes import FRAMES, run_modes

LONG = dict(log_size=12, log_loops=4, group_chirps=1, group_count=16, bin_start=300, bin_count=256,
            range_schedule=(0, 1, 0, 0, 0, 0, 1), range_out_shift=5,
            doppler_schedule=(0, 0, 0, 0, 0, 1, 0), doppler_out_shift=2, cfar=CELL_AVERAGING)
SHORT = dict(log_size=7, log_loops=7, group_chirps=32, group_count=4, bin_start=16, bin_count=64,
             range_schedule=(0, 0, 0, 0, 0, 0, 0), range_out_shift=3,
             doppler_schedule=(0, 0, 1, 0, 0, 0, 1), doppler_out_shift=1, cfar=ORDERED)


@cocotb.test()
async def test_frame_modes_long(dut):
    """4,096 points and 16 loops alternate with 128 points and 128 loops at 40 Msps, every setting changed."""
    await run_modes(dut, "frame modes long", LONG, SHORT, FRAMES)
