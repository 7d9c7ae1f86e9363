"""FFT and reorder testbench environment"""

from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge, Timer

from mrs_model import fft as model_fft
from mrs_model import reorder as model_reorder
from unit_bench import load_package

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 4
TAIL_CYCLES = 64

PKG = load_package()
FFT_WIDTH = PKG["FftWidth"]
SAMPLE_WIDTH = PKG["SampleWidth"]
NUM_STAGES = PKG["NumStages"]
STAGE_SHIFT_WIDTH = PKG["StageShiftWidth"]
FFT_LATENCY = PKG["FftLatency"]
MAX_FFT_SIZE = PKG["MaxFftSize"]
RING_ENTRIES = PKG["ReorderEntries"]
JOB_WIDTH = 2

# Give up when a ready consumer has seen no output for this many cycles
WATCHDOG_CYCLES = FFT_LATENCY + 2 * MAX_FFT_SIZE + 1024

# Reorder output word, LSB first: sample, then the tag from its last field up
SINK_FIELDS = [
    ("i", SAMPLE_WIDTH, True),
    ("q", SAMPLE_WIDTH, True),
    ("last", 1, False),
    ("first", 1, False),
    ("ecc_error", 1, False),
    ("overflow", 1, False),
    ("shift_total", PKG["ShiftTotalWidth"], False),
    ("size", PKG["SizeCodeWidth"], False),
    ("bin", PKG["BinWidth"], False),
    ("aux", PKG["AuxWidth"], False),
    ("index", PKG["IndexWidth"], False),
    ("channel", PKG["ChannelWidth"], False),
    ("frame", PKG["FrameIdWidth"], False),
    ("job", JOB_WIDTH, False),
]

# FFT observation word, LSB first: data, tag, then the descriptor's FFT shift
FFT_FIELDS = [
    ("re", FFT_WIDTH, True),
    ("im", FFT_WIDTH, True),
    ("overflow", 1, False),
    ("schedule", NUM_STAGES * STAGE_SHIFT_WIDTH, False),
    ("size", PKG["SizeCodeWidth"], False),
    ("last", 1, False),
    ("first", 1, False),
    ("valid", 1, False),
    ("fft_shift", PKG["FftShiftWidth"], False),
]

TAG_FIELDS = [
    "job",
    "frame",
    "channel",
    "index",
    "aux",
    "bin",
    "size",
    "shift_total",
    "overflow",
    "ecc_error",
    "first",
    "last",
]


def decode(words, fields):
    """Split a list of packed words into named numpy arrays."""
    result = {}
    values = [int(word) for word in words]
    offset = 0
    for name, width, signed in fields:
        mask = (1 << width) - 1
        column = np.array([(value >> offset) & mask for value in values], dtype=np.int64)
        if signed:
            column = np.where(column >= 1 << (width - 1), column - (1 << width), column)
        result[name] = column
        offset += width
    return result


def schedule_code(schedule):
    """Pack a per-position schedule into fft_schedule_t."""
    code = 0
    for stage, shift in enumerate(schedule):
        code |= shift << (STAGE_SHIFT_WIDTH * stage)
    return code


def build_schedule(schedule, log_max_size):
    """Rotate a full-size schedule onto the positions of a reduced build.

    Position k of a build with 2**log_max_size points does the work of
    position k + (12 - log_max_size) / 2 of the full build, so the model keeps
    the full-size schedule and the entries that no position reads move to the
    end.
    """
    offset = (model_fft.LOG_MAX_SIZE - log_max_size) // 2
    return list(schedule[offset:]) + list(schedule[:offset])


@dataclass
class Xform:
    """One transform with its input and descriptor."""

    n: int
    re: np.ndarray
    im: np.ndarray
    schedule: list
    desc: model_reorder.Descriptor
    gap: int = 0
    double_error_bins: set = field(default_factory=set)

    @property
    def size(self):
        return 1 << self.n


def random_desc(rng, n, job=None, out_shift=None):
    """Draw a descriptor with a valid range window."""
    size = 1 << n
    job = int(rng.integers(0, 4)) if job is None else job
    bin_start = int(rng.integers(0, size))
    bin_count = int(rng.integers(1, size - bin_start + 1))
    if job != model_reorder.JOB_RANGE and rng.random() < 0.5:
        bin_start, bin_count = 0, 0
    return model_reorder.Descriptor(
        job=job,
        frame=int(rng.integers(0, 1 << PKG["FrameIdWidth"])),
        channel=int(rng.integers(0, 1 << PKG["ChannelWidth"])),
        index=int(rng.integers(0, 1 << PKG["IndexWidth"])),
        aux=int(rng.integers(0, 1 << PKG["AuxWidth"])),
        out_shift=int(rng.integers(0, PKG["MaxOutShift"] + 1)) if out_shift is None else out_shift,
        bin_start=bin_start,
        bin_count=bin_count,
    )


def random_xform(rng, n, schedule=None, desc=None, amplitude_bits=None, gap=0):
    """Draw a transform with random data, schedule and descriptor."""
    size = 1 << n
    if amplitude_bits is None:
        amplitude_bits = int(rng.integers(8, FFT_WIDTH))
    limit = 1 << amplitude_bits
    re_in = rng.integers(-limit, limit, size).clip(-(1 << (FFT_WIDTH - 1)), (1 << (FFT_WIDTH - 1)) - 1)
    im_in = rng.integers(-limit, limit, size).clip(-(1 << (FFT_WIDTH - 1)), (1 << (FFT_WIDTH - 1)) - 1)
    if schedule is None:
        schedule = [int(value) for value in rng.integers(0, 3, NUM_STAGES)]
    if desc is None:
        desc = random_desc(rng, n)
    return Xform(n=n, re=re_in, im=im_in, schedule=schedule, desc=desc, gap=gap)


def windowed(rng, n, bin_start, bin_count):
    """Draw a range transform that keeps bin_count bins from bin_start."""
    desc = random_desc(rng, n, job=model_reorder.JOB_RANGE)
    desc.bin_start, desc.bin_count = bin_start, bin_count
    return random_xform(rng, n, desc=desc)


def gapped_xforms(rng, sizes):
    """Draw transforms of the given log sizes, some after a gap of up to 3 cycles."""
    return [random_xform(rng, int(n), gap=int(rng.integers(0, 4)) * int(rng.random() < 0.2)) for n in sizes]


def noise_xform(rng, n, level_db, schedule=None, desc=None):
    """Draw complex Gaussian noise level_db below 16-bit full scale."""
    size = 1 << n
    full_scale = (1 << (SAMPLE_WIDTH - 1)) - 1
    sigma = full_scale * 10 ** (level_db / 20) / np.sqrt(2)
    low, high = -(1 << (SAMPLE_WIDTH - 1)), full_scale
    re_in = np.rint(rng.normal(0, sigma, size)).clip(low, high).astype(np.int64)
    im_in = np.rint(rng.normal(0, sigma, size)).clip(low, high).astype(np.int64)
    if schedule is None:
        schedule = [0] * NUM_STAGES
    if desc is None:
        desc = random_desc(rng, n, job=model_reorder.JOB_DOPPLER)
    return Xform(n=n, re=re_in, im=im_in, schedule=schedule, desc=desc)


class Stream:
    """Per-slot input arrays of a sequence of transforms."""

    def __init__(self, xforms):
        self.xforms = xforms
        slots = sum(xform.gap + xform.size for xform in xforms)
        self.valid = np.zeros(slots, dtype=np.int64)
        self.first = np.zeros(slots, dtype=np.int64)
        self.last = np.zeros(slots, dtype=np.int64)
        self.re = np.zeros(slots, dtype=np.int64)
        self.im = np.zeros(slots, dtype=np.int64)
        self.owner = np.full(slots, -1, dtype=np.int64)
        self.first_slot = []
        self.last_slot = []
        mask = (1 << FFT_WIDTH) - 1
        slot = 0
        for number, xform in enumerate(xforms):
            slot += xform.gap
            end = slot + xform.size
            self.valid[slot:end] = 1
            self.first[slot] = 1
            self.last[end - 1] = 1
            self.re[slot:end] = xform.re & mask
            self.im[slot:end] = xform.im & mask
            self.owner[slot:end] = number
            self.first_slot.append(slot)
            self.last_slot.append(end - 1)
            slot = end
        self.slots = slots
        self.samples = int(self.valid.sum())


class Expected:
    """Expected reorder output of a stream, from the bit-exact model."""

    def __init__(self, xforms):
        self.fields = {name: [] for name in ["i", "q"] + TAG_FIELDS}
        self.owner = []
        self.check_data = []
        self.saturate_count = 0
        for number, xform in enumerate(xforms):
            samples, saturated = model_reorder.transform_output(
                xform.re, xform.im, xform.schedule, xform.desc
            )
            self.saturate_count += saturated
            for sample in samples:
                double = sample.bin in xform.double_error_bins
                for name in self.fields:
                    value = getattr(sample, name)
                    if name == "ecc_error":
                        value = value or double
                    self.fields[name].append(int(value))
                self.owner.append(number)
                self.check_data.append(not double)
        self.fields = {name: np.array(values, dtype=np.int64) for name, values in self.fields.items()}
        self.owner = np.array(self.owner, dtype=np.int64)
        self.check_data = np.array(self.check_data, dtype=bool)
        self.count = len(self.owner)


class FftEnv:
    """Driver, monitors and scoreboard around mrs_fft_tb."""

    def __init__(self, dut, name="fft"):
        self.dut = dut
        self.log = dut._log
        self.name = name
        self.clock_task = None
        self.in_reset = True
        self.reset_seen = False
        self.log_max_size = None
        self.ring_log_max_size = None
        self.ring_entries = None

    async def start_clock(self):
        self.clock_task = cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))

    def idle_inputs(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_first.value = 0
        dut.in_last.value = 0
        dut.in_size.value = PKG["LogMinFftSize"]
        dut.in_schedule.value = 0
        dut.in_re.value = 0
        dut.in_im.value = 0
        for name in ["job", "frame", "channel", "index", "aux", "out_shift", "bin_start", "bin_count"]:
            getattr(dut, "desc_" + name).value = 0
        dut.host_ro_inject.value = 0

    async def reset(self, cycles=RESET_CYCLES, sink_ready=1):
        """Assert rst_n and release it right after a rising edge."""
        dut = self.dut
        self.idle_inputs()
        dut.sink_ready.value = sink_ready

        # make a falling edge before the first clock, so every asynchronous reset sees it
        if self.clock_task is None:
            dut.rst_n.value = 1
            await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.rst_n.value = 0
        self.in_reset = True

        # start the clock only once rst_n is low, so no edge sees random state out of reset
        if self.clock_task is None:
            await Timer(CLOCK_PERIOD_PS, unit="ps")
            await self.start_clock()
            self.log_max_size = int(dut.log_max_size.value)
            self.ring_log_max_size = int(dut.ring_log_max_size.value)
            self.ring_entries = int(dut.ring_entries.value)
            self.log.info(
                "build of %d points, reorder of %d points with %d ring entries",
                1 << self.log_max_size,
                1 << self.ring_log_max_size,
                self.ring_entries,
            )
        for cycle in range(cycles):
            await RisingEdge(dut.clk)

            # the first edge only clears flops whose reset saw no falling edge
            if cycle == 0 and not self.reset_seen:
                continue
            if int(dut.advance.value) != 0 or int(dut.sink_valid.value) != 0:
                raise AssertionError("advance or sink_valid high during reset")
        dut.rst_n.value = 1
        self.in_reset = False
        self.reset_seen = False
        self.log.info("reset released")

    async def assert_reset_now(self):
        """Assert rst_n between clock edges."""
        await Timer(CLOCK_PERIOD_PS // 5, unit="ps")
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.reset_seen = True

    def counters(self):
        dut = self.dut
        names = ["cycle_count", "advance_low_count", "in_taken_count", "sink_accept_count"]
        names += ["saturate_count", "ecc_single_count", "ecc_double_count"]
        return {name: int(getattr(dut, name).value) for name in names}

    async def pulse_inject(self, code):
        """Pulse host_ro_inject for one cycle."""
        self.dut.host_ro_inject.value = code
        await RisingEdge(self.dut.clk)
        self.dut.host_ro_inject.value = 0

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)


class Run:
    """One stream pushed through the pipeline and checked against the model."""

    def __init__(self, env, xforms, ready=None, watch_fft=False, label="run"):
        self.env = env
        self.dut = env.dut
        self.log = env.log
        self.label = label
        self.stream = Stream(xforms)
        self.expected = Expected(xforms)
        self.ready = ready
        self.watch_fft = watch_fft
        self.words = []
        self.accept_cycle = []
        self.fft_words = []
        self.fft_cycle = []
        self.taken_cycle = np.full(self.stream.slots, -1, dtype=np.int64)
        self.advance_low_while_driving = 0
        self.advance_low_after_start = 0
        self.errors = []
        self.done = Event()
        self.tasks = []
        self.cycle = 0
        self.start_counters = None
        self.end_counters = None
        assert self.expected.count > 0, "expected list is empty"

    def start(self):
        self.start_counters = self.env.counters()
        self.log.info(
            "%s: %d transforms, %d input samples, %d expected outputs",
            self.label,
            len(self.stream.xforms),
            self.stream.samples,
            self.expected.count,
        )
        self.tasks = [cocotb.start_soon(self.drive()), cocotb.start_soon(self.monitor())]
        if self.watch_fft:
            self.tasks.append(cocotb.start_soon(self.monitor_fft()))

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    async def drive(self):
        """Present the stream, moving on in every advancing cycle."""
        dut = self.dut
        stream = self.stream
        xforms = stream.xforms
        clk_edge = RisingEdge(dut.clk)
        advance = dut.advance
        ports = (dut.in_valid, dut.in_first, dut.in_last, dut.in_re, dut.in_im)
        columns = (stream.valid, stream.first, stream.last, stream.re, stream.im)
        shown = [None] * len(ports)
        desc_ports = [
            (dut.desc_job, "job"),
            (dut.desc_frame, "frame"),
            (dut.desc_channel, "channel"),
            (dut.desc_index, "index"),
            (dut.desc_aux, "aux"),
            (dut.desc_out_shift, "out_shift"),
            (dut.desc_bin_start, "bin_start"),
            (dut.desc_bin_count, "bin_count"),
        ]
        first_slot = {slot: number for number, slot in enumerate(stream.first_slot)}

        def present(slot):
            if slot >= stream.slots:
                if shown[0] != 0:
                    ports[0].value = 0
                    shown[0] = 0
                return
            if slot in first_slot:
                xform = xforms[first_slot[slot]]
                dut.in_size.value = xform.n
                dut.in_schedule.value = schedule_code(build_schedule(xform.schedule, self.env.log_max_size))
                for port, name in desc_ports:
                    port.value = getattr(xform.desc, name)
            for position, port in enumerate(ports):
                value = int(columns[position][slot])
                if shown[position] != value or position >= 3:
                    port.value = value
                    shown[position] = value

        slot = 0
        present(slot)
        cycle = 0
        while slot < stream.slots:
            await clk_edge
            cycle += 1
            if int(advance.value):
                self.taken_cycle[slot] = cycle
                slot += 1
                present(slot)
            else:
                self.advance_low_while_driving += 1
                if slot > 0:
                    self.advance_low_after_start += 1
        self.log.info("%s: input stream taken by cycle %d", self.label, cycle)

        # keep watching the advance enable while the pipeline drains
        while True:
            await clk_edge
            if not int(advance.value):
                self.advance_low_after_start += 1

    async def monitor(self):
        """Accept output samples, drive ready and run the watchdog."""
        dut = self.dut
        clk_edge = RisingEdge(dut.clk)
        sink_valid = dut.sink_valid
        sink_word = dut.sink_word
        sink_ready = dut.sink_ready
        ready = self.ready
        ready_length = 0 if ready is None else len(ready)
        ready_now = 1 if ready is None or ready_length == 0 else int(ready[0])
        sink_ready.value = ready_now
        expected = self.expected.count
        received = 0
        starved = 0
        held = None
        cycle = 0
        report_step = max(expected // 8, 1)
        done_cycle = None
        while True:
            await clk_edge
            cycle += 1
            valid = int(sink_valid.value)
            if valid:
                if ready_now:
                    word = sink_word.value.to_unsigned()
                    if held is not None and word != held:
                        self.errors.append(f"output changed while held at cycle {cycle}")
                    held = None
                    self.words.append(word)
                    self.accept_cycle.append(cycle)
                    received += 1
                    starved = 0
                    if received % report_step == 0:
                        self.log.info("%s: %d of %d outputs at cycle %d", self.label, received, expected, cycle)
                    if received == expected:
                        done_cycle = cycle
                else:
                    word = sink_word.value.to_unsigned()
                    if held is not None and word != held:
                        self.errors.append(f"output changed while held at cycle {cycle}")
                    held = word
            else:
                if held is not None:
                    self.errors.append(f"sink_valid dropped while held at cycle {cycle}")
                    held = None
                if ready_now and received < expected:
                    starved += 1
                    if starved > WATCHDOG_CYCLES:
                        self.done.set()
                        raise AssertionError(
                            f"{self.label}: watchdog, no output for {WATCHDOG_CYCLES} ready cycles "
                            f"after {received} of {expected} outputs"
                        )
            if done_cycle is not None and cycle - done_cycle >= TAIL_CYCLES:
                self.cycle = cycle
                self.done.set()
            if ready is not None:
                ready_now = int(ready[cycle]) if cycle < ready_length else 1
                sink_ready.value = ready_now

    async def monitor_fft(self):
        """Record every FFT output sample passed to the reorder."""
        dut = self.dut
        clk_edge = RisingEdge(dut.clk)
        advance = dut.advance
        valid = dut.fft_out_valid
        word = dut.fft_out_word
        cycle = 0
        while True:
            await clk_edge
            cycle += 1
            if int(valid.value) and int(advance.value):
                self.fft_words.append(word.value.to_unsigned())
                self.fft_cycle.append(cycle)

    async def wait(self):
        await self.done.wait()
        self.stop()
        self.end_counters = self.env.counters()

    def input_span(self):
        """Cycles from the first to the last input sample taken."""
        return int(self.taken_cycle[-1] - self.taken_cycle[self.stream.first_slot[0]] + 1)

    @property
    def advance_low_while_driving_after_start(self):
        first = self.stream.first_slot[0]
        return self.input_span() - (self.stream.slots - first)

    def transform_gaps(self):
        """Idle input cycles between consecutive transforms, beyond the planned gaps."""
        stream = self.stream
        gaps = []
        for number in range(1, len(stream.xforms)):
            start = self.taken_cycle[stream.first_slot[number]]
            end = self.taken_cycle[stream.last_slot[number - 1]]
            gaps.append(int(start - end - 1 - stream.xforms[number].gap))
        return gaps

    def delta(self, name):
        return self.end_counters[name] - self.start_counters[name]

    def check(self, ecc_single=0, ecc_double=None, check_saturate=True):
        """Compare every output sample and tag field to the model."""
        expected = self.expected
        seen = decode(self.words, SINK_FIELDS)
        errors = list(self.errors)
        if len(self.words) != expected.count:
            errors.append(f"received {len(self.words)} outputs, expected {expected.count}")
        count = min(len(self.words), expected.count)
        mismatches = 0
        for position in range(count):
            for name in ["i", "q"] + TAG_FIELDS:
                if name in ("i", "q") and not expected.check_data[position]:
                    continue
                if seen[name][position] != expected.fields[name][position]:
                    mismatches += 1
                    if mismatches <= 12:
                        number = int(expected.owner[position])
                        xform = self.stream.xforms[number]
                        errors.append(
                            f"output {position} (transform {number}, N={xform.size}, "
                            f"schedule {xform.schedule}, bin {expected.fields['bin'][position]}): "
                            f"{name} expected {expected.fields[name][position]} seen {seen[name][position]}"
                        )
        if mismatches:
            errors.append(f"{mismatches} field mismatches in {count} outputs")

        # compare the status counters
        if check_saturate and self.delta("saturate_count") != expected.saturate_count:
            errors.append(
                f"saturate pulses {self.delta('saturate_count')}, expected {expected.saturate_count}"
            )
        if self.delta("ecc_single_count") != ecc_single:
            errors.append(f"ecc_single pulses {self.delta('ecc_single_count')}, expected {ecc_single}")
        doubles = int(expected.fields["ecc_error"].sum()) if ecc_double is None else ecc_double
        if self.delta("ecc_double_count") != doubles:
            errors.append(f"ecc_double pulses {self.delta('ecc_double_count')}, expected {doubles}")

        self.log.info(
            "%s: checked %d outputs x %d fields, %d saturate pulses, %d errors",
            self.label,
            count,
            2 + len(TAG_FIELDS),
            self.delta("saturate_count"),
            len(errors),
        )
        for line in errors[:20]:
            self.log.error("%s: %s", self.label, line)
        assert count > 0, "no output checked"
        assert not errors, f"{self.label}: {len(errors)} errors, first: {errors[0]}"

    def fft_outputs(self):
        """Group the recorded FFT output by transform, in stream order."""
        seen = decode(self.fft_words, FFT_FIELDS)
        groups = []
        position = 0
        for xform in self.stream.xforms:
            end = position + xform.size
            groups.append({name: column[position:end] for name, column in seen.items()})
            position = end
        return groups, len(self.fft_words)

    def check_fft(self):
        """Compare the FFT output, before the reorder, to the model."""
        groups, total = self.fft_outputs()
        errors = []
        if total != self.stream.samples:
            errors.append(f"FFT delivered {total} samples, expected {self.stream.samples}")
        for number, (xform, group) in enumerate(zip(self.stream.xforms, groups)):
            model_re, model_im, model_overflow = model_fft.transform(xform.re, xform.im, xform.schedule)
            if len(group["re"]) != xform.size:
                break
            bad = np.flatnonzero((group["re"] != model_re) | (group["im"] != model_im))
            if bad.size:
                m = int(bad[0])
                errors.append(
                    f"FFT transform {number} N={xform.size} schedule {xform.schedule}: {bad.size} "
                    f"samples differ, first at stream position {m}: expected "
                    f"({model_re[m]}, {model_im[m]}) seen ({group['re'][m]}, {group['im'][m]})"
                )
            if bool(group["overflow"].any()) != bool(model_overflow.any()):
                errors.append(
                    f"FFT transform {number}: overflow {bool(group['overflow'].any())}, "
                    f"expected {bool(model_overflow.any())}"
                )
            if group["first"][0] != 1 or group["last"][-1] != 1 or group["first"][1:].any() or group["last"][:-1].any():
                errors.append(f"FFT transform {number}: first and last flags misplaced")
            if (group["size"] != xform.n).any():
                errors.append(f"FFT transform {number}: size code differs")
            shift = model_fft.fft_shift_total(xform.n, xform.schedule)
            if group["fft_shift"][0] != shift:
                errors.append(f"FFT transform {number}: fft_shift {group['fft_shift'][0]}, expected {shift}")
        for line in errors[:20]:
            self.log.error("%s: %s", self.label, line)
        assert total > 0, "no FFT output checked"
        assert not errors, f"{self.label}: {len(errors)} FFT errors, first: {errors[0]}"
        self.log.info("%s: FFT output of %d transforms matches the model", self.label, len(groups))


async def run_stream(env, xforms, ready=None, watch_fft=False, label="run", **check_args):
    """Run a stream to completion and check it."""
    run = Run(env, xforms, ready=ready, watch_fft=watch_fft, label=label)
    run.start()
    await run.wait()
    run.check(**check_args)
    return run


def random_ready(rng, cycles, probability):
    return (rng.random(cycles) < probability).astype(np.int64)


def stalled_ready(cycles, stall_start, stall_cycles):
    """Return a consumer that is ready in every cycle but for one long stall."""
    ready = np.ones(cycles, dtype=np.int64)
    ready[stall_start : stall_start + stall_cycles] = 0
    return ready


async def run_held(env, xforms, ready, label, holder, watch_fft=False):
    """Run and check a stream, and fail unless the consumer held the FFT after the first sample."""
    run = await run_stream(env, xforms, ready=ready, watch_fft=watch_fft, label=label)
    if watch_fft:
        run.check_fft()
    env.log.info("%s: ro_fft_advance low for %d cycles while input was pending", label,
                 run.advance_low_while_driving_after_start)
    assert run.advance_low_while_driving_after_start > 0, f"the {holder} never held the FFT"
    return run


async def start_build(dut, log_max_size, ring_log_max_size, ring_entries):
    """Reset, and check that the simulator holds the build of the test."""
    env = FftEnv(dut)
    await env.reset()
    assert env.log_max_size == log_max_size, f"build of {1 << env.log_max_size} points"
    assert env.ring_log_max_size == ring_log_max_size, f"reorder of {1 << env.ring_log_max_size} points"
    assert env.ring_entries == ring_entries, f"build with {env.ring_entries} ring entries"
    return env


async def run_windows(env, rng, draw, label, watch_fft=False):
    """Run a window stream with the consumer always ready, then after a reset one with it ready half the cycles."""
    run = await run_stream(env, draw(rng), watch_fft=watch_fft, label=f"{label}, ready")
    if watch_fft:
        run.check_fft()
    await env.reset()
    ready = random_ready(rng, 100_000, 0.5)
    await run_stream(env, draw(rng), ready=ready, label=f"{label}, backpressure")


def natural_order(values, n):
    """Reorder a stream-order array into natural bin order."""
    result = np.empty_like(values)
    result[model_fft.bitrev(np.arange(1 << n, dtype=np.int64), n)] = values
    return result
