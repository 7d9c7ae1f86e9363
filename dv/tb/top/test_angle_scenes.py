"""Point-target scenes with the angle pass, found within one bin"""

import cocotb

from angle_env import angle_profile, linear_array
from frame_env import FrameEnv, check_frames, miss_report, post_budget, run_scenes
from top_env import report, seed_for

# Eight virtual channels on a line of eight azimuth positions, both windows on
PROFILE = angle_profile(range_window_enable=True, doppler_window_enable=True)
ARRAY_MAP = linear_array(PROFILE.channels, 1 << PROFILE.azimuth_log_size)
SCENES = 3
REQUIRED_FRACTION = 0.95
ANGLE_CYCLES = 20_000


async def run_angle_scenes(dut, label, scenes, batch, check_all):
    env = FrameEnv(dut, seed_for(label))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, scenes) + scenes * ANGLE_CYCLES, label)
    await env.start_frames(PROFILE, array_map=ARRAY_MAP)
    errors, total, misses = await run_scenes(env, PROFILE, scenes, batch, array_map=ARRAY_MAP)
    fraction = miss_report(total, misses)
    if fraction < REQUIRED_FRACTION:
        errors.append(f"{100 * fraction:.1f} % of {total} targets found in range, Doppler and azimuth, at least "
                      f"{100 * REQUIRED_FRACTION:.0f} % required")
    if check_all:
        errors += await check_frames(env, list(range(scenes)), 0, irq_numbers=[0])
    else:
        errors += env.check_memory()
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_angle_scenes(dut):
    """Three scenes of one to three targets at 18 to 24 dB, found in range, Doppler and azimuth."""
    await run_angle_scenes(dut, "angle_scenes", SCENES, SCENES, True)
