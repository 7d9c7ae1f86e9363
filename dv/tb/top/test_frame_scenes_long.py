"""Point-target acceptance over 200 scenes"""

import cocotb

from frame_env import FrameEnv, frame_profile, miss_report, post_budget, run_scenes
from top_env import report, seed_for

PROFILE = frame_profile()
SCENES = 200
BATCH = 20
REQUIRED_FRACTION = 0.95


@cocotb.test()
async def test_frame_scenes_long(dut):
    """200 scenes of one to three targets at 18 to 24 dB, at least 95 % found within one bin."""
    env = FrameEnv(dut, seed_for("frame_scenes_long"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, SCENES), "frame scenes long")
    await env.start_frames(PROFILE)
    errors, total, misses = await run_scenes(env, PROFILE, SCENES, BATCH)
    fraction = miss_report(total, misses)
    if fraction < REQUIRED_FRACTION:
        errors.append(f"{100 * fraction:.1f} % of {total} targets found, at least {100 * REQUIRED_FRACTION:.0f} % "
                      f"required")
    errors += env.check_memory()
    env.stop_watchdog()
    report(errors, "200 scenes")
