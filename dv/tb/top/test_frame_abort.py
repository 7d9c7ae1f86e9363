"""Frame abort and Doppler pipeline lockstep"""

import cocotb

from abort_env import (abort_post, abort_registers, aborted_counter_errors, aborted_header_errors, aborted_read_errors,
                       aborted_write_errors, listed_header)
from frame_env import (LIST_BASES, MAX_READ_BURSTS, FrameEnv, check_frames, expected_irq, frame_profile, hold_reads,
                       post_budget, random_targets, scene_events)
from load_env import BUSY_MARGIN, LoadSnapshot, check_gaps, check_window, snapshot, window
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import EndFrame, log, report, seed_for

SNR_DB = (20.0, 28.0)
TARGETS = 3

# Long frame 0, then three short frames back to back
LONG = frame_profile()
SHORT = frame_profile(lane_mask=0x0003)
HELD_READS = 8
SETTLE_CYCLES = 30_000

# Cycles after the abort in which the reader may still offer a burst of the pass
ABORT_ISSUE_CYCLES = 2

# A long frame of 16 chirp positions
LONG_FEWER = frame_profile(tx_slots=1, group_chirps=16)

# Frames of 16 tiles, so two of them fit the outstanding writes while their responses are held
TINY = frame_profile(lane_mask=0x0001, tx_slots=1, bin_count=16, group_chirps=16)
HELD_RESPONSES = (50_000, 50_000)

# Chirps beyond T x L in the first frame without a slot, chirps played in the second
UNTAKEN_EXTRA = 5
UNTAKEN_PLAYED = 7

# Eight lanes in two TX slots, so V = 16 and K = 32
LOCKSTEP = frame_profile(lane_mask=0x0F0F)
POLLS_PER_DONE_READ = 16

# Figures that the tests below check, filled by the tests before them
kept_figures = {}


async def play_held_frames(env):
    """Play frame 0 with its reads held after a few bursts, then frames 1 and 2 behind it, and return the hold."""
    await env.start_frames(LONG, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, HELD_READS, state))
    targets = random_targets(env.rng, LONG, TARGETS, SNR_DB)
    env.progress(f"frame 0: V {LONG.channels}, reads held after {HELD_READS} bursts, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, LONG, targets))

    # Play frames 1 and 2 back to back, each one group that closes with its last chirp
    await env.set_profile(SHORT)
    events = []
    for number in (1, 2):
        targets = random_targets(env.rng, SHORT, TARGETS, SNR_DB)
        events += scene_events(env.rng, SHORT, targets)
        env.progress(f"frame {number}: V {SHORT.channels}, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(events)
    return state


def check_aborted_header(env, overflow_possible):
    """Check frame 0's header: aborted, no records, its slot and every other field as the model has it."""
    header, records = listed_header(env, LIST_BASES[0], 0)
    if header is None:
        return ["frame 0: no list header written"], None
    errors, burst = aborted_header_errors(env, 0, ("fft_overflow",) if overflow_possible else ())
    if records:
        errors.append(f"frame 0: {len(records)} records written before its header, first at index {min(records)}")
    return errors, burst


def check_reads_after_abort(env, abort_cycle):
    """Count frame 0's read bursts taken after the abort, and those first offered later than the abort allows."""
    frame = env.model.frames[0]
    aborted = set(fm.read_bursts(frame.profile, frame.base))
    taken = [(offered, cycle, address) for offered, cycle, address in env.bus.ar_log
             if address in aborted and cycle > abort_cycle]
    late = [(offered, address) for offered, _, address in taken if offered > abort_cycle + ABORT_ISSUE_CYCLES]
    env.progress(f"abort seen on irq at cycle {abort_cycle}: {len(taken)} read bursts of frame 0 taken after it, "
                 f"{len(late)} of them first offered more than {ABORT_ISSUE_CYCLES} cycles later")
    errors = []
    if len(taken) > MAX_READ_BURSTS:
        errors.append(f"{len(taken)} read bursts of frame 0 taken after the abort, at most {MAX_READ_BURSTS} "
                      "can be in flight")
    if late:
        offered, address = late[0]
        errors.append(f"{len(late)} read bursts of frame 0 offered after the abort, first at {address:#x} in "
                      f"cycle {offered}")
    return errors


def check_doppler_abort(env, numbers, abort_cycle):
    """Check frame 0, aborted in its Doppler pass, and frames 1 and 2, all three done.

    Return the errors, and whether frame 0's partial pass may have set FFT_OVERFLOW.
    """
    errors = []
    if len(env.lists) != 3:
        errors.append(f"{len(env.lists)} list headers written, expected 3 (frames 0 to 2): "
                      + ", ".join(f"{base:#x} frame {fm.unpack_header(header)['frame']}"
                                  for base, header, _, _ in env.lists))

    # Check frame 0's header, its partial pass and everything written and read after the abort
    overflow_possible = bool(env.result(0).overflow.any())
    header_errors, header = check_aborted_header(env, overflow_possible)
    errors += header_errors
    errors += aborted_write_errors(env, 0, numbers, header)
    read_errors, extra_reads = aborted_read_errors(env, 0, numbers)
    errors += read_errors
    if not extra_reads:
        errors.append("frame 0 read nothing, so its Doppler pass never started")
    errors += check_reads_after_abort(env, abort_cycle)
    for number in numbers:
        errors += env.check_cube(number)
        errors += env.check_captured(number)
        found = env.result(number)
        env.progress(f"frame {number}: {len(found.records)} records expected, header {found.header:#x}")
        if not found.records:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
    return errors, overflow_possible


async def doppler_abort_irq_errors(env, numbers, overflow_possible):
    """Compare IRQ_STATUS with FRAME_OVERRUN added, and FFT_OVERFLOW left open when frame 0's partial pass may clamp."""
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = expected_irq(env, numbers) | rp.IRQ_FRAME_OVERRUN
    mask = ~rp.IRQ_FFT_OVERFLOW if overflow_possible else ~0
    env.progress(f"IRQ_STATUS {status:#x}")
    if status & mask != expected & mask:
        return [f"IRQ_STATUS {status:#x}, expected {expected:#x}"]
    return []


async def check_abort_counters(env, numbers):
    """Exact counters from the model, with frame 0's partial Doppler work between none and all of it."""
    errors, partial = await aborted_counter_errors(env, 0, numbers)
    if partial <= 0 or partial % LONG.loops:
        errors.append(f"frame 0 gave {partial} Doppler samples, expected a positive multiple of {LONG.loops}")
    errors += await abort_registers(env, 1, 0)
    return errors


@cocotb.test()
async def test_abort_mid_doppler(dut):
    """Frame 0 held in its Doppler pass while frames 1 and 2 wait, then ABORT_POST: frame 0 aborted, frames 1 and 2 exact."""
    env = FrameEnv(dut, seed_for("frame_abort"))
    await env.reset()
    env.start_watchdog(post_budget(LONG, 4) + SETTLE_CYCLES, "abort mid Doppler")

    # Hold AR once frame 0 has issued part of its first range block, then abort it
    state = await play_held_frames(env)
    await abort_post(env)
    await env.clock_cycles(64)

    # Release the reads and let frames 1 and 2 finish
    done = await env.read(fm.REG_FRAMES_DONE)
    aborts = await env.read(fm.REG_FRAMES_ABORTED)
    env.progress(f"frames 1 and 2 played with {len(env.reader.bursts)} read bursts taken, FRAMES_DONE {done}, "
                 f"FRAMES_ABORTED {aborts}, releasing AR")
    errors = []
    if not env.bus.irq_rises:
        errors.append("no interrupt at the abort of frame 0")
    abort_cycle = env.bus.irq_rises[0] if env.bus.irq_rises else env.cycles()
    if len(env.reader.bursts) >= len(fm.read_bursts(LONG, env.model.frames[0].base)):
        errors.append(f"stimulus: frame 0 took all {len(env.reader.bursts)} read bursts before the hold")
    state["hold"] = False
    numbers = [1, 2]
    await env.wait_frames_done(3, 3 * 60_000, "frames 0 to 2")

    # Wait for anything more that the block might still write
    await env.clock_cycles(SETTLE_CYCLES)
    done = await env.read(fm.REG_FRAMES_DONE)
    env.progress(f"after {SETTLE_CYCLES} more cycles: FRAMES_DONE {done}, {len(env.lists)} list headers written")
    abort_errors, overflow_possible = check_doppler_abort(env, numbers, abort_cycle)
    errors += abort_errors
    errors += await check_abort_counters(env, numbers)
    errors += await doppler_abort_irq_errors(env, numbers, overflow_possible)
    env.stop_watchdog()
    report(errors, "abort mid Doppler")


async def refusal_setup(env, label):
    """Hold frame 0 in its Doppler pass and the range write responses of frames 1 and 2, so no slot is free or waiting."""
    await env.start_frames(LONG_FEWER, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, HELD_READS, state))
    await env.run(scene_events(env.rng, LONG_FEWER, random_targets(env.rng, LONG_FEWER, TARGETS, SNR_DB)))
    await env.set_profile(TINY)
    env.memory.latency = HELD_RESPONSES
    events = []
    for _ in (1, 2):
        events += scene_events(env.rng, TINY, random_targets(env.rng, TINY, TARGETS, SNR_DB))
    env.progress(f"{label}: frame 0 held in its Doppler pass, write responses of frames 1 and 2 held "
                 f"{HELD_RESPONSES[0]} cycles")
    return state, events


async def refusal_counters(env, label):
    """Compare the chirp counters with the model, and expect no abort."""
    errors = []
    seen = await env.read_counters()
    aborts = await env.read(fm.REG_FRAMES_ABORTED)
    model = env.model.counters
    for name in ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps"):
        if seen[name] != model[name]:
            errors.append(f"{name}: expected {model[name]}, seen {seen[name]}")
    if aborts != 0:
        errors.append(f"FRAMES_ABORTED {aborts}, expected 0, because no frame waits")
    env.progress(f"{label}: counters " + ", ".join(f"{name} {seen[name]} (model {model[name]})"
                                                   for name in ("chirps_stored", "chirps_dropped", "drop_cause",
                                                                "extra_samples", "extra_chirps"))
                 + f", FRAMES_ABORTED {aborts}")
    return errors


@cocotb.test()
async def test_refused_whole_frame(dut):
    """Frame 3 finds no slot while frames 1 and 2 are in range processing: every chirp of frame 3 is a NO_BUFFER drop."""
    label = "refused frame"
    env = FrameEnv(dut, seed_for("frame_abort_whole"))
    await env.reset()
    env.start_watchdog(post_budget(SHORT, 4) + SETTLE_CYCLES, label)
    state, events = await refusal_setup(env, label)

    # Give frame 3 more chirps than T x L
    refused = scene_events(env.rng, TINY, random_targets(env.rng, TINY, TARGETS, SNR_DB))
    refused += scene_events(env.rng, TINY, [])[1:1 + UNTAKEN_EXTRA]
    refused[0].taken = False
    await env.run(events + refused)
    errors = await refusal_counters(env, label)
    state["hold"] = False
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_untaken_frame_positions(dut):
    """Frames without a slot: chirps beyond T x L are NO_BUFFER drops, and one cut short counts no missing chirps."""
    label = "frames without a slot"
    env = FrameEnv(dut, seed_for("frame_abort_untaken"))
    await env.reset()
    env.start_watchdog(post_budget(SHORT, 5) + SETTLE_CYCLES, label)
    state, events = await refusal_setup(env, label)

    # Give frame 3 more chirps than T x L and cut frame 4 short with END_FRAME
    longer = scene_events(env.rng, TINY, random_targets(env.rng, TINY, TARGETS, SNR_DB))
    longer += scene_events(env.rng, TINY, random_targets(env.rng, TINY, TARGETS, SNR_DB))[1:1 + UNTAKEN_EXTRA]
    shorter = scene_events(env.rng, TINY, random_targets(env.rng, TINY, TARGETS, SNR_DB))[:1 + UNTAKEN_PLAYED]
    longer[0].taken = False
    shorter[0].taken = False
    events += longer + shorter + [EndFrame()]
    env.progress(f"frames 1 to 4 have {TINY.positions} positions, frame 3 plays {len(longer) - 1} chirps and "
                 f"frame 4 {len(shorter) - 1}, neither finds a slot")
    await env.run(events)
    errors = await refusal_counters(env, label)
    state["hold"] = False
    env.stop_watchdog()
    report(errors, label)


async def poll_busy(env, cycles):
    """Read BUSY_CYCLES_0 and _1 back to back until FRAMES_DONE is 1 or the cycles run out."""
    samples = []
    start = env.cycles()
    while env.cycles() - start < cycles:
        for _ in range(POLLS_PER_DONE_READ):
            first = await env.read(rp.REG_BUSY_CYCLES_0)
            second = await env.read(rp.REG_BUSY_CYCLES_1)
            samples.append((env.cycles(), first, second))
        if await env.read(fm.REG_FRAMES_DONE) >= 1:
            return samples
    raise AssertionError(f"FRAMES_DONE still 0 after {cycles} cycles of polling")


def doppler_span(env, samples, range_samples, doppler_samples):
    """Find the polls around the Doppler input, or return an error."""
    before = [index for index, (_, first, second) in enumerate(samples) if first + second == range_samples]
    after = [index for index, (_, first, second) in enumerate(samples)
             if first + second == range_samples + doppler_samples]
    if not before or not after:
        sums = sorted({first + second for _, first, second in samples})
        return None, (f"no poll at {range_samples} or {range_samples + doppler_samples} busy samples, "
                      f"seen {sums[:3]} to {sums[-3:]}")
    return (before[-1], after[0]), None


@cocotb.test()
async def test_doppler_lockstep(dut):
    """Both pipelines end the last channel of every range-bin pair together: map, cube and Doppler rate."""
    env = FrameEnv(dut, seed_for("frame_lockstep"))
    await env.reset()
    env.start_watchdog(post_budget(LOCKSTEP), "Doppler lockstep")
    await env.start_frames(LOCKSTEP)

    targets = random_targets(env.rng, LOCKSTEP, TARGETS, SNR_DB)
    env.progress(f"frame 0: K {LOCKSTEP.bin_count}, V {LOCKSTEP.channels}, L {LOCKSTEP.loops}, no backpressure, "
                 "targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, LOCKSTEP, targets))

    # Poll the busy counters through the Doppler pass
    samples = await poll_busy(env, 60_000)
    await env.wait_frames_done(1, 60_000, "frame 0")
    errors = await check_frames(env, [0], 0)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0]):#x}")

    # Measure the frame's busy cycles and gaps with the load monitor
    final = snapshot(dut)
    start = LoadSnapshot(**{name: (0, 0) if isinstance(value, tuple) else 0 for name, value in vars(final).items()})
    errors += check_window(window("Doppler lockstep frame 0", start, final))
    errors += check_gaps(final, "Doppler lockstep")

    # Measure the Doppler input rate between the polls that bracket it
    range_samples = env.model.counters["busy_cycles"]
    doppler_samples = LOCKSTEP.bin_count * LOCKSTEP.channels * LOCKSTEP.loops
    ideal = doppler_samples / 2
    span, problem = doppler_span(env, samples, range_samples, doppler_samples)
    if problem:
        errors.append(f"Doppler time not measured: {problem}")
    else:
        first, last = span
        start, end = samples[first][0], samples[last][0]
        longest, shortest = end - start, samples[last - 1][0] - samples[first + 1][0]
        per_pipeline = [samples[last][lane] - samples[first][lane] for lane in (1, 2)]
        irq = [cycle for cycle in env.bus.irq_rises if cycle > start]
        env.progress(f"Doppler input: {doppler_samples} samples, ideal {ideal:.0f} cycles on two pipelines, "
                     f"measured {shortest} to {longest} cycles (at most "
                     f"{100 * (longest / ideal - 1):+.2f} %), pipelines took {per_pipeline[0]} and "
                     f"{per_pipeline[1]} samples, {len(samples)} polls")
        env.progress(f"post-processing from the start of the Doppler input to FRAME_DONE: "
                     f"{irq[0] - start if irq else 'no irq seen'} cycles (printed only)")
        kept_figures["doppler_span"] = (shortest, longest, ideal)
        if per_pipeline != [doppler_samples // 2] * 2:
            errors.append(f"pipelines took {per_pipeline} Doppler samples, expected {doppler_samples // 2} each")
    env.stop_watchdog()
    report(errors, "Doppler lockstep")


@cocotb.test()
async def test_doppler_rate(dut):
    """The Doppler pass of the lockstep frame keeps both pipelines busy within 5 % of the ideal."""
    if "doppler_span" not in kept_figures:
        raise AssertionError("no figures, test_doppler_lockstep did not get as far as its rate")
    errors = []
    shortest, longest, ideal = kept_figures["doppler_span"]
    log(f"Doppler pass: at most {longest} cycles (at least {shortest}) for an ideal {ideal:.0f}, "
        f"{100 * (longest / ideal - 1):+.2f} % at most")

    # Check the span between the bracketing polls, which bounds the input from above
    if longest > (1 + BUSY_MARGIN) * ideal:
        errors.append(f"Doppler input took up to {longest} cycles (at least {shortest}), more than "
                      f"{100 * BUSY_MARGIN:.0f} % above the ideal {ideal:.0f}")
    report(errors, "Doppler rate")
