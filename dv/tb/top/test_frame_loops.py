"""Full frame at the largest loop count"""

import cocotb

from angle_env import READ_LATENCY_CYCLES
from frame_env import (MAX_READ_BURSTS, FrameEnv, check_frames, expected_irq, frame_profile, post_budget,
                       random_targets, scene_events)
from mrs_model import range_path as rp
from top_env import report, seed_for

# 512 loops of one TX slot on two lanes at 16 points, so the Doppler window uses all 256 coefficients
PROFILE = frame_profile(lane_mask=0x0201, log_size=4, tx_slots=1, log_loops=9, bin_start=0, bin_count=16,
                        group_chirps=256, group_count=2, range_window_enable=True, doppler_window_enable=True)
TARGETS = 4
SNR_DB = (20.0, 30.0)
CHIRP_GAP = (20, 40)


@cocotb.test()
async def test_frame_loops(dut):
    """A frame of 512 loops bit-exact to the list, with 32 read bursts in flight against 1 us reads."""
    env = FrameEnv(dut, seed_for("frame_loops"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE), "frame loops")
    env.slow_memory()
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    await env.start_frames(PROFILE)

    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    env.progress(f"frame 0: L {PROFILE.loops}, K {PROFILE.bin_count}, V {PROFILE.channels}, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, PROFILE, targets, chirp_gap=CHIRP_GAP,
                               range_table=env.tables.get(PROFILE.range_window_bank),
                               doppler_table=env.doppler_tables.get(PROFILE.doppler_window_bank)))
    await env.wait_frames_done(1, 120_000, "frame 0")
    errors = await check_frames(env, [0], 0)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0]):#x}")
    if env.bus.max_reads != MAX_READ_BURSTS:
        errors.append(f"at most {env.bus.max_reads} read bursts in flight in the Doppler pass, "
                      f"{MAX_READ_BURSTS} expected at {READ_LATENCY_CYCLES} cycles of read latency")
    env.stop_watchdog()
    report(errors, "frame loops")
