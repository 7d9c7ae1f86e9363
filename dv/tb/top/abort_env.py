"""Aborts of the frame in post-processing"""

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from attribution import words_to_beats
from frame_env import write_burst_errors
from mrs_model import frame as fm
from mrs_model import range_path as rp

CTRL_ABORT_POST = 1 << 9

EXACT_COUNTERS = ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps", "config_errors")

PASS_EVENTS = ("seq_dr_start", "dr_seq_done", "seq_cfar_start", "cfar_seq_done", "pk_seq_done")


async def abort_post(env, label="ABORT_POST"):
    """Write CTRL.ABORT_POST with ENABLE kept, and return the cycle in which the write completed."""
    await env.write(rp.REG_CTRL, rp.CTRL_ENABLE | CTRL_ABORT_POST)
    cycle = env.cycles()
    env.progress(f"{label} written at cycle {cycle}")
    return cycle


class PassWatch:
    """Cycles of the pass starts and ends that the sequencer exchanges with the units."""

    def __init__(self, dut):
        self.dut = dut
        self.events = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        top = self.dut.u_top
        while True:
            await FallingEdge(self.dut.clk)
            cycle = int(self.dut.cycle_count.value)
            for name in PASS_EVENTS:
                if int(getattr(top, name).value):
                    self.events.append((cycle, name))

    def stop(self):
        self.task.cancel()

    def cycles(self, name):
        return [cycle for cycle, event in self.events if event == name]

    def phase_at(self, cycle):
        """Name the post-processing pass running at a cycle from the last event before it."""
        before = [event for seen, event in self.events if seen <= cycle]
        last = before[-1] if before else None
        return {"seq_dr_start": "Doppler", "dr_seq_done": "Doppler", "seq_cfar_start": "CFAR and peak",
                "cfar_seq_done": "CFAR and peak", "pk_seq_done": "after CFAR and peak", None: "none"}[last]


def listed_header(env, base, number):
    """Return the header and records of a frame's list at one base, or None and None."""
    for list_base, header, _, records in env.lists:
        if list_base == base and fm.unpack_header(header)["frame"] == number:
            return header, records
    return None, None


def header_bursts(env, number):
    """Return every header write of a frame, found by its frame number at one of its list bases."""
    frame = env.model.frames[number]
    bases = set(frame.profile.list_bases)
    start = env.frame_starts[number] if number < len(env.frame_starts) else 0
    return [burst for burst in env.write_log() if burst.address in bases and burst.beats == 1 and burst.cycle >= start
            and burst.beat(0) & fm.WORD_MASK == number]


def aborted_header_errors(env, number, open_fields=()):
    """Compare the one header of a frame aborted in post-processing with the model, field by field.

    open_fields names the header fields that partial work may or may not have set.
    """
    headers = header_bursts(env, number)
    if len(headers) != 1:
        return [f"frame {number}: {len(headers)} list headers written, expected 1"], None
    burst = headers[0]
    frame = env.model.frames[number]
    slot = getattr(frame, "slot", None)
    if slot is None:
        return [f"frame {number}: no slot placed"], burst
    expected_base = env.list_base_of(number)
    expected = fm.aborted_header(frame, slot, fft_overflow=number in env.range_overflow)
    seen = burst.beat(0)
    seen_fields, expected_fields = fm.unpack_header(seen), fm.unpack_header(expected)
    for name in open_fields:
        expected_fields[name] = seen_fields[name]
    changed = {name: (expected_fields[name], seen_fields[name]) for name in seen_fields
               if seen_fields[name] != expected_fields[name]}
    env.progress(f"frame {number} header {seen:#x} at {burst.address:#x}: {seen_fields}")
    errors = []
    if changed:
        errors.append(f"frame {number}: aborted header fields (expected, seen) {changed}")
    if burst.address != expected_base:
        errors.append(f"frame {number}: header at {burst.address:#x}, expected {expected_base:#x}")
    return errors, burst


def writes_after_header(env, number, header):
    """Return the writes given to a frame after its header."""
    owners = env.attribution()
    late = []
    for kind, bursts in owners.owned[number].items():
        late += [(burst.cycle, kind, burst.address) for _, burst in bursts if burst.cycle > header.cycle]
    return sorted(late)


def irq_order_errors(env, command_cycle, header, rises):
    """FRAME_OVERRUN at the command and before the header, FRAME_DONE only after the header's response.

    rises are the cycles of the irq edges seen with only FRAME_OVERRUN and then only FRAME_DONE enabled.
    """
    errors = []
    overrun, done = rises
    if overrun is None:
        errors.append("FRAME_OVERRUN never raised irq after ABORT_POST")
    elif overrun < command_cycle - 4 or overrun > header.cycle:
        errors.append(f"FRAME_OVERRUN at cycle {overrun}, command at {command_cycle}, header written at "
                      f"{header.cycle}")
    if done is None:
        errors.append("FRAME_DONE never raised irq for the aborted frame")
    elif header.response is None or done <= header.response:
        errors.append(f"FRAME_DONE at cycle {done}, header response at {header.response}")
    env.progress(f"command at cycle {command_cycle}, FRAME_OVERRUN at {overrun}, header AW data at {header.cycle}, "
                 f"response at {header.response}, FRAME_DONE at {done}")
    return errors


async def abort_registers(env, aborts, number):
    """Check FRAMES_ABORTED and ABORTED_FRAME."""
    errors = []
    count = await env.read(fm.REG_FRAMES_ABORTED)
    last = await env.read(fm.REG_ABORTED_FRAME)
    env.progress(f"FRAMES_ABORTED {count}, ABORTED_FRAME {last}")
    if count != aborts:
        errors.append(f"FRAMES_ABORTED {count}, expected {aborts}")
    if last != number:
        errors.append(f"ABORTED_FRAME {last}, expected {number}")
    return errors


# ---------------------------------------------------------------------------
# Abort runs


async def wait_for(env, condition, cycles, label, poll=8):
    """Poll a condition every few cycles, and fail after cycles."""
    start = env.cycles()
    while not condition():
        if env.cycles() - start > cycles:
            raise AssertionError(f"{label}: not seen within {cycles} cycles")
        await env.clock_cycles(poll)
    return env.cycles()


class IrqOrder:
    """Only FRAME_OVERRUN enabled around the command, then only FRAME_DONE, each rise kept."""

    def __init__(self, env):
        self.env = env
        self.overrun = None
        self.done = None
        self.status_at_overrun = None

    async def arm(self):
        await self.env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_OVERRUN)
        await self.env.write(rp.REG_IRQ_STATUS, 0xFFFF_FFFF)

    async def follow(self, command_cycle, cycles=20_000):
        """Wait for the FRAME_OVERRUN rise, then switch to FRAME_DONE and wait for its rise."""
        env = self.env
        bus = env.bus

        def rise_after(cycle):
            return next((rise for rise in bus.irq_rises if rise >= cycle), None)

        try:
            await wait_for(env, lambda: rise_after(command_cycle - 4) is not None, cycles, "FRAME_OVERRUN", poll=1)
        except AssertionError as error:
            env.progress(str(error))
            return
        self.overrun = rise_after(command_cycle - 4)
        self.status_at_overrun = await env.read(rp.REG_IRQ_STATUS)
        await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
        switched = env.cycles()
        await env.write(rp.REG_IRQ_STATUS, rp.IRQ_FRAME_OVERRUN)
        try:
            await wait_for(env, lambda: rise_after(switched - 2) is not None, 5 * cycles, "FRAME_DONE")
        except AssertionError as error:
            env.progress(str(error))
            return
        self.done = rise_after(switched - 2)


def aborted_write_errors(env, number, numbers, header, doppler_done=False):
    """Compare every write of the aborted frame with the model, and the whole memory and burst list.

    The aborted frame may leave any part of its range-Doppler cube and a prefix
    of its list, each beat as the model has it and written once, then its
    header. With doppler_done its whole cube must be written. The frames in
    numbers leave everything.
    """
    errors = []
    owners = env.attribution()
    found = env.result(number)
    model_beats = dict(words_to_beats(found.words))
    partial, repeated = owners.doppler_beats(number)
    wrong = [address for address, value in partial.items() if model_beats.get(address) != value]
    for address in wrong[:4]:
        errors.append(f"frame {number} range-Doppler beat {address:#x}: expected {model_beats.get(address, 0):#066x}, "
                      f"seen {partial[address]:#066x}")
    if repeated:
        errors.append(f"frame {number} wrote {len(repeated)} range-Doppler beats more than once")
    if doppler_done and set(partial) != set(model_beats):
        errors.append(f"frame {number} wrote {len(set(partial) & set(model_beats))} of its {len(model_beats)} "
                      "range-Doppler beats, but its Doppler pass ended before the abort")
    _, records = owners.list_of(number)
    if sorted(records) != list(range(len(records))):
        errors.append(f"frame {number} wrote records {sorted(records)[:8]}, not a prefix of its list")
    for index, beat in sorted(records.items()):
        if index >= len(found.records) or beat != found.records[index]:
            errors.append(f"frame {number} record {index} differs from the model")
            break
    env.progress(f"frame {number}: {len(partial)} of {len(model_beats)} range-Doppler beats and {len(records)} of "
                 f"{len(found.records)} records written before its header")
    if header is not None:
        late = writes_after_header(env, number, header)
        if late:
            errors.append(f"frame {number}: {len(late)} writes after its header, first {late[0]}")

    # Build the memory image from the range tiles, the partial frame and the complete ones
    image = env.fill.copy()
    for frame in env.model.frames:
        fm.overlay_range(image, frame)
    base = env.list_base_of(number)
    written = {address: value for address, value in partial.items()}
    written.update({base + fm.BEAT_BYTES * (1 + index): beat for index, beat in records.items()})
    if header is not None:
        written[header.address] = header.beat(0)
    for address, beat in written.items():
        for part in range(fm.BEAT_ELEMENTS):
            image[address // rp.WORD_BYTES + part] = beat >> (32 * part) & fm.WORD_MASK
    for later in numbers:
        fm.overlay_post(image, env.result(later))
    actual = env.memory.words()
    differ = (image != actual).nonzero()[0]
    env.progress(f"comparing {actual.size} memory words, {len(differ)} differ")
    for index in differ[:6]:
        address = int(index) * rp.WORD_BYTES
        errors.append(f"word {address:#x} ({env.locate(address)}): expected {int(image[index]):#010x}, "
                      f"seen {int(actual[index]):#010x}")

    # Compare the burst list
    expected = Counter()
    for frame in env.model.frames:
        expected.update((address, 2) for address in frame.tiles)
    expected.update((address, 1) for address in written)
    return errors + write_burst_errors(env, expected, numbers)


def aborted_read_errors(env, number, numbers, doppler_done=False):
    """Every read of the frames in numbers once, and no read of the aborted frame beyond its own passes.

    With doppler_done every Doppler read of the aborted frame must come once
    too, and only its gathers may be missing.
    """
    env.place_frames()
    expected, allowed = Counter(), Counter()
    for later in numbers:
        frame = env.model.frames[later]
        expected.update((address, fm.READ_BURST_BEATS) for address in fm.read_bursts(frame.profile, frame.base))
        expected.update(env.result(later).gather_bursts)
    frame = env.model.frames[number]
    doppler_reads = [(address, fm.READ_BURST_BEATS) for address in fm.read_bursts(frame.profile, frame.base)]
    (expected if doppler_done else allowed).update(doppler_reads)
    allowed.update(env.result(number).gather_bursts)
    seen = Counter(env.read_log())
    extra = seen - expected
    errors = [f"unexpected read burst of {beats} beats at {address:#x}, {count} times"
              for (address, beats), count in sorted((extra - allowed).items())[:6]]
    errors += [f"missing read burst of {beats} beats at {address:#x}, {count} times"
               for (address, beats), count in sorted((expected - seen).items())[:6]]
    env.progress(f"{sum(seen.values())} read bursts: {sum(extra.values())} of frame {number} (of "
                 f"{sum(allowed.values())}), {sum(expected.values())} expected for frames {numbers}")
    return errors, sum(extra.values())


def exact_counter_errors(env, seen, number, numbers):
    """Compare the counters that post-processing leaves alone with the model, and count the aborted frame as done."""
    errors = []
    model = env.model.counters
    for name in EXACT_COUNTERS:
        if seen[name] != model[name]:
            errors.append(f"{name}: expected {model[name]}, seen {seen[name]}")
    done = sum(1 for frame in env.model.frames if frame.taken and frame.number <= max(numbers + [number]))
    if seen["frames_done"] != done:
        errors.append(f"frames_done: expected {done}, seen {seen['frames_done']}")
    return errors


async def aborted_counter_errors(env, number, numbers, doppler_done=False):
    """Counters exact from the model, with the aborted frame's post-processing work between none and all of it.

    With doppler_done the aborted frame's whole Doppler pass counts, and only
    its angle work is open.
    """
    seen = await env.read_counters()
    errors = exact_counter_errors(env, seen, number, numbers)
    model = env.model.counters
    aborted = env.result(number)
    results = [env.result(later) for later in numbers]

    def doppler_samples(found):
        profile = found.profile
        return profile.bin_count * profile.channels * profile.loops

    # Bound each counter by its least value and the span that the aborted frame may add
    bounds = {
        "busy_cycles": (model["busy_cycles"] + sum(doppler_samples(found) + sum(found.angle_busy) for found in results),
                        doppler_samples(aborted), sum(aborted.angle_busy)),
        "fft_overflows": (model["fft_overflows"] + sum(int(found.overflow.sum()) + found.angle_overflows
                                                       for found in results),
                          int(aborted.overflow.sum()), aborted.angle_overflows),
        "output_saturations": (model["output_saturations"] + sum(found.saturations + found.angle_saturations
                                                                 for found in results),
                               aborted.saturations, aborted.angle_saturations),
    }
    limits = {}
    for name, (low, doppler, angle) in bounds.items():
        low, span = (low + doppler, angle) if doppler_done else (low, doppler + angle)
        limits[name] = (low, span)
        if not low <= seen[name] <= low + span:
            errors.append(f"{name}: expected {low} to {low + span}, seen {seen[name]}")
    low, span = limits["busy_cycles"]
    env.progress("counters " + ", ".join(f"{name} {value}" for name, value in seen.items())
                 + f", frame {number} post-processing samples {seen['busy_cycles'] - low} of {span}")
    return errors, seen["busy_cycles"] - low
