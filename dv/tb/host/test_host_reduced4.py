"""Host port built with 16-point transforms: size limits and reset sizes"""

import cocotb

from test_host import HostEnv, commit_cases, ddm_set, report, run_reset_profile, run_size_limits

FFT_LOG_MAX_SIZE = 4
ANGLE_LOG_MAX_AZIMUTH = 8


@cocotb.test()
async def test_reset_profile(dut):
    """Range, bin and azimuth sizes reset to 16, the largest of the build, and the reset set is valid."""
    await run_reset_profile(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)


@cocotb.test()
async def test_size_limits(dut):
    """Every transform is limited to 16 points, so a set one step above any limit is refused."""
    await run_size_limits(dut, FFT_LOG_MAX_SIZE, ANGLE_LOG_MAX_AZIMUTH)


@cocotb.test()
async def test_ddm_sizes(dut):
    """At 16 loops a DDM set of M = 2 has eight folded bins and is taken, one of M = 4 is refused."""
    env = HostEnv(dut, 0xDD304)
    env.start_watchdog(10_000, "DDM sizes")
    await env.reset()
    errors = []
    small = {"range_log": 4, "bins": 16, "loops_log": 4}
    cases = [
        ("M 2, L 16, Ld 8", ddm_set(log_bands=1, bands=(1,), **small), True),
        ("M 4, L 16, Ld 4", ddm_set(log_bands=2, bands=(0, 1), doppler_window=(1, 0, 1), **small), False),
    ]
    await commit_cases(env, cases, errors)
    env.stop_watchdog()
    report(errors, "DDM sizes")
