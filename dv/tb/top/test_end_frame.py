"""END_FRAME and frame-starts in the first cycles of a frame"""

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from frame_env import FrameEnv, check_frames, expected_irq, frame_profile, random_targets, scene_events
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import EndFrame, FrameStart, apply_events, frame_events, report, seed_for
from test_requests_meet import Host

# Sixteen positions of sixteen points on two lanes
RANGE_ONLY = frame_profile(lane_mask=0x0003, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                           group_chirps=16, group_count=1, post_enable=False)
POST = replace(RANGE_ONLY, post_enable=True)

# A set that the commit check refuses, because K is not a multiple of 8
REFUSED = replace(RANGE_ONLY, bin_count=12)

OFFSETS = range(-2, 9)
PAIR_GAPS = range(1, 7)
START_DELAY = 60
CHIRP_GAP = (14, 18)
SETTLE_CYCLES = 200
FRAME_CYCLES = 60_000
WATCHDOG_CYCLES = 2_000_000
CTRL_END_FRAME = rp.CTRL_ENABLE | rp.CTRL_END_FRAME


class StartMonitor:
    """Cycles of every fe_frame_start at the ports."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.dut.fe_frame_start.value):
                self.cycles.append(int(self.dut.cycle_count.value))

    def since(self, cycle):
        return [seen for seen in self.cycles if seen >= cycle]


async def start_latency(env, host, monitor):
    """Return the cycles from a player load to its fe_frame_start, after closing that frame."""
    load = await host.load_player([FrameStart(START_DELAY)])
    await env.clock_cycles(START_DELAY + 20)
    starts = monitor.since(load)
    if len(starts) != 1:
        raise AssertionError(f"{len(starts)} frame-starts seen for one FrameStart record")
    await env.write(rp.REG_CTRL, CTRL_END_FRAME)
    apply_events(env.model, [FrameStart(), EndFrame()])
    return starts[0] - load


async def wait_player(env):
    await env.clock_cycles(2)
    while int(env.dut.player_busy.value):
        await env.clock_cycles(16)


async def settle(env, frames, label, errors):
    """Wait for FRAMES_DONE to reach frames; return False on a hang."""
    try:
        await env.wait_frames_done(frames, FRAME_CYCLES, label)
    except AssertionError as error:
        errors.append(str(error))
        return False
    await env.clock_cycles(SETTLE_CYCLES)
    status = await env.read(rp.REG_STATUS)
    if status != 0:
        errors.append(f"{label}: STATUS {status:#x} after FRAME_DONE, expected 0")
    return True


async def check_irq(env, expected, label, errors):
    """Compare IRQ_STATUS, then clear it in the block and the model."""
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected:
        errors.append(f"{label}: IRQ_STATUS {status:#x}, expected {expected:#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0


def last_header(env, number):
    header = env.attribution().headers.get(number)
    return None if header is None else fm.unpack_header(header.beat(0))


async def end_frame_at(env, host, monitor, latency, events, offset, label, errors):
    """Play events and write END_FRAME with its access cycle offset cycles from the frame-start.

    Return the offset seen, or None when the frame-start moved.
    """
    load = await host.load_player(events)
    start = load + latency
    # The write's pready cycle follows the cycle that write_at is given
    done = await host.write_at(rp.REG_CTRL, CTRL_END_FRAME, start + offset - 1)
    await wait_player(env)
    starts = monitor.since(load)
    if starts != [start]:
        errors.append(f"{label}: frame-starts at {starts}, expected one at {start}")
        return None
    return done - start


def model_end_frame(env, events, offset):
    """Apply the events and an END_FRAME that acts offset + 1 cycles after the frame-start.

    An END_FRAME that acts in the frame-start cycle or before it meets the frame
    before, which is closed here, so it has no effect.
    """
    if offset < 0:
        apply_events(env.model, [EndFrame()] + events)
    else:
        apply_events(env.model, events[:1] + [EndFrame()] + events[1:])


@cocotb.test()
async def test_range_only_sweep(dut):
    """Range-only frame without chirps, END_FRAME from 2 cycles before to 8 after its frame-start."""
    env = FrameEnv(dut, seed_for("end_frame"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "END_FRAME sweep, range-only")
    host = Host(env)
    monitor = StartMonitor(dut)
    errors = []
    await env.start_frames(RANGE_ONLY, irq_enable=rp.IRQ_FRAME_DONE)
    latency = await start_latency(env, host, monitor)
    frames = 1
    await settle(env, frames, "latency frame", errors)
    await check_irq(env, env.model.irq_status, "latency frame", errors)
    env.progress(f"frame-start {latency} cycles after the player load")

    for offset in OFFSETS:
        label = f"END_FRAME at {offset:+d}"
        dropped_before = await env.read(rp.REG_CHIRPS_DROPPED)
        events = [FrameStart(START_DELAY)]
        seen = await end_frame_at(env, host, monitor, latency, events, offset, label, errors)
        if seen is None:
            break
        if seen != offset:
            errors.append(f"{label}: write completed at {seen:+d}")

        # Close a frame that the command missed, a second command on a closed frame counts nothing
        await env.clock_cycles(SETTLE_CYCLES)
        await env.write(rp.REG_CTRL, CTRL_END_FRAME)
        model_end_frame(env, events, offset)
        apply_events(env.model, [EndFrame()])
        frames += 1
        if not await settle(env, frames, label, errors):
            break
        dropped = await env.read(rp.REG_CHIRPS_DROPPED) - dropped_before
        env.progress(f"{label}: CHIRPS_DROPPED +{dropped}")
        if dropped != RANGE_ONLY.positions:
            errors.append(f"{label}: CHIRPS_DROPPED +{dropped}, expected +{RANGE_ONLY.positions}")
        errors += [f"{label}: {line}" for line in await env.check_counters()]
        await check_irq(env, env.model.irq_status, label, errors)

        # Check that the next frame is exact
        await env.run(frame_events(env.rng, RANGE_ONLY, chirp_gap=CHIRP_GAP, first_delay=START_DELAY))
        frames += 1
        if not await settle(env, frames, f"{label}, next frame", errors):
            break
        errors += [f"{label}, next frame: {line}" for line in env.check_memory()]
        errors += [f"{label}, next frame: {line}" for line in await env.check_counters()]
        await check_irq(env, env.model.irq_status, f"{label}, next frame", errors)
    monitor.task.cancel()
    env.stop_watchdog()
    report(errors, "END_FRAME sweep, range-only")


@cocotb.test()
async def test_post_sweep(dut):
    """Frame with chirps and post-processing, END_FRAME from 2 cycles before to 8 after its frame-start."""
    env = FrameEnv(dut, seed_for("end_frame") + 1)
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "END_FRAME sweep, post-processing")
    host = Host(env)
    monitor = StartMonitor(dut)
    errors = []
    await env.start_frames(POST, irq_enable=rp.IRQ_FRAME_DONE)
    latency = await start_latency(env, host, monitor)
    frames = 1
    await settle(env, frames, "latency frame", errors)
    await check_irq(env, expected_irq(env, [0]), "latency frame", errors)
    env.progress(f"frame-start {latency} cycles after the player load")

    for offset in OFFSETS:
        label = f"END_FRAME at {offset:+d}"
        dropped_before = await env.read(rp.REG_CHIRPS_DROPPED)
        since = env.cycles()
        targets = random_targets(env.rng, POST, 2, (20.0, 24.0))
        events = scene_events(env.rng, POST, targets, chirp_gap=CHIRP_GAP, first_delay=START_DELAY)
        seen = await end_frame_at(env, host, monitor, latency, events, offset, label, errors)
        if seen is None:
            break
        if seen != offset:
            errors.append(f"{label}: write completed at {seen:+d}")
        await env.clock_cycles(SETTLE_CYCLES)
        await env.write(rp.REG_CTRL, CTRL_END_FRAME)
        model_end_frame(env, events, offset)
        apply_events(env.model, [EndFrame()])
        number = frames
        frames += 1
        if not await settle(env, frames, label, errors):
            break

        # An END_FRAME that acts after the frame-start leaves every position missing
        missing = POST.positions if offset >= 0 else 0
        dropped = await env.read(rp.REG_CHIRPS_DROPPED) - dropped_before
        header = last_header(env, number)
        env.progress(f"{label}: CHIRPS_DROPPED +{dropped}, header {header}")
        if dropped != missing:
            errors.append(f"{label}: CHIRPS_DROPPED +{dropped}, expected +{missing}")
        if header is None:
            errors.append(f"{label}: frame {number} wrote no list header")
        elif header["dropped_count"] != missing or header["dropped"] != int(missing != 0):
            errors.append(f"{label}: header drop bit {header['dropped']} and count {header['dropped_count']}, "
                          f"expected {int(missing != 0)} and {missing}")
        errors += [f"{label}: {line}" for line in await check_frames(env, [number], since, empty_lists=True)]
        await check_irq(env, expected_irq(env, [number]), label, errors)

        # Check that the next frame is exact
        since = env.cycles()
        targets = random_targets(env.rng, POST, 2, (20.0, 24.0))
        await env.run(scene_events(env.rng, POST, targets, chirp_gap=CHIRP_GAP, first_delay=START_DELAY))
        frames += 1
        if not await settle(env, frames, f"{label}, next frame", errors):
            break
        errors += [f"{label}, next frame: {line}"
                   for line in await check_frames(env, [frames - 1], since, empty_lists=True)]
        await check_irq(env, expected_irq(env, [frames - 1]), f"{label}, next frame", errors)
    monitor.task.cancel()
    env.stop_watchdog()
    report(errors, "END_FRAME sweep, post-processing")


@cocotb.test()
async def test_frame_start_pairs(dut):
    """Two frame-starts 1 to 6 cycles apart with a refused set pending: the first frame misses every position."""
    env = FrameEnv(dut, seed_for("end_frame") + 2)
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "frame-start pairs")
    host = Host(env)
    monitor = StartMonitor(dut)
    errors = []
    await env.start_frames(RANGE_ONLY, irq_enable=rp.IRQ_FRAME_DONE)

    # Let a first frame take the set, so the refused ones keep it
    await start_latency(env, host, monitor)
    frames = 1
    await settle(env, frames, "first frame", errors)
    await check_irq(env, env.model.irq_status, "first frame", errors)

    for gap in PAIR_GAPS:
        label = f"frame-starts {gap} apart"
        errors_before = await env.read(rp.REG_CONFIG_ERRORS)
        dropped_before = await env.read(rp.REG_CHIRPS_DROPPED)

        # Commit a set that breaks a limit, so each frame-start that answers it counts once
        await env.set_profile(REFUSED)
        events = [FrameStart(START_DELAY), FrameStart(gap)] + frame_events(env.rng, RANGE_ONLY,
                                                                           chirp_gap=CHIRP_GAP)[1:]
        load = await host.load_player(events)
        await wait_player(env)
        apply_events(env.model, events)
        starts = monitor.since(load)
        if len(starts) != 2 or starts[1] - starts[0] != gap:
            errors.append(f"{label}: frame-starts at {starts}")
        frames += 2
        if not await settle(env, frames, label, errors):
            break
        refusals = await env.read(rp.REG_CONFIG_ERRORS) - errors_before
        dropped = await env.read(rp.REG_CHIRPS_DROPPED) - dropped_before
        env.progress(f"{label}: CONFIG_ERRORS +{refusals}, CHIRPS_DROPPED +{dropped}")
        if refusals != 1:
            errors.append(f"{label}: CONFIG_ERRORS +{refusals}, expected +1")
        if dropped != RANGE_ONLY.positions:
            errors.append(f"{label}: CHIRPS_DROPPED +{dropped}, expected +{RANGE_ONLY.positions} for the first frame")
        errors += [f"{label}: {line}" for line in env.check_memory()]
        errors += [f"{label}: {line}" for line in await env.check_counters()]
        await check_irq(env, env.model.irq_status, label, errors)
    monitor.task.cancel()
    env.stop_watchdog()
    report(errors, "frame-start pairs")
