"""AXI read errors during the Doppler pass"""

import cocotb

from frame_env import (FrameEnv, check_frames, expected_irq, frame_profile, post_budget, random_targets,
                       scene_events)
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import CUBE_BASES, report, seed_for

PROFILE = frame_profile()
ERROR_BEATS = 3
TARGETS = 3
SNR_DB = (20.0, 26.0)
NEXT_FRAME_DELAY = 40


@cocotb.test()
async def test_frame_read_error(dut):
    """SLVERR on three beats of frame 0's range cube while frame 1's chirps arrive."""
    env = FrameEnv(dut, seed_for("frame_read_error"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 2), "frame read error")
    env.slow_memory(0.2)
    await env.start_frames(PROFILE)

    # Fail three beats of frame 0, one of them in a target's range bin
    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    beats = fm.beat_addresses(PROFILE, CUBE_BASES[0])
    failing = {int(beats[targets[0].k, 0, 3])}
    while len(failing) < ERROR_BEATS:
        k, v, loop = (int(env.rng.integers(0, limit)) for limit in beats.shape)
        failing.add(int(beats[k, v, loop]))
    env.reader.error_addresses = failing
    env.error_beats[0] = failing
    env.progress("failing read beats " + ", ".join(f"{address:#x}" for address in sorted(failing)))

    # Start frame 1 right after the last chirp of frame 0
    events = scene_events(env.rng, PROFILE, targets)
    events += scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS, SNR_DB),
                           first_delay=NEXT_FRAME_DELAY)
    await env.run(events)
    chirps_end = env.cycles()
    await env.wait_frames_done(2, 80_000, "frames 0 and 1")
    errors = await check_frames(env, [0, 1], 0, irq_numbers=[0])

    # Check the error counter, the first address and the timing of the errors
    sent = env.reader.errors_sent
    env.progress("SLVERR beats sent: " + ", ".join(f"{beat:#x} in burst {burst:#x} at cycle {cycle}"
                                                  for beat, burst, cycle in sent))
    count = await env.read(fm.REG_AXI_READ_ERRORS)
    first = await env.read(fm.REG_FIRST_READ_ERROR_LO) | await env.read(fm.REG_FIRST_READ_ERROR_HI) << 32
    if count != ERROR_BEATS:
        errors.append(f"AXI_READ_ERRORS {count}, expected {ERROR_BEATS}")
    if len(sent) != ERROR_BEATS:
        errors.append(f"{len(sent)} SLVERR beats sent, expected {ERROR_BEATS} (a failing beat was read "
                      f"{'more than once' if len(sent) > ERROR_BEATS else 'never'})")
    if sent and first != sent[0][1]:
        errors.append(f"FIRST_READ_ERROR_ADDR {first:#x}, first failing burst {sent[0][1]:#x}")
    if sent and sent[0][2] > chirps_end:
        errors.append(f"first read error at cycle {sent[0][2]}, after frame 1's chirps ended at {chirps_end}")

    # Check the header bits of both frames and the interrupts
    for number, expected in ((0, 1), (1, 0)):
        header = fm.unpack_header(env.result(number).header)
        if header["read_error"] != expected:
            errors.append(f"model header of frame {number} has read error bit {header['read_error']}")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0, 1], read_error=True):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0, 1], read_error=True):#x}")
    env.stop_watchdog()
    report(errors, "read errors")
