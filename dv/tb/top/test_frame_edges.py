"""CFAR windows at the cube edges in full frames"""

from dataclasses import replace

import cocotb

from frame_env import FrameEnv, Target, check_frames, expected_irq, frame_profile, post_budget, scene_events
from mrs_model import detection as det
from mrs_model import range_path as rp
from top_env import report, seed_for

AVERAGE = frame_profile(cfar=det.CfarSettings(
    mode=det.MODE_CELL_AVERAGE,
    range_window=det.Window(train=8, guard=2, rank=8, offset=0x300),
    doppler_window=det.Window(train=4, guard=1, rank=4, offset=0x300),
))
ORDERED = replace(AVERAGE, cfar=det.CfarSettings(
    mode=det.MODE_ORDERED_STATISTIC,
    range_window=det.Window(train=8, guard=2, rank=12, offset=0x300),
    doppler_window=det.Window(train=4, guard=1, rank=6, offset=0x300),
))
SNR_DB = 26.0


def edge_targets(profile):
    """Targets on the first and last range bin and on the first and last Doppler bin."""
    last_bin, last_loop = profile.bin_count - 1, profile.loops - 1
    return [Target(0, 5, SNR_DB), Target(last_bin, 10, SNR_DB), Target(12, 0, SNR_DB), Target(21, last_loop, SNR_DB)]


def check_edges(env, number, profile):
    """The model must report every edge cell, or the frame does not test the edges."""
    reported = env.result(number).reported()
    errors = []
    for target in edge_targets(profile):
        cell = (profile.bin_start + target.k, target.d)
        if cell not in reported:
            errors.append(f"frame {number}: stimulus gave no record at the edge cell {cell}, records {reported}")
    return errors


@cocotb.test()
async def test_frame_edges(dut):
    """Targets at k = 0, k = K - 1, d = 0 and d = L - 1 in cell-averaging and ordered-statistic frames."""
    env = FrameEnv(dut, seed_for("frame_edges"))
    await env.reset()
    env.start_watchdog(post_budget(AVERAGE, 2), "frame edges")
    await env.start_frames(AVERAGE)

    since = 0
    failures = []
    for number, profile in enumerate((AVERAGE, ORDERED)):
        mode = "ordered statistic" if profile.cfar.mode else "cell averaging"
        if number:
            await env.set_profile(profile)
        env.progress(f"frame {number}: {mode}, targets on the four edges")
        await env.run(scene_events(env.rng, profile, edge_targets(profile)))
        await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
        errors = check_edges(env, number, profile)
        errors += await check_frames(env, [number], since)
        status = await env.read(rp.REG_IRQ_STATUS)
        if status != expected_irq(env, [number]):
            errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
        await env.write(rp.REG_IRQ_STATUS, status)
        env.model.irq_status = 0
        since = env.cycles()
        failures += [f"frame {number}, {mode}: {line}" for line in errors]
        env.progress(f"frame {number}: {len(errors)} mismatches")
    env.stop_watchdog()
    report(failures, "frame edges")
