"""Full frames to the detection list, bit-exact"""

from dataclasses import replace

import cocotb

from frame_env import (FrameEnv, check_frames, expected_irq, frame_profile, long_stalls, post_budget,
                       random_targets, scene_events)
from mrs_model import detection as det
from mrs_model import range_path as rp
from top_env import report, seed_for

PROFILE = frame_profile(range_window_enable=True, doppler_window_enable=True)
ORDERED = replace(PROFILE, cfar=det.CfarSettings(
    mode=det.MODE_ORDERED_STATISTIC,
    range_window=det.Window(train=6, guard=1, rank=9, offset=0x280),
    doppler_window=det.Window(train=4, guard=2, rank=5, offset=0x300),
))
TARGETS = 4
SNR_DB = (20.0, 30.0)


@cocotb.test()
async def test_frame_exact(dut):
    """Two frames bit-exact to the list: slow memory, then long AW and W stalls at the frame end."""
    env = FrameEnv(dut, seed_for("frame_exact"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 2), "frame exact")
    env.slow_memory()
    await env.start_frames(PROFILE)

    # Run frame 0 with random pauses and up to 400 cycles of latency
    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    env.progress("frame 0: cell averaging, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, PROFILE, targets))
    await env.wait_frames_done(1, 60_000, "frame 0")
    errors = await check_frames(env, [0], 0)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0]):#x}")
    report(errors, "frame 0")

    # Clear the interrupts and commit the ordered-statistic set
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    await env.set_profile(ORDERED)
    since = env.cycles()
    targets = random_targets(env.rng, ORDERED, TARGETS, SNR_DB)
    env.progress("frame 1: ordered statistic, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, ORDERED, targets))

    # Stall AW and W for long stretches from the last chirp on
    env.progress("frame 1: chirps done, AW and W now stall for 100 to 250 cycles at a time")
    env.memory.aw_channel.set_pause_generator(long_stalls(env.pause_rng))
    env.memory.w_channel.set_pause_generator(long_stalls(env.pause_rng))
    await env.wait_frames_done(2, 200_000, "frame 1")
    errors = await check_frames(env, [1], since)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [1]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [1]):#x}")
    frame_number = await env.read(rp.REG_FRAME_NUMBER)
    if frame_number != 1:
        errors.append(f"FRAME_NUMBER {frame_number}, expected 1")
    env.stop_watchdog()
    report(errors, "frame 1")
