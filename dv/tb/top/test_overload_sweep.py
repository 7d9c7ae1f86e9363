"""Frame-start swept over the end of a frame and over a Doppler grant"""

import copy

import cocotb

from frame_env import frame_profile
from mrs_model import range_path as rp
from overload_env import OverloadEnv, chirp_span, post_period, range_period
from test_frame_period import chirp_cycles, period_frames
from top_env import report, seed_for

# Eight lanes in three TX slots, 16 points, 16 loops, groups of 8 chirps
SWEEP = frame_profile(lane_mask=0x0F0F, log_size=4, tx_slots=3, log_loops=4, bin_start=0, bin_count=16,
                      group_chirps=8, group_count=6)
FRAME_GAP = 24
SWEEP_FRAMES = 4
SETTLE_CYCLES = 6_000
RUN_CYCLES = 60_000

# Offsets of frame 3's frame-start from frame 2's last valid, and from frame 1's first Doppler read. The
# frame-start in the cycle of the last valid fails and runs by name only, in test_overload_edge.
END_OFFSETS = (-1, 1)
GRANT_OFFSETS = (-40, -2, 12)


def sweep_frames(env):
    frames, _ = period_frames(env.rng, SWEEP, SWEEP_FRAMES, chirp_cycles(SWEEP) + FRAME_GAP)
    return frames


async def play_run(env, frames, label, cut=()):
    """Reset, play the frames, let the last one finish its range writes and decide every frame-start."""
    await env.reset()
    env.restart()
    env.start_watchdog(RUN_CYCLES, label)
    await env.start_frames(SWEEP, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.play_segment([event for events in frames for event in events])
    await env.clock_cycles(SETTLE_CYCLES)
    timeline = env.resolve(frames, SWEEP, cut)
    env.stop_watchdog()
    return timeline


async def run_checks(env, timeline, label):
    """Tiles in their own frames' cubes, no aborted frame that read, counters as the model."""
    errors = [f"{label}: {message}" for message in timeline.errors]
    errors += [f"{label}: {message}" for message in env.owner_errors() + env.range_tile_errors()]
    for number in timeline.slots.aborted:
        if timeline.first_reads.get(number) is not None:
            errors.append(f"{label}: frame {number} read its cube at cycle {timeline.first_reads[number]} and was "
                          "aborted")
    errors += [f"{label}: {message}" for message in await env.check_counters_by_slot(timeline, post_counts=False)]
    return errors


def outcome(timeline, number=SWEEP_FRAMES - 1):
    decision = timeline.slots.decisions[number]
    if not decision.taken:
        return "not taken"
    return f"slot {decision.slot}" + (f", frame {decision.victim} aborted" if decision.victim is not None else "")


def describe_stimulus(env, frames):
    span = chirp_span(frames[0])
    env.progress(f"frames of {span} cycles, minimum range period {range_period(SWEEP)}, post-processing period "
                 f"about {post_period(SWEEP)}")


async def sweep_end(dut, offsets, label="end sweep"):
    """Frame 3's frame-start from before to after the cycle of frame 2's last valid, with frame 1 waiting."""
    env = OverloadEnv(dut, seed_for(label))
    base = sweep_frames(env)
    describe_stimulus(env, base)
    errors, victims = [], []
    for offset in offsets:
        frames = copy.deepcopy(base)
        last = frames[2][-1].chirp
        points = SWEEP.points
        if offset < 0:
            # Cut the last chirp one valid short and start the frame before that valid would come
            gap = int(last.gaps[points - 1])
            last.i, last.q, last.gaps = last.i[:, :points - 1], last.q[:, :points - 1], last.gaps[:points - 1]
            frames[3][0].delay = gap + offset
        else:
            frames[3][0].delay = offset
        run = f"{label} offset {offset:+d}"
        timeline = await play_run(env, frames, run, cut=(2,) if offset < 0 else ())
        last_valid = env.frame_starts[2] + chirp_span(base[2])
        seen = env.frame_starts[3] - last_valid
        env.progress(f"{run}: frame-start 3 at cycle {env.frame_starts[3]}, {seen:+d} from the last valid "
                     f"(cycle {last_valid}), {outcome(timeline)}")
        if seen != offset:
            errors.append(f"{run}: frame-start {seen:+d} cycles from the last valid")
        errors += await run_checks(env, timeline, run)
        victims.append(timeline.slots.decisions[3].victim)
    if all(victim is None for victim in victims):
        errors.append(f"stimulus: frame-start 3 aborted no waiting frame at any offset, {victims}")
    report(errors, label)


async def sweep_grant(dut, offsets, label="grant sweep"):
    """Frame 3's frame-start around frame 1's Doppler grant, while frame 0 ends and frame 2 runs range."""
    env = OverloadEnv(dut, seed_for(label))
    base = sweep_frames(env)
    describe_stimulus(env, base)

    # Find frame 1's first Doppler read without frame 3
    reference = await play_run(env, copy.deepcopy(base[:3]), f"{label} reference")
    grant = reference.first_reads.get(1)
    errors = await run_checks(env, reference, f"{label} reference")
    if grant is None or reference.slots.decisions[2].victim is not None:
        report(errors + [f"stimulus: frame 1 never read ({grant}) or frame 2 aborted it"], label)
        return
    last_valid = env.frame_starts[2] + chirp_span(base[2])
    env.progress(f"{label}: frame 1 range end {reference.range_ends[1]}, first Doppler read {grant}, frame 0 header "
                 f"response {reference.header_responses.get(0)}, frame 2 range end {reference.range_ends.get(2)}")

    outcomes = set()
    for offset in offsets:
        frames = copy.deepcopy(base)
        frames[3][0].delay = grant + offset - last_valid
        if frames[3][0].delay < 1:
            raise ValueError(f"offset {offset} puts frame 3 before frame 2 ends")
        run = f"{label} offset {offset:+d}"
        timeline = await play_run(env, frames, run)
        seen = env.frame_starts[3] - grant
        env.progress(f"{run}: frame-start 3 at cycle {env.frame_starts[3]}, {seen:+d} from frame 1's first read in "
                     f"the reference; frame 1 read at {timeline.first_reads.get(1)}, frame 0 header response "
                     f"{timeline.header_responses.get(0)}; {outcome(timeline)}")
        if seen != offset:
            errors.append(f"{run}: frame-start {seen:+d} cycles from the grant, {offset:+d} intended")
        errors += await run_checks(env, timeline, run)
        outcomes.add(outcome(timeline))
    env.progress(f"{label}: outcomes {sorted(outcomes)}")
    if len(outcomes) < 2:
        errors.append(f"stimulus: one outcome {outcomes} over the window, so it does not straddle the grant")
    report(errors, label)


@cocotb.test()
async def test_end_sweep(dut):
    """Frame-start one cycle before and one cycle after the last valid of a frame."""
    await sweep_end(dut, END_OFFSETS)


@cocotb.test()
async def test_grant_sweep(dut):
    """Frame-start before, near and after the first Doppler read of a waiting frame."""
    await sweep_grant(dut, GRANT_OFFSETS)
