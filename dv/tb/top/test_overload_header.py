"""Frame-start at a list header's response"""

import cocotb

from test_overload_sweep import sweep_grant

# Offsets from the response of frame 0's header, which ends its post-processing
HEADER_OFFSETS = (-1, 0)


@cocotb.test()
async def test_start_on_header_response(dut):
    """Frame-start one cycle before and in the cycle of the header response of the frame in post-processing: first
    the waiting frame is aborted, then the finished frame's slot is free and nothing is aborted."""
    await sweep_grant(dut, (), "start on header response", header_offsets=HEADER_OFFSETS)
