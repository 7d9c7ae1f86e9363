"""Cyclic Doppler window cut in full frames"""

from dataclasses import replace

import cocotb

from frame_env import (FrameEnv, Target, check_frames, expected_irq, frame_profile, post_budget, run_refusals,
                       scene_events)
from mrs_model import detection as det
from mrs_model import range_path as rp
from top_env import report, seed_for

TRAIN = det.MAX_TRAIN
SNR_DB = 26.0
REFUSAL = "Doppler GUARD leaves no training cell"
CA = det.MODE_CELL_AVERAGE
OS = det.MODE_ORDERED_STATISTIC

# Two lanes, 32 points and one TX slot, at 32 and 16 loops
LONG = frame_profile(lane_mask=0x0003, log_size=5, tx_slots=1, log_loops=5, bin_start=0, bin_count=32,
                     group_chirps=32, group_count=1)
SHORT = replace(LONG, log_loops=4, group_chirps=16)


def cut(base, mode, guard, rank, train=TRAIN, doppler_enable=True, **fields):
    """Return base with the given Doppler window.

    The range window and both offsets are low, so many noise cells reach the
    list and their records show the Doppler pass bit of each.
    """
    return replace(base, cfar=det.CfarSettings(
        mode=mode,
        doppler_enable=doppler_enable,
        range_window=det.Window(train=2, guard=0, rank=1, offset=0x080),
        doppler_window=det.Window(train=train, guard=guard, rank=rank, offset=0x080),
    ), **fields)


FRAMES = [
    ("CA, L = 32, GUARD 8", cut(LONG, CA, 8, 1)),
    ("OS, L = 32, GUARD 8, RANK 64", cut(LONG, OS, 8, 2 * TRAIN)),
    ("OS, L = 16, GUARD 6, RANK 64", cut(SHORT, OS, 6, 2 * TRAIN)),
    ("CA, L = 16, GUARD 6", cut(SHORT, CA, 6, 1)),
]

# Sets refused at L = 16, whose loop count and output shift a taken set would show
REFUSED = [
    ("TRAIN 32 and GUARD 8 at L = 16", cut(SHORT, OS, 8, 2 * TRAIN, range_out_shift=3)),
    ("TRAIN 1 and GUARD 7 at L = 16, DOPPLER_ENABLE 0",
     cut(SHORT, CA, 7, 1, train=1, doppler_enable=False, range_out_shift=3)),
    ("GUARD 7 at L = 16, POST_ENABLE 0", cut(SHORT, CA, 7, 1, post_enable=False, range_out_shift=3)),
]


def per_side(window, loops):
    """TD of the detection chapter, section CFAR."""
    return min(window.guard + window.train, (loops - 1) // 2) - window.guard


def cut_targets(profile):
    """Targets 12 range bins apart, one of them at the Doppler wrap."""
    return [Target(4, 3, SNR_DB), Target(16, profile.loops - 1, SNR_DB), Target(28, profile.loops // 2, SNR_DB)]


def check_cut(env, number, profile):
    """The frame must use the cut Doppler window and the model must report every target."""
    found = env.result(number)
    window = profile.cfar.doppler_window
    expected = 2 * per_side(window, profile.loops)
    _, _, count = det.doppler_pass(found.value, window, profile.cfar.mode)
    errors = []
    if not 1 <= expected // 2 < window.train or (count != expected).any():
        errors.append(f"frame {number}: Doppler n {sorted(set(count.flat))}, the detection chapter gives {expected}")
    reported = found.reported()
    for target in cut_targets(profile):
        cell = (profile.bin_start + target.k, target.d)
        if cell not in reported:
            errors.append(f"frame {number}: stimulus gave no record at {cell}, records {reported}")
    env.progress(f"frame {number}: {expected} Doppler training cells per window, {len(reported)} records")
    return errors


@cocotb.test()
async def test_cfar_cut(dut):
    """TRAIN 32 at L = 32 with GUARD 8 and at L = 16 with GUARD 6, cell averaging and ordered statistic."""
    env = FrameEnv(dut, seed_for("cfar_cut"))
    await env.reset()
    env.start_watchdog(post_budget(LONG, len(FRAMES)), "CFAR cut")
    await env.start_frames(FRAMES[0][1])

    since = 0
    failures = []
    for number, (label, profile) in enumerate(FRAMES):
        if number:
            await env.set_profile(profile)
        env.progress(f"frame {number}: {label}")
        await env.run(scene_events(env.rng, profile, cut_targets(profile)))
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")

        # Check the list, both cubes and the counters against the model
        errors = check_cut(env, number, profile)
        errors += await check_frames(env, [number], since)
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, [number]):
            errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        since = env.cycles()
        failures += [f"frame {number}, {label}: {line}" for line in errors]
        env.progress(f"frame {number}: {len(errors)} mismatches")
    env.stop_watchdog()
    report(failures, "CFAR cut")


@cocotb.test()
async def test_cfar_cut_refused(dut):
    """Doppler GUARD 7 and 8 at L = 16 refused, also with DOPPLER_ENABLE or POST_ENABLE 0, the old profile kept."""
    env = FrameEnv(dut, seed_for("cfar_cut_refused"))
    await env.reset()
    accepted = FRAMES[0][1]
    failures = []
    for label, wrong in REFUSED:
        if wrong.violations() != [REFUSAL]:
            failures.append(f"{label}: the model gives {wrong.violations()}, not only the Doppler window rule")
    env.start_watchdog(post_budget(accepted, 1 + len(REFUSED)), "CFAR cut refused")
    await env.start_frames(accepted)

    def play(number):
        env.progress(f"frame {number}: targets of the L = 32 profile")
        return scene_events(env.rng, accepted, cut_targets(accepted))

    failures += await run_refusals(env, accepted, REFUSED, play, lambda number: check_cut(env, number, accepted),
                                   first_label="TRAIN 32 and GUARD 8 at L = 32")
    env.stop_watchdog()
    report(failures, "CFAR cut refused")
