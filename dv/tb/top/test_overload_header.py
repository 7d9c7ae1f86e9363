"""Frame-start at the response that ends a phase"""

import copy
from dataclasses import replace

import cocotb

from mrs_model import frame as fm
from mrs_model import range_path as rp
from overload_env import OverloadEnv, chirp_span
from test_overload_sweep import RUN_CYCLES, SETTLE_CYCLES, SWEEP, describe_stimulus, outcome, run_checks, \
    sweep_frames, sweep_grant
from top_env import report, seed_for

# Offsets from the B handshake, the last that does not see the phase end and the first that does
EDGE_OFFSETS = (fm.PHASE_END_LAG - 1, fm.PHASE_END_LAG)
RANGE_ONLY = replace(SWEEP, post_enable=False)

# Range-only frames of one chirp group each, so three of them are in range processing at once
SHORT_FRAME_CHIRPS = SWEEP.group_chirps

# Frame 2 ends on a group boundary at least this many cycles before the response it meets. A partial last
# group would still hold a chirp-buffer half when frame 3 begins and drop its first chirps as NO_BUFFER.
END_MARGIN = 24


async def play_profile(env, profile, frames, label):
    """Reset, play the frames under one profile, let them settle and decide every frame-start."""
    await env.reset()
    env.restart()
    env.start_watchdog(RUN_CYCLES, label)
    await env.start_frames(profile, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.play_segment([event for events in frames for event in events])
    await env.clock_cycles(SETTLE_CYCLES)
    timeline = env.resolve(frames, profile)
    env.stop_watchdog()
    return timeline


def end_on_group(events, start, before, group):
    """Return the frame's events up to the last whole chirp group whose last valid comes before a cycle."""
    counts = [count for count in range(group, len(events), group) if start + chirp_span(events[:1 + count]) < before]
    if not counts:
        raise ValueError(f"no chirp group of the frame ends before cycle {before}")
    return events[:1 + counts[-1]]


async def sweep_range_end(env, profile, base, number, expected, label):
    """Frame 3's frame-start at each edge offset from frame number's last range write response.

    A frame 2 of more than one chirp group is cut on a group boundary before that response. expected gives the
    outcome of frame 3 at each offset.
    """
    describe_stimulus(env, base)
    reference = await play_profile(env, profile, copy.deepcopy(base[:3]), f"{label} reference")
    end = reference.range_ends.get(number)
    if end is None:
        report([f"stimulus: frame {number} ended no range processing in the reference"], label)
        return
    env.progress(f"{label}: frame {number} range end {end} in the reference, frame-starts {env.frame_starts}")

    # Cut frame 2 on a group boundary before that response, leaving it in range processing
    start = env.frame_starts[2]
    base = copy.deepcopy(base)
    if len(base[2]) - 1 > profile.group_chirps:
        base[2] = end_on_group(base[2], start, end - END_MARGIN, profile.group_chirps)
    last_valid = start + chirp_span(base[2])
    env.progress(f"{label}: frame 2 plays {len(base[2]) - 1} chirps, its last valid at {last_valid}")

    errors, outcomes = [], {}
    for offset in EDGE_OFFSETS:
        frames = copy.deepcopy(base)
        frames[3][0].delay = end + offset - last_valid
        if frames[3][0].delay < 1:
            raise ValueError(f"offset {offset} puts frame 3 before frame 2 ends")
        run = f"{label} offset {offset:+d}"
        timeline = await play_profile(env, profile, frames, run)
        seen = env.frame_starts[3] - timeline.range_ends.get(number, 0)
        in_range = timeline.in_range(env.frame_starts[3], exclude=(3,))
        outcomes[offset] = outcome(timeline)
        env.progress(f"{run}: frame-start 3 at cycle {env.frame_starts[3]}, {seen:+d} from frame {number}'s last range "
                     f"write response at {timeline.range_ends.get(number)}, frames {in_range} in range processing, "
                     f"{outcomes[offset]}")
        if seen != offset:
            errors.append(f"{run}: frame-start {seen:+d} cycles from the response, {offset:+d} intended")
        if outcomes[offset] != expected[offset]:
            errors.append(f"stimulus: {run} gives {outcomes[offset]}, the edge needs {expected[offset]}")
        errors += await run_checks(env, timeline, run)

        # Check FRAMES_DONE once every range-only frame taken has finished
        if not profile.post_enable:
            done = await env.read(fm.REG_FRAMES_DONE)
            env.progress(f"{run}: FRAMES_DONE {done}, the model completes {timeline.slots.completed}")
            if done != timeline.slots.frames_done:
                errors.append(f"{run}: FRAMES_DONE {done}, the model completes {timeline.slots.frames_done}")
    report(errors, label)


@cocotb.test()
async def test_start_on_header_response(dut):
    """Frame-start at the header response of the frame in post-processing and one cycle after: first the waiting
    frame is aborted, then the finished frame's slot is free and nothing is aborted."""
    await sweep_grant(dut, (), "start on header response", header_offsets=EDGE_OFFSETS)


@cocotb.test()
async def test_start_on_range_only_end(dut):
    """Frames 0 to 2 range-only and in range processing: a frame-start at frame 0's last range write response is
    not taken, one cycle later it takes frame 0's slot."""
    label = "start on range-only end"
    env = OverloadEnv(dut, seed_for(label))
    frames = sweep_frames(env)
    base = [events[:1 + SHORT_FRAME_CHIRPS] for events in frames[:3]] + frames[3:]
    expected = {EDGE_OFFSETS[0]: "not taken", EDGE_OFFSETS[1]: "slot 0"}
    await sweep_range_end(env, RANGE_ONLY, base, 0, expected, label)


@cocotb.test()
async def test_start_on_range_end(dut):
    """Frame 0 in post-processing, frames 1 and 2 in range processing: a frame-start at frame 1's last range write
    response is not taken, one cycle later frame 1 is waiting and is aborted."""
    label = "start on range end"
    env = OverloadEnv(dut, seed_for(label))
    expected = {EDGE_OFFSETS[0]: "not taken", EDGE_OFFSETS[1]: "slot 1, frame 1 aborted"}
    await sweep_range_end(env, SWEEP, sweep_frames(env), 1, expected, label)
