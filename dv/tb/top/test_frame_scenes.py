"""Point-target scenes, found within one bin"""

import cocotb

from frame_env import FrameEnv, check_frames, frame_profile, miss_report, post_budget, run_scenes
from top_env import report, seed_for

PROFILE = frame_profile()
SCENES = 3
REQUIRED_FRACTION = 0.95


@cocotb.test()
async def test_frame_scenes(dut):
    """Three back-to-back scenes of one to three targets at 18 to 24 dB post-integration SNR."""
    env = FrameEnv(dut, seed_for("frame_scenes"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, SCENES), "frame scenes")
    await env.start_frames(PROFILE)
    errors, total, misses = await run_scenes(env, PROFILE, SCENES, SCENES)
    fraction = miss_report(total, misses)
    if fraction < REQUIRED_FRACTION:
        errors.append(f"{100 * fraction:.1f} % of {total} targets found, at least {100 * REQUIRED_FRACTION:.0f} % "
                      f"required")
    errors += await check_frames(env, list(range(SCENES)), 0, irq_numbers=[0])
    env.stop_watchdog()
    report(errors, "scenes")
