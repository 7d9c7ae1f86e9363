"""CFAR window fields out of range"""

from dataclasses import replace

import cocotb

from frame_env import FrameEnv, check_frames, expected_irq, frame_profile, post_budget, random_targets, scene_events
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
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


async def read_pending(env):
    return await env.read(rp.REG_COMMIT) & 1


@cocotb.test()
async def test_cfar_refusals(dut):
    """TRAIN 0, 33 and 63 and GUARD 9 and 15 in each direction refused, each frame exact with the old profile."""
    env = FrameEnv(dut, seed_for("cfar_refusals"))
    await env.reset()
    frames = 1 + len(REFUSED)
    env.start_watchdog(post_budget(PROFILE, frames), "CFAR refusals")
    await env.start_frames(PROFILE)

    since = 0
    failures = []
    for number in range(frames):
        errors = []
        label = "accepted profile"
        if number:
            label, refused = REFUSED[number - 1]
            window = refused.cfar.range_window if label.startswith("range") else refused.cfar.doppler_window
            if not refused.violations():
                errors.append("the model takes the set")
            await env.set_profile(refused)
            env.progress(f"frame {number}: committed {label}, window word {fm.window_register(window):#010x}")
            if not await read_pending(env):
                errors.append("COMMIT.PENDING reads 0 after the commit")

        # Play a scene and wait for its list
        await env.run(scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS, SNR_DB)))
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
        if env.model.frames[number].profile != PROFILE:
            errors.append("the model took the refused set")

        # Check the list, both cubes, the counters and the refusal
        errors += await check_frames(env, [number], since)
        pending = await read_pending(env)
        config_errors = await env.read(rp.REG_CONFIG_ERRORS)
        status = await env.read(rp.REG_IRQ_STATUS)
        env.progress(f"frame {number}: {label}, COMMIT.PENDING {pending}, CONFIG_ERRORS {config_errors}, "
                     f"IRQ_STATUS {status:#x}")
        if pending:
            errors.append("COMMIT.PENDING still set after the frame-start")
        if config_errors != number:
            errors.append(f"CONFIG_ERRORS {config_errors}, expected {number}")
        if bool(status & rp.IRQ_CONFIG_ERROR) != bool(number):
            errors.append(f"IRQ_STATUS {status:#x}, CONFIG_ERROR expected {int(bool(number))}")
        if status != expected_irq(env, [number]):
            errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        since = env.cycles()
        failures += [f"frame {number}, {label}: {line}" for line in errors]
        env.progress(f"frame {number}: {len(errors)} mismatches")
    env.stop_watchdog()
    report(failures, "CFAR refusals")
