"""CFAR window fields out of range"""

from dataclasses import replace

import cocotb

from frame_env import FrameEnv, frame_profile, post_budget, random_targets, run_refusals, scene_events
from mrs_model import detection as det
from top_env import CUBE_BASES, report, seed_for

# Small frames, one cube for all three slots because every frame is done before the next frame-start
PROFILE = frame_profile(lane_mask=0x0003, log_size=5, tx_slots=1, log_loops=5, bin_start=0, bin_count=32,
                        group_chirps=32, group_count=1, range_cube_bases=(CUBE_BASES[0],) * 3)
TARGETS = 3
SNR_DB = (20.0, 28.0)
# TRAIN 0 breaks the RANK rule too, because no RANK of 1 or more is within 2 x TRAIN then.
FIELDS = (("train", 0), ("train", det.MAX_TRAIN + 1), ("train", 63), ("guard", det.MAX_GUARD + 1), ("guard", 15))

# Offsets and an output shift that would change the list and the range cube if a refused set were taken
OTHER_OFFSET = 0x180
OTHER_OUT_SHIFT = 3


def refused_set(direction, name, value):
    """Return the profile with one window field out of range and other values that a taken set would show."""
    cfar = replace(PROFILE.cfar,
                   range_window=replace(PROFILE.cfar.range_window, offset=OTHER_OFFSET),
                   doppler_window=replace(PROFILE.cfar.doppler_window, offset=OTHER_OFFSET))
    key = f"{direction.lower()}_window"
    cfar = replace(cfar, **{key: replace(getattr(cfar, key), **{name: value})})
    return replace(PROFILE, cfar=cfar, range_out_shift=OTHER_OUT_SHIFT)


REFUSED = [(f"{direction} {name.upper()} {value}", refused_set(direction, name, value))
           for direction in ("range", "Doppler") for name, value in FIELDS]


@cocotb.test()
async def test_cfar_refusals(dut):
    """TRAIN 0, 33 and 63 and GUARD 9 and 15 in each direction refused, each frame exact with the old profile."""
    env = FrameEnv(dut, seed_for("cfar_refusals"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 1 + len(REFUSED)), "CFAR refusals")
    await env.start_frames(PROFILE)

    def play(number):
        return scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS, SNR_DB))

    failures = await run_refusals(env, PROFILE, REFUSED, play)
    env.stop_watchdog()
    report(failures, "CFAR refusals")
