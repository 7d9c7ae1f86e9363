"""Frame-start in the cycle of a frame's last valid"""

import cocotb

from test_overload_sweep import sweep_end


@cocotb.test()
async def test_end_same_cycle(dut):
    """Frame-start in the cycle of the last valid of a frame: the valid belongs to the new frame, so the chirp is
    dropped as SHORT and the valid counts in EXTRA_SAMPLES."""
    await sweep_end(dut, (0,), "end same cycle")
