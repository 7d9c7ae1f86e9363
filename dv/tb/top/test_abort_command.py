"""ABORT_POST in each post-processing phase"""

import cocotb
from cocotb.triggers import First, Timer

from abort_env import (IrqOrder, PassWatch, abort_post, abort_registers, aborted_counter_errors, aborted_header_errors,
                       aborted_read_errors, aborted_write_errors, irq_order_errors, wait_for)
from angle_env import READ_LATENCY_CYCLES, AngleBusMonitor, angle_profile, linear_array, log_angle
from attribution import LIST_BYTES
from frame_env import (LIST_BASES, FrameEnv, check_frames, frame_profile, hold_reads, post_budget, random_targets,
                       scene_events, virtual_channels)
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import CLOCK_PERIOD_PS, report, seed_for

SNR_DB = (20.0, 28.0)
TARGETS = 3
HELD_READS = 8
HELD_GATHERS = 1
HEADER_LATENCY = (1500, 1500)
RECORD_LATENCY = (3000, 3000)
SETTLE_CYCLES = 10_000
WAIT_CYCLES = 60_000

PROFILE = frame_profile()

# Two lanes, one TX slot and 32 points, for the cases in which the command has no effect
SMALL = frame_profile(lane_mask=0x0003, log_size=5, tx_slots=1, bin_count=16, group_chirps=16, group_count=1)

# Nearly every local maximum of the noise passes a range window of two cells with no offset
NOISE_PEAKS = det.CfarSettings(
    mode=det.MODE_CELL_AVERAGE,
    doppler_enable=False,
    range_window=det.Window(train=1, guard=0, rank=1, offset=0),
    doppler_window=det.Window(train=1, guard=0, rank=1, offset=0),
)

# One lane of 64 points and 32 loops, 2,048 cells and some 200 noise peaks
PEAKS = frame_profile(lane_mask=0x0001, log_size=6, tx_slots=1, log_loops=5, bin_start=0, bin_count=64,
                      group_chirps=32, group_count=1, range_out_shift=2, doppler_out_shift=2, cfar=NOISE_PEAKS)

ANGLE = angle_profile()

# The same with some 50 noise peaks, more gathers than the reader can take while AR is held
ANGLE_PEAKS = angle_profile(cfar=NOISE_PEAKS)


def scene(env, profile, count=TARGETS, array_map=None):
    targets = random_targets(env.rng, profile, count, SNR_DB)
    env.progress(f"frame: V {profile.channels}, K {profile.bin_count}, L {profile.loops}, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    return scene_events(env.rng, profile, targets, array_map=array_map)


def range_done(env, number):
    """Return True once every range tile of a frame has its write response."""
    env.place_frames()
    frame = env.model.frames[number]
    low, high = frame.base, frame.base + frame.profile.cube_bytes()
    start = env.frame_starts[number]
    answered = [burst for burst in env.write_log() if burst.cycle >= start and low <= burst.address < high
                and burst.response is not None]
    return len(answered) >= len(frame.tiles)


def list_record_seen(env, base, since):
    return any(cycle >= since and base < address < base + LIST_BYTES for cycle, address in env.bus.aw)


async def start(dut, name, profile, frames, **start_args):
    env = FrameEnv(dut, seed_for(name))
    await env.reset()
    env.start_watchdog(post_budget(profile, frames) + SETTLE_CYCLES, name)
    watch = PassWatch(dut)
    await env.start_frames(profile, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN, **start_args)
    return env, watch


async def check_abort(env, label, watch, numbers, command_cycle, irq, phase, open_fields=()):
    """Check frame 0, aborted by the command in one of the named passes, and the complete frames in numbers."""
    errors = []
    seen_phase = watch.phase_at(command_cycle)
    env.progress(f"{label}: command at cycle {command_cycle} in the {seen_phase} pass, pass events "
                 + ", ".join(f"{name} at {cycle}" for cycle, name in watch.events))
    if seen_phase not in phase:
        errors.append(f"stimulus: the command came in the {seen_phase} pass, not the {phase} pass")
    header_errors, header = aborted_header_errors(env, 0, open_fields)
    errors += header_errors
    if header is not None:
        errors += irq_order_errors(env, command_cycle, header, (irq.overrun, irq.done))
    if irq.status_at_overrun is not None and not irq.status_at_overrun & rp.IRQ_FRAME_OVERRUN:
        errors.append(f"IRQ_STATUS {irq.status_at_overrun:#x} at the irq rise lacks FRAME_OVERRUN")
    errors += aborted_write_errors(env, 0, numbers, header)
    read_errors, _ = aborted_read_errors(env, 0, numbers)
    errors += read_errors
    for number in numbers:
        errors += env.check_captured(number)
        errors += env.check_cube(number)
        if not env.result(number).records:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
    counter_errors, _ = await aborted_counter_errors(env, 0, numbers)
    errors += counter_errors
    errors += await abort_registers(env, 1, 0)
    return errors


async def settle(env, count, label):
    await env.wait_frames_done(count, count * WAIT_CYCLES, label)
    await env.clock_cycles(SETTLE_CYCLES)
    done = await env.read(fm.REG_FRAMES_DONE)
    env.progress(f"{label}: FRAMES_DONE {done} after {SETTLE_CYCLES} more cycles, {len(env.lists)} headers written")


@cocotb.test()
async def test_abort_doppler_with_waiting(dut):
    """ABORT_POST in frame 0's Doppler pass while frame 1 waits: frame 0 aborted, frame 1 untouched and exact."""
    await run_abort_doppler(dut, "abort in the Doppler pass", "abort_command_doppler", PROFILE)


async def run_abort_doppler(dut, label, name, profile):
    env, watch = await start(dut, name, profile, 2)

    # Hold AR once frame 0 has issued part of its Doppler reads
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, HELD_READS, state))
    env.memory.slow_addresses[LIST_BASES[0]] = HEADER_LATENCY
    await env.run(scene(env, profile))

    # Play frame 1 and let its range processing end, so it waits
    await env.run(scene(env, profile))
    await wait_for(env, lambda: range_done(env, 1), WAIT_CYCLES, "frame 1 range writes answered", poll=64)
    errors = []
    if len(watch.cycles("seq_dr_start")) != 1:
        errors.append(f"stimulus: {len(watch.cycles('seq_dr_start'))} Doppler passes started before the command")
    irq = IrqOrder(env)
    await irq.arm()
    command_cycle = await abort_post(env)
    follow = cocotb.start_soon(irq.follow(command_cycle))
    await env.clock_cycles(64)
    env.progress(f"{len(env.reader.bursts)} read bursts taken, releasing AR")
    state["hold"] = False
    await settle(env, 2, label)
    await follow

    # Check frame 0, frame 1 and the pass order
    errors += await check_abort(env, label, watch, [1], command_cycle, irq, ("Doppler",))
    starts = watch.cycles("seq_dr_start")
    if len(starts) != 2 or starts[1] < command_cycle:
        errors.append(f"Doppler passes started at {starts}, frame 1's expected after the command at {command_cycle}")
    watch.stop()
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_abort_cfar_peak(dut):
    """ABORT_POST while frame 0's CFAR and peak pass sends records: a prefix of the list, then the aborted header."""
    await run_abort_cfar_peak(dut, "abort in the CFAR and peak pass", "abort_command_cfar", PEAKS)


async def run_abort_cfar_peak(dut, label, name, peaks):
    env, watch = await start(dut, name, peaks, 2)

    # Slow the record responses, so the peak grouping waits for the cube writer
    for index in range(det.MAX_DETECTIONS):
        env.memory.slow_addresses[LIST_BASES[0] + fm.BEAT_BYTES * (1 + index)] = RECORD_LATENCY
    env.memory.slow_addresses[LIST_BASES[0]] = HEADER_LATENCY
    begin = env.cycles()
    await env.run(scene(env, peaks, 0))
    await wait_for(env, lambda: list_record_seen(env, LIST_BASES[0], begin), WAIT_CYCLES, "frame 0 first record")
    irq = IrqOrder(env)
    await irq.arm()
    command_cycle = await abort_post(env)
    follow = cocotb.start_soon(irq.follow(command_cycle))
    await env.wait_frames_done(1, 2 * WAIT_CYCLES, "frame 0")
    await follow
    env.memory.slow_addresses.clear()

    # Play frame 1 with the same profile
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.run(scene(env, peaks, 0))
    await settle(env, 2, label)
    errors = await check_abort(env, label, watch, [1], command_cycle, irq, ("CFAR and peak",))

    # Records of a frame without the angle pass may still follow the command, so only ask for some in flight
    _, records = env.attribution().list_of(0)
    addresses = {LIST_BASES[0] + fm.BEAT_BYTES * (1 + index) for index in records}
    later = [cycle for cycle, address in env.bus.aw if cycle > command_cycle and address in addresses]
    env.progress(f"frame 0: {len(records)} of {len(env.result(0).records)} records written, {len(later)} of them "
                 "after the command")
    if not later:
        errors.append("stimulus: frame 0 wrote no record after the command, so none was in flight")
    watch.stop()
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_abort_angle(dut):
    """ABORT_POST while frame 0's angle pass gathers: frame 0 aborted after its drain, frame 1 exact."""
    await run_abort_angle(dut, "abort in the angle pass", "abort_command_angle", ANGLE_PEAKS, ANGLE)


async def run_abort_angle(dut, label, name, peaks, angle):
    """Abort frame 0 of profile peaks in its angle pass, then play frame 1 with profile angle."""
    channels = virtual_channels(angle)
    array_map = linear_array(channels, 1 << angle.azimuth_log_size)
    env, watch = await start(dut, name, peaks, 2, array_map=array_map)
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)

    # Hold AR once the Doppler reads and the first gather are through
    doppler_reads = len(fm.read_bursts(peaks, peaks.range_cube_bases[0]))
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, doppler_reads + HELD_GATHERS, state))
    env.memory.slow_addresses[LIST_BASES[0]] = HEADER_LATENCY
    angle_bus = AngleBusMonitor(dut, angle.cube_bytes())
    await env.run(scene(env, peaks, 6, array_map))
    await First(angle_bus.first_gather.wait(), Timer(WAIT_CYCLES * CLOCK_PERIOD_PS, unit="ps"))
    angle_bus.stop()
    if not angle_bus.first_gather.is_set():
        raise AssertionError(f"frame 0 issued no gather within {WAIT_CYCLES} cycles")
    irq = IrqOrder(env)
    await irq.arm()
    command_cycle = await abort_post(env)
    follow = cocotb.start_soon(irq.follow(command_cycle))
    await env.clock_cycles(64)
    state["hold"] = False
    await env.wait_frames_done(1, 2 * WAIT_CYCLES, "frame 0")
    await follow

    # Play frame 1 with the usual CFAR
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.set_profile(angle)
    await env.run(scene(env, angle, 3, array_map))
    await settle(env, 2, label)
    found = env.result(0)
    log_angle(env, 0)
    log_angle(env, 1)
    open_fields = ("fft_overflow",) if found.angle_overflows and not found.overflow.any() else ()
    errors = await check_abort(env, label, watch, [1], command_cycle, irq,
                                ("CFAR and peak", "after CFAR and peak"), open_fields)
    _, gathers = aborted_read_errors(env, 0, [1])
    if gathers >= len(found.gather_bursts):
        errors.append(f"stimulus: frame 0 issued all {len(found.gather_bursts)} gathers, so the abort cut nothing")
    watch.stop()
    env.stop_watchdog()
    report(errors, label)


async def no_effect_errors(env, label, numbers):
    """Every frame in numbers complete and exact, nothing aborted and no FRAME_OVERRUN."""
    errors = await check_frames(env, numbers, 0, irq_numbers=numbers[:1])
    count = await env.read(fm.REG_FRAMES_ABORTED)
    last = await env.read(fm.REG_ABORTED_FRAME)
    status = await env.read(rp.REG_IRQ_STATUS)
    env.progress(f"{label}: FRAMES_ABORTED {count}, ABORTED_FRAME {last}, IRQ_STATUS {status:#x}")
    if count or last:
        errors.append(f"FRAMES_ABORTED {count} and ABORTED_FRAME {last}, expected 0 and 0")
    if status & rp.IRQ_FRAME_OVERRUN:
        errors.append(f"IRQ_STATUS {status:#x} has FRAME_OVERRUN")
    for number in numbers:
        header = fm.unpack_header(env.result(number).header)
        if header["aborted"]:
            errors.append(f"frame {number}: the model header is aborted")
    return errors


@cocotb.test()
async def test_abort_during_header(dut):
    """ABORT_POST while frame 1's header waits for its response: no effect, frames 0 to 2 exact."""
    label = "abort during the header"
    env, watch = await start(dut, "abort_command_header", SMALL, 3)
    await env.run(scene(env, SMALL))
    await env.wait_frames_done(1, WAIT_CYCLES, "frame 0")

    # Hold frame 1's header response and send the command once its header is on the bus
    env.memory.slow_addresses[LIST_BASES[1]] = (3000, 3000)
    begin = env.cycles()
    await env.run(scene(env, SMALL))
    await wait_for(env, lambda: any(cycle >= begin and address == LIST_BASES[1] for cycle, address in env.bus.aw),
                   WAIT_CYCLES, "frame 1 header")
    command_cycle = await abort_post(env)
    done = await env.read(fm.REG_FRAMES_DONE)
    errors = []
    if done != 1:
        errors.append(f"stimulus: FRAMES_DONE {done} at the command, frame 1's header response came first")
    await env.wait_frames_done(2, WAIT_CYCLES, "frame 1")
    env.memory.slow_addresses.clear()
    await env.run(scene(env, SMALL))
    await settle(env, 3, label)
    env.progress(f"command at cycle {command_cycle}, pass events "
                 + ", ".join(f"{name} at {cycle}" for cycle, name in watch.events))
    errors += await no_effect_errors(env, label, [0, 1, 2])
    watch.stop()
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_abort_without_post(dut):
    """ABORT_POST with no frame live and during frame 0's range processing: no effect, frames 0 and 1 exact."""
    label = "abort without post-processing"
    env, watch = await start(dut, "abort_command_idle", SMALL, 2)
    await abort_post(env, "ABORT_POST with no frame live")
    await env.clock_cycles(32)

    # Send the command while frame 0's chirps arrive
    events = scene(env, SMALL)

    async def command_in_range():
        while int(dut.player_index.value) < 100 or not int(dut.player_busy.value):
            await env.clock_cycles(16)
        return await abort_post(env, "ABORT_POST in range processing")

    task = cocotb.start_soon(command_in_range())
    await env.run(events)
    command_cycle = await task
    await env.wait_frames_done(1, WAIT_CYCLES, "frame 0")
    errors = []
    starts = watch.cycles("seq_dr_start")
    if not starts or starts[0] < command_cycle:
        errors.append(f"stimulus: frame 0's Doppler pass started at {starts[:1]}, before the command at "
                      f"{command_cycle}")
    await abort_post(env, "ABORT_POST after frame 0")
    await env.run(scene(env, SMALL))
    await settle(env, 2, label)
    errors += await no_effect_errors(env, label, [0, 1])
    watch.stop()
    env.stop_watchdog()
    report(errors, label)
