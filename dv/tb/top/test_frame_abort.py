"""Frame abort and Doppler pipeline lockstep"""

from collections import Counter, defaultdict

import cocotb

from abort_env import REG_ABORTED_FRAME, abort_post, aborted_header_errors
from frame_env import (LIST_BASES, MAX_READ_BURSTS, FrameEnv, check_frames, expected_irq,
                       frame_profile, hold_reads, post_budget, random_targets, scene_events, write_burst_errors)
from load_env import BUSY_MARGIN, LoadSnapshot, check_gaps, check_window, snapshot, window
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import EndFrame, log, report, seed_for

REG_FRAMES_ABORTED = 0x240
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


def doppler_beats(found):
    """Return the 256-bit range-Doppler beats of a model result by address."""
    beats = defaultdict(int)
    for address, word in found.words.items():
        beats[address - address % fm.BEAT_BYTES] |= word << (address % fm.BEAT_BYTES * 8)
    return dict(beats)


def find_header(env, base, number):
    for list_base, header, _, records in env.lists:
        if list_base == base and fm.unpack_header(header)["frame"] == number:
            return header, records
    return None, None


def check_aborted_header(env, overflow_possible):
    """Check frame 0's header: aborted, no records, its slot and every other field as the model has it."""
    header, records = find_header(env, LIST_BASES[0], 0)
    if header is None:
        return ["frame 0: no list header written"]
    errors, _ = aborted_header_errors(env, 0, ("fft_overflow",) if overflow_possible else ())
    if records:
        errors.append(f"frame 0: {len(records)} records written before its header, first at index {min(records)}")
    return errors


def check_doppler_writes(env, numbers):
    """Compare frame 0's partial pass and the full passes of the given frames with the model, each by owner.

    Every frame-0 write must carry the model's value for its beat, and each beat is written at most once.
    """
    owners = env.attribution()
    aborted = doppler_beats(env.result(0))
    partial, repeated = owners.doppler_beats(0)
    errors = []
    for address, value in sorted(partial.items()):
        if address not in aborted:
            errors.append(f"frame 0 wrote range-Doppler beat {address:#x} outside its cube")
        elif value != aborted[address]:
            errors.append(f"frame 0 range-Doppler beat {address:#x}: expected {aborted[address]:#066x}, "
                          f"seen {value:#066x}")
        if len(errors) > 8:
            errors.append("further frame 0 range-Doppler mismatches not listed")
            break
    if repeated:
        errors.append(f"frame 0 wrote {len(repeated)} range-Doppler beats more than once, first {repeated[0]:#x}")
    for number in numbers:
        errors += env.check_cube(number, owners)
    env.progress(f"range-Doppler writes: {len(partial)} beats of frame 0 (of {len(aborted)}), "
                 f"{sum(len(owners.doppler_beats(number)[0]) for number in numbers)} beats of frames {numbers}")
    return errors, partial


def check_abort_memory(env, partial, numbers):
    """Compare the whole memory and the write bursts, with frame 0's partial pass taken as seen."""
    errors = []
    image = env.fill.copy()
    for frame in env.model.frames:
        fm.overlay_range(image, frame)
    for address, beat in partial.items():
        for index in range(fm.BEAT_ELEMENTS):
            image[address // rp.WORD_BYTES + index] = beat >> (32 * index) & fm.WORD_MASK
    for number in numbers:
        fm.overlay_post(image, env.result(number))
    actual = env.memory.words()
    wrong = [int(index) for index in (image != actual).nonzero()[0]]
    env.progress(f"comparing {actual.size} memory words, {len(wrong)} differ")
    for index in wrong[:8]:
        address = index * rp.WORD_BYTES
        errors.append(f"word {address:#x} ({env.locate(address)}): expected {int(image[index]):#010x}, "
                      f"seen {int(actual[index]):#010x}, fill {int(env.fill[index]):#010x}")
    if len(wrong) > 8:
        errors.append(f"{len(wrong)} memory words differ in all")

    # Check the burst list, frame 0's partial beats and its header included
    expected = Counter()
    for frame in env.model.frames:
        expected.update((address, 2) for address in frame.tiles)
    for address in partial:
        expected[(address, 1)] += 1
    expected[(LIST_BASES[0], 1)] += 1
    return errors + write_burst_errors(env, expected, numbers)


def check_abort_reads(env, numbers):
    """Every read of the later frames once, and at most one read of each of frame 0's bursts."""
    expected = Counter()
    for number in numbers:
        frame = env.model.frames[number]
        expected.update((address, fm.READ_BURST_BEATS) for address in fm.read_bursts(frame.profile, frame.base))
    frame = env.model.frames[0]
    aborted = {(address, fm.READ_BURST_BEATS) for address in fm.read_bursts(frame.profile, frame.base)}
    seen = Counter(env.reader.bursts)
    extra = seen - expected
    errors = [f"unexpected read burst of {beats} beats at {address:#x}, {count} times"
              for (address, beats), count in sorted(extra.items()) if (address, beats) not in aborted or count > 1]
    errors += [f"missing read burst of {beats} beats at {address:#x}, {count} times"
               for (address, beats), count in sorted((expected - seen).items())[:6]]
    env.progress(f"{sum(seen.values())} read bursts seen: {sum(extra.values())} of frame 0 (of {len(aborted)}), "
                 f"{sum(expected.values())} expected for frames {numbers}")
    if not extra:
        errors.append("frame 0 read nothing, so its Doppler pass never started")
    return errors[:12]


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


async def check_abort_counters(env, numbers):
    """Exact counters from the model, with frame 0's partial Doppler work between none and all of it."""
    errors = []
    seen = await env.read_counters()
    model = env.model.counters
    for name in ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps",
                 "config_errors"):
        if seen[name] != model[name]:
            errors.append(f"{name}: expected {model[name]}, seen {seen[name]}")
    if seen["frames_done"] != 1 + len(numbers):
        errors.append(f"frames_done: expected {1 + len(numbers)}, seen {seen['frames_done']}")

    # Bound the counters that frame 0's partial pass adds to
    aborted = env.result(0)
    results = [env.result(number) for number in numbers]
    bounds = {
        "busy_cycles": (model["busy_cycles"] + sum(found.profile.bin_count * found.profile.channels
                                                   * found.profile.loops for found in results),
                        aborted.profile.bin_count * aborted.profile.channels * aborted.profile.loops),
        "fft_overflows": (model["fft_overflows"] + sum(int(found.overflow.sum()) for found in results),
                          int(aborted.overflow.sum())),
        "output_saturations": (model["output_saturations"] + sum(found.saturations for found in results),
                               aborted.saturations),
    }
    for name, (low, span) in bounds.items():
        if not low <= seen[name] <= low + span:
            errors.append(f"{name}: expected {low} to {low + span}, seen {seen[name]}")
    partial = seen["busy_cycles"] - bounds["busy_cycles"][0]
    if partial <= 0 or partial % LONG.loops:
        errors.append(f"frame 0 gave {partial} Doppler samples, expected a positive multiple of {LONG.loops}")
    aborts = await env.read(REG_FRAMES_ABORTED)
    if aborts != 1:
        errors.append(f"FRAMES_ABORTED {aborts}, expected 1")
    last = await env.read(REG_ABORTED_FRAME)
    if last != 0:
        errors.append(f"ABORTED_FRAME {last}, expected 0")
    env.progress("counters " + ", ".join(f"{name} {value}" for name, value in seen.items())
                 + f", frames_aborted {aborts}, aborted_frame {last}, frame 0 Doppler samples {partial}")
    return errors


@cocotb.test()
async def test_abort_mid_doppler(dut):
    """Frame 0 held in its Doppler pass while frames 1 and 2 wait, then ABORT_POST: frame 0 aborted, frames 1 and 2 exact."""
    env = FrameEnv(dut, seed_for("frame_abort"))
    await env.reset()
    env.start_watchdog(post_budget(LONG, 4) + SETTLE_CYCLES, "abort mid Doppler")
    await env.start_frames(LONG, irq_enable=rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)

    # Hold AR once frame 0 has issued part of its first range block
    state = {"hold": True}
    env.reader.ar_channel.set_pause_generator(hold_reads(env.reader.bursts, HELD_READS, state))
    targets = random_targets(env.rng, LONG, TARGETS, SNR_DB)
    env.progress(f"frame 0: V {LONG.channels}, reads held after {HELD_READS} bursts, targets "
                 + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, LONG, targets))

    # Play frames 1 and 2 back to back, then abort frame 0
    await env.set_profile(SHORT)
    events = []
    for number in (1, 2):
        targets = random_targets(env.rng, SHORT, TARGETS, SNR_DB)
        events += scene_events(env.rng, SHORT, targets)
        env.progress(f"frame {number}: V {SHORT.channels}, targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(events)
    await abort_post(env)
    await env.clock_cycles(64)

    # Release the reads and let frames 1 and 2 finish
    done = await env.read(fm.REG_FRAMES_DONE)
    aborts = await env.read(REG_FRAMES_ABORTED)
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
    if len(env.lists) != 3:
        errors.append(f"{len(env.lists)} list headers written, expected 3 (frames 0 to 2): "
                      + ", ".join(f"{base:#x} frame {fm.unpack_header(header)['frame']}"
                                  for base, header, _, _ in env.lists))

    # Check frame 0's header and everything written after the abort
    overflow_possible = bool(env.result(0).overflow.any())
    errors += check_aborted_header(env, overflow_possible)
    doppler_errors, partial = check_doppler_writes(env, numbers)
    errors += doppler_errors
    errors += check_abort_memory(env, partial, numbers)
    errors += check_abort_reads(env, numbers)
    errors += check_reads_after_abort(env, abort_cycle)
    for number in numbers:
        errors += env.check_captured(number)
        found = env.result(number)
        env.progress(f"frame {number}: {len(found.records)} records expected, header {found.header:#x}")
        if not found.records:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
    errors += await check_abort_counters(env, numbers)

    # Check the interrupts
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = expected_irq(env, numbers) | rp.IRQ_FRAME_OVERRUN
    if overflow_possible:
        status_seen = status & ~rp.IRQ_FFT_OVERFLOW
        expected &= ~rp.IRQ_FFT_OVERFLOW
    else:
        status_seen = status
    if status_seen != expected:
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected:#x}")
    env.progress(f"IRQ_STATUS {status:#x}")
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
    aborts = await env.read(REG_FRAMES_ABORTED)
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
        measured = (longest + shortest) / 2
        per_pipeline = [samples[last][lane] - samples[first][lane] for lane in (1, 2)]
        irq = [cycle for cycle in env.bus.irq_rises if cycle > start]
        env.progress(f"Doppler input: {doppler_samples} samples, ideal {ideal:.0f} cycles on two pipelines, "
                     f"measured {shortest} to {longest} cycles (taken as {measured:.0f}, "
                     f"{100 * (measured / ideal - 1):+.1f} %), pipelines took {per_pipeline[0]} and "
                     f"{per_pipeline[1]} samples, {len(samples)} polls")
        env.progress(f"post-processing from the start of the Doppler input to FRAME_DONE: "
                     f"{irq[0] - start if irq else 'no irq seen'} cycles (printed only)")
        kept_figures["doppler_span"] = (measured, shortest, longest, ideal)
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
    span, shortest, longest, ideal = kept_figures["doppler_span"]
    log(f"Doppler pass: {span:.0f} cycles ({shortest} to {longest}) for an ideal {ideal:.0f}, "
        f"{100 * (span / ideal - 1):+.2f} %")
    if span > (1 + BUSY_MARGIN) * ideal:
        errors.append(f"Doppler input took {span:.0f} cycles ({shortest} to {longest}), more than "
                      f"{100 * BUSY_MARGIN:.0f} % above the ideal {ideal:.0f}")
    report(errors, "Doppler rate")
