"""Frame aborted in its angle pass"""

import cocotb
from cocotb.triggers import First, Timer

from abort_env import (abort_post, abort_registers, aborted_counter_errors, aborted_header_errors, aborted_read_errors,
                       aborted_write_errors, listed_header)
from angle_env import READ_LATENCY_CYCLES, AngleBusMonitor, angle_profile, linear_array, log_angle
from frame_env import LIST_BASES, FrameEnv, expected_irq, hold_reads, post_budget, random_targets, scene_events
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import CLOCK_PERIOD_PS, CUBE_BASES, report, seed_for

SNR_DB = (22.0, 28.0)
TARGETS = 4
LONG_TARGETS = 8
HELD_GATHERS = 1
SETTLE_CYCLES = 30_000
ANGLE_CYCLES = 40_000
GATHER_WAIT_CYCLES = 40_000

# Frame 0 as usual, then three short frames of one TX slot and 16 loops
LONG = angle_profile()
SHORT = angle_profile(lane_mask=0x0003, log_size=5, tx_slots=1, bin_start=4, bin_count=16, group_chirps=16,
                      group_count=1)


def check_aborted_header(env):
    """Frame 0's header: aborted, count 0, its Doppler pass complete."""
    header, records = listed_header(env, LIST_BASES[0], 0)
    if header is None:
        return ["frame 0: no list header written"], False, {}, None
    found = env.result(0)
    overflow = 0 in env.range_overflow or bool(found.overflow.any())

    # Angle transforms that ran before the abort may have clamped, and the Doppler pass is complete
    partial_overflow = not overflow and found.angle_overflows > 0
    errors, burst = aborted_header_errors(env, 0, ("fft_overflow",) if partial_overflow or overflow else ())
    seen = fm.unpack_header(header)
    if overflow and not seen["fft_overflow"]:
        errors.append("frame 0 header lacks the FFT overflow of its range or Doppler transforms")
    return errors, partial_overflow, records, burst


def check_aborted_records(env, records, abort_cycle):
    """Records of frame 0: a prefix of its list, each exact, and at most one after the abort."""
    found = env.result(0)
    errors = []
    if sorted(records) != list(range(len(records))):
        errors.append(f"frame 0 wrote records {sorted(records)}, not a prefix of its list")
    for index, beat in sorted(records.items()):
        expected = found.records[index] if index < len(found.records) else None
        if beat != expected:
            wanted = None if expected is None else det.unpack_record(expected)
            errors.append(f"frame 0 record {index}: expected {wanted}, seen {det.unpack_record(beat)}")
    addresses = {LIST_BASES[0] + fm.BEAT_BYTES * (1 + index) for index in records}
    header_cycle = min(cycle for cycle, address in env.bus.aw if address == LIST_BASES[0])
    cycles = sorted(cycle for cycle, address in env.bus.aw if address in addresses and cycle < header_cycle)
    late = [cycle for cycle in cycles if cycle > abort_cycle]
    env.progress(f"frame 0 wrote {len(records)} of its {len(found.records)} records, the abort came at cycle "
                 f"{abort_cycle}, AW at cycles {cycles}")

    # only the record already offered to the cube writer may follow the abort
    if len(late) > 1:
        errors.append(f"frame 0 wrote {len(late)} records after ABORT_POST (cycle {abort_cycle}), AW at cycles {late}")
    return errors


@cocotb.test()
async def test_angle_abort(dut):
    """Frame 0 held in its angle pass while frames 1 and 2 wait, then ABORT_POST: frame 0 aborted, frames 1 and 2 exact."""
    env = FrameEnv(dut, seed_for("angle_abort"))
    await env.reset()
    env.start_watchdog(post_budget(LONG, 4) + 3 * ANGLE_CYCLES + SETTLE_CYCLES, "angle abort")
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    array_map = linear_array(LONG.channels, 1 << LONG.azimuth_log_size)
    await env.start_frames(LONG, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN, array_map=array_map)

    # Hold AR once frame 0's Doppler reads and its first gathers are through
    doppler_reads = len(fm.read_bursts(LONG, CUBE_BASES[0]))
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, doppler_reads + HELD_GATHERS, state))
    targets = random_targets(env.rng, LONG, LONG_TARGETS, SNR_DB)
    env.progress(f"frame 0: AR held after {doppler_reads} Doppler reads and {HELD_GATHERS} gathers")
    angle_bus = AngleBusMonitor(dut, LONG.cube_bytes())
    await env.run(scene_events(env.rng, LONG, targets, array_map=array_map))

    # Play frames 1 and 2 back to back once frame 0 gathers, then abort frame 0
    await env.set_profile(SHORT)
    await First(angle_bus.first_gather.wait(), Timer(GATHER_WAIT_CYCLES * CLOCK_PERIOD_PS, unit="ps"))
    if not angle_bus.first_gather.is_set():
        raise AssertionError(f"frame 0 issued no gather within {GATHER_WAIT_CYCLES} cycles of its last chirp")
    env.progress(f"frame 0 gathers from cycle {angle_bus.gathers[0][0]}, playing frames 1 and 2")
    angle_bus.stop()
    events = []
    for _ in (1, 2):
        events += scene_events(env.rng, SHORT, random_targets(env.rng, SHORT, 2, SNR_DB), array_map=array_map)
    await env.run(events)
    abort_cycle = await abort_post(env)
    await env.clock_cycles(64)
    errors = []
    found = env.result(0)
    log_angle(env, 0)
    taken = len(env.reader.bursts)
    aborts = await env.read(fm.REG_FRAMES_ABORTED)
    env.progress(f"frames 1 and 2 played: {taken} read bursts taken, FRAMES_ABORTED {aborts}, releasing AR")
    if taken >= doppler_reads + len(found.gather_bursts):
        errors.append(f"stimulus: {taken} read bursts before the release, so every gather of frame 0 was through")
    state["hold"] = False
    numbers = [1, 2]
    await env.wait_frames_done(3, 3 * 60_000 + 2 * ANGLE_CYCLES, "frames 0 to 2")

    # Wait for anything more that the block might still write
    await env.clock_cycles(SETTLE_CYCLES)
    if len(env.lists) != 3:
        errors.append(f"{len(env.lists)} list headers written, expected 3 (frames 0 to 2): "
                      + ", ".join(f"{base:#x} frame {fm.unpack_header(header)['frame']}"
                                  for base, header, _, _ in env.lists))
    header_errors, partial_overflow, records, header = check_aborted_header(env)
    errors += header_errors
    errors += check_aborted_records(env, records, abort_cycle)

    # Frame 0 keeps its whole Doppler pass, and only its gathers may be cut
    errors += aborted_write_errors(env, 0, numbers, header, doppler_done=True)
    read_errors, gathers = aborted_read_errors(env, 0, numbers, doppler_done=True)
    errors += read_errors
    if not gathers:
        errors.append("frame 0 issued no gather, so its angle pass never started")
    for number in numbers:
        errors += env.check_captured(number)
        log_angle(env, number)
        if not env.result(number).records:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
    counter_errors, _ = await aborted_counter_errors(env, 0, numbers, doppler_done=True)
    errors += counter_errors
    errors += await abort_registers(env, 1, 0)

    status = await env.read(rp.REG_IRQ_STATUS)
    expected = expected_irq(env, numbers) | rp.IRQ_FRAME_OVERRUN
    if found.overflow.any():
        expected |= rp.IRQ_FFT_OVERFLOW
    mask = ~rp.IRQ_FFT_OVERFLOW if partial_overflow else ~0
    if status & mask != expected & mask:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    env.progress(f"IRQ_STATUS {status:#x}")
    env.stop_watchdog()
    report(errors, "angle abort")
