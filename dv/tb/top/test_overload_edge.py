"""Frame-start in the cycle of a frame's last valid"""

import cocotb

from test_overload_sweep import sweep_end


@cocotb.test()
async def test_end_same_cycle(dut):
    """Frame-start in the cycle of the last valid of a frame: the chirp is complete and kept."""
    await sweep_end(dut, (0,), "end same cycle")
