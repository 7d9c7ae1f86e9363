"""STATUS and FRAME_DONE timing"""

import cocotb

from frame_env import FrameEnv, frame_profile, scene_events
from mrs_model import frame as fm
from mrs_model import range_path as rp
from timing_env import EdgeProbe, FrameWatch, every_label, describe_status
from top_env import CUBE_BASES, FrameStart, apply_events, frame_events, report, seed_for, start_range

WATCHDOG_CYCLES = 400_000
FRAME_CYCLES = 40_000
OVERLAP_LATENCY = 1500
HOLD_RELEASE = 300
SEPARATE_FRAMES = 4
OVERLAP_FRAMES = 5
PAIRS = 4
ROUNDS = 2

# One lane, one TX slot, 16 loops of 16 points: 16 range tiles a frame
RANGE_ONLY = rp.Profile(lane_mask=0x0001, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                        group_chirps=16, group_count=1, range_window_enable=False, doppler_window_enable=False,
                        post_enable=False, range_cube_bases=CUBE_BASES)
POST = frame_profile(lane_mask=0x0001, log_size=4, tx_slots=1, bin_start=0, bin_count=16, group_chirps=16,
                     group_count=1)

S, I = "STATUS", "IRQ_STATUS"
EDGE_PLANS = [[(5, S), (7, I), (14, "clear")], [(6, S), (8, S), (14, "clear")], [(6, I), (8, I), (14, "clear")],
              [(7, S), (9, S), (14, "clear")]]
START_PLANS = [[(4, S), (6, S)], [(5, S), (7, S)]]

RANGE_PLANS = {"start": START_PLANS, "range end": EDGE_PLANS, "range end, other in range": EDGE_PLANS}
POST_PLANS = {"start": START_PLANS, "range end, post at once": EDGE_PLANS, "range end, waits": EDGE_PLANS,
              "header, next starts": EDGE_PLANS, "header, none waiting": EDGE_PLANS}
ABORT_PLANS = {"start, aborts": START_PLANS}
REFUSED_PLANS = {"start, not taken": START_PLANS, "start": START_PLANS}


def categorize(watch):
    def category(kind, frame):
        if kind == "start":
            if not frame.taken:
                return "start, not taken"
            aborted = [other for other in watch.frames if other.aborted_at == frame.start]
            return "start, aborts" if aborted else "start"
        if kind == "range_end":
            if frame.post:
                return "range end, post at once" if frame.post_start is not None else "range end, waits"
            return "range end, other in range" if watch.slots.in_phase(fm.RANGE) else "range end"
        if kind == "header":
            return "header, next starts" if frame.next_post is not None else "header, none waiting"
        return None
    return category


def held(state, key):
    while True:
        yield state[key]


async def begin(dut, name, profile):
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, name)
    if profile.post_enable:
        await env.start_frames(profile, irq_enable=0)
    else:
        await start_range(env, profile, irq_enable=0)
    watch = FrameWatch(env, profile.cube_bytes())
    return env, watch


def plan_frame(env, watch, events):
    """Model a frame and tell the watch its tile count."""
    apply_events(env.model, events)
    frame = env.model.frames[-1]
    watch.expect(frame.profile.post_enable, len(frame.tiles) if frame.taken else 0)


async def finish(env, watch, probe, label, plans, errors):
    await probe.idle()
    probe.stop()
    watch.stop()
    errors += probe.check(every_label(plans))
    errors += [f"watch: {note}" for note in watch.notes]
    for frame in watch.frames:
        env.progress(f"frame {frame.number}: start {frame.start}, taken {frame.taken} in slot {frame.slot}, range end "
                     f"{frame.range_end}, post from {frame.post_start}, header {frame.header}, aborted at "
                     f"{frame.aborted_at}")
    status = await env.read(rp.REG_STATUS)
    if status:
        errors.append(f"STATUS at the end {describe_status(status)}, expected every field 0")
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_status_range_only(dut):
    """RANGE_ACTIVE and FRAMES_LIVE from t + 5 to b + 6 and FRAME_DONE from b + 7, apart and overlapping."""
    env, watch = await begin(dut, "status_range_only", RANGE_ONLY)
    probe = EdgeProbe(env, watch, categorize(watch), RANGE_PLANS)

    # Frames far apart, each alone in range processing
    for index in range(SEPARATE_FRAMES):
        events = frame_events(env.rng, RANGE_ONLY)
        plan_frame(env, watch, events)
        await probe.clear_done()
        await env.play_segment(events)
        await watch.wait(lambda: watch.frames[-1].range_end is not None, FRAME_CYCLES, f"frame {index} range end")
        await probe.idle()

    # Frames back to back with slow responses, so two frames share range processing
    env.progress(f"{OVERLAP_FRAMES} frames back to back with {OVERLAP_LATENCY} cycles of write response latency")
    env.memory.latency = (OVERLAP_LATENCY, OVERLAP_LATENCY)
    events = []
    for _ in range(OVERLAP_FRAMES):
        frame = frame_events(env.rng, RANGE_ONLY, first_delay=40)
        plan_frame(env, watch, frame)
        events += frame
    await env.play_segment(events)
    await watch.wait(lambda: watch.frames[-1].range_end is not None, FRAME_CYCLES, "last frame range end")
    await probe.idle()

    errors = env.check_memory()
    errors += await env.check_counters()
    shared = probe.counts.get("range end, other in range", 0)
    env.progress(f"{shared} range ends with another frame in range processing")
    if shared < 2:
        errors.append(f"stimulus: only {shared} range ends with another frame in range processing")
    await finish(env, watch, probe, "STATUS of range-only frames", RANGE_PLANS, errors)


@cocotb.test()
async def test_status_post(dut):
    """POST_ACTIVE from b + 7 or from the header before it + 7, to h + 6; FRAME_DONE from h + 7."""
    env, watch = await begin(dut, "status_post", POST)
    probe = EdgeProbe(env, watch, categorize(watch), POST_PLANS)
    state = {"hold": False}
    env.reader.ar_channel.set_pause_generator(held(state, "hold"))

    # Per pair: the first frame starts its Doppler pass at once and is held there, the second waits behind it
    for pair in range(PAIRS):
        first = len(watch.frames)
        await probe.clear_done()
        state["hold"] = True
        for offset in range(2):
            events = scene_events(env.rng, POST, [])
            plan_frame(env, watch, events)
            await env.play_segment(events)
            number = first + offset
            await watch.wait(lambda: watch.frames[-1].range_end is not None, FRAME_CYCLES, f"frame {number} range end")
        await env.clock_cycles(HOLD_RELEASE)
        state["hold"] = False
        await watch.wait(lambda: watch.frames[-1].header is not None, FRAME_CYCLES, f"frame {first + 1} header")
        await probe.idle()
        env.progress(f"pair {pair}: frames {first} and {first + 1} done")

    errors = []
    waited = probe.counts.get("range end, waits", 0)
    if waited < PAIRS:
        errors.append(f"stimulus: {waited} frames waited behind a frame in post-processing, {PAIRS} planned")
    done = await env.read(fm.REG_FRAMES_DONE)
    if done != 2 * PAIRS:
        errors.append(f"FRAMES_DONE {done}, expected {2 * PAIRS}")
    await finish(env, watch, probe, "STATUS of frames with post-processing", POST_PLANS, errors)


@cocotb.test()
async def test_status_waiting_abort(dut):
    """A frame-start that aborts a waiting frame leaves FRAMES_LIVE at 3 and sets RANGE_ACTIVE at t + 5."""
    env, watch = await begin(dut, "status_waiting_abort", POST)
    probe = EdgeProbe(env, watch, categorize(watch), ABORT_PLANS)
    state = {"hold": False}
    env.reader.ar_channel.set_pause_generator(held(state, "hold"))

    # Frame 0 held in post-processing, frames 1 and 2 waiting, frame 3 aborts frame 1
    for round_index in range(ROUNDS):
        first = len(watch.frames)
        state["hold"] = True
        for offset in range(4):
            events = scene_events(env.rng, POST, [])
            plan_frame(env, watch, events)
            await env.play_segment(events)
            await watch.wait(lambda: watch.frames[-1].range_end is not None, FRAME_CYCLES,
                             f"frame {first + offset} range end")
        await env.clock_cycles(HOLD_RELEASE)
        state["hold"] = False
        await watch.wait(lambda: watch.frames[-1].header is not None, 3 * FRAME_CYCLES, f"frame {first + 3} header")
        await probe.idle()
        env.progress(f"round {round_index}: frame {first + 1} aborted at cycle {watch.frames[first + 1].aborted_at}")

    errors = []
    aborted = [frame.number for frame in watch.frames if frame.aborted_at is not None]
    if aborted != [1, 5]:
        errors.append(f"slot rule aborts frames {aborted}, the stimulus plans frames 1 and 5")
    count = await env.read(fm.REG_FRAMES_ABORTED)
    last = await env.read(fm.REG_ABORTED_FRAME)
    done = await env.read(fm.REG_FRAMES_DONE)
    env.progress(f"FRAMES_ABORTED {count}, ABORTED_FRAME {last}, FRAMES_DONE {done}")
    if (count, last, done) != (2, 5, 6):
        errors.append(f"FRAMES_ABORTED {count}, ABORTED_FRAME {last}, FRAMES_DONE {done}, expected 2, 5 and 6")
    await finish(env, watch, probe, "STATUS at a frame-start that aborts a waiting frame", ABORT_PLANS, errors)


@cocotb.test()
async def test_status_not_taken(dut):
    """A frame-start that finds three frames in range processing is not taken and changes no STATUS field."""
    env, watch = await begin(dut, "status_not_taken", RANGE_ONLY)
    probe = EdgeProbe(env, watch, categorize(watch), REFUSED_PLANS)
    state = {"hold": False}
    env.memory.b_channel.set_pause_generator(held(state, "hold"))

    # Three frames keep their slots while their write responses are held, the fourth finds none
    for round_index in range(ROUNDS):
        first = len(watch.frames)
        state["hold"] = True
        events = []
        for offset in range(4):
            frame = frame_events(env.rng, RANGE_ONLY, first_delay=40)
            if offset == 3:
                frame[0] = FrameStart(40, taken=False)
            plan_frame(env, watch, frame)
            events += frame
        await env.play_segment(events)
        state["hold"] = False
        await watch.wait(lambda: all(frame.range_end is not None for frame in watch.frames[first:first + 3]),
                         FRAME_CYCLES, f"round {round_index} range ends")
        await probe.idle()

    errors = []
    refused = [frame.number for frame in watch.frames if not frame.taken]
    if refused != [3, 7]:
        errors.append(f"slot rule refuses frames {refused}, the stimulus plans frames 3 and 7")
    errors += await env.check_counters()
    number = await env.read(rp.REG_FRAME_NUMBER)
    if number != len(watch.frames) - 1:
        errors.append(f"FRAME_NUMBER {number}, expected {len(watch.frames) - 1}")
    await finish(env, watch, probe, "STATUS at a frame-start that is not taken", REFUSED_PLANS, errors)
