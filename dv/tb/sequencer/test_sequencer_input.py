"""Pipeline input engine: angle streams, post-processing transforms back to back, range priority"""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from unit_bench import start_in_reset

CLOCK_NS = 10
JOB_RANGE, JOB_DOPPLER, JOB_AZIMUTH, JOB_ELEVATION = 0, 1, 2, 3
JOB_NAMES = {JOB_RANGE: "range", JOB_DOPPLER: "Doppler", JOB_AZIMUTH: "azimuth", JOB_ELEVATION: "elevation"}
SCHEDULE_BITS = 14
FFT_WIDTH = 24

# Chirp-buffer read port model: data follows an accepted request after this many cycles
READ_LATENCY = 6

# Sizes (log2) and schedules of the three frame slots
FRAMES = [
    {"loops": 4, "azimuth": 3, "elevation": 5},
    {"loops": 5, "azimuth": 6, "elevation": 3},
    {"loops": 3, "azimuth": 4, "elevation": 4},
]


def log(dut, message):
    dut._log.info(message)


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Transform:
    """One transform as a source offers it, with what the pipeline must see."""

    source: str
    job: int
    frame: int
    index: int
    size: int
    schedule: int
    samples: list
    ready_cycle: int = 0
    slot: int = 0
    dropped: bool = False
    seen: list = field(default_factory=list)


class Bench:
    """Drives the engine one cycle at a time and keeps what it takes."""

    def __init__(self, dut, rng, aborted=0, advance_rate=1.0):
        self.dut = dut
        self.rng = rng
        self.aborted = aborted
        self.advance_rate = advance_rate
        self.schedules = [{job: rng.getrandbits(SCHEDULE_BITS) for job in (JOB_DOPPLER, JOB_AZIMUTH,
                                                                          JOB_ELEVATION)}
                          for _ in FRAMES]
        self.cycle = 0
        self.range_jobs = deque()
        self.range_held = deque()
        self.reads = deque()
        self.streams = {"dr": deque(), "ang": deque()}
        self.position = {"dr": 0, "ang": 0}
        self.taken = []
        self.starts = []
        self.issues = []
        self.discards = []
        self.takes = []
        self.requests = []
        self.errors = []
        self.next_id = 0

    # Transform builders
    def post_size(self, job, frame):
        key = {JOB_DOPPLER: "loops", JOB_AZIMUTH: "azimuth", JOB_ELEVATION: "elevation"}[job]
        return FRAMES[frame][key]

    def samples(self, count):
        return [self.rng.getrandbits(32) for _ in range(count)]

    def add_post(self, source, job, frame, ready_cycle=0):
        size = self.post_size(job, frame)
        transform = Transform(source, job, frame, self.next_id & 0xFFF, size, self.schedules[frame][job],
                              self.samples(1 << size), ready_cycle)
        transform.dropped = source == "dr" and bool(self.aborted >> frame & 1)
        self.next_id += 1
        self.streams[source].append(transform)
        return transform

    def add_range(self, frame, size, ready_cycle=0):
        transform = Transform("range", JOB_RANGE, frame, self.next_id & 0xFFF, size,
                              self.rng.getrandbits(SCHEDULE_BITS), self.samples(1 << size), ready_cycle,
                              slot=self.next_id & 0x7FF)
        transform.dropped = bool(self.aborted >> frame & 1)
        self.next_id += 1
        self.range_jobs.append(transform)
        return transform

    # Reset and static inputs
    async def start(self):
        dut = self.dut
        dut.frames_input_aborted.value = self.aborted
        loops = azimuth = elevation = doppler_schedule = azimuth_schedule = elevation_schedule = 0
        for slot, frame in enumerate(FRAMES):
            loops |= frame["loops"] << (4 * slot)
            azimuth |= frame["azimuth"] << (4 * slot)
            elevation |= frame["elevation"] << (4 * slot)
            doppler_schedule |= self.schedules[slot][JOB_DOPPLER] << (SCHEDULE_BITS * slot)
            azimuth_schedule |= self.schedules[slot][JOB_AZIMUTH] << (SCHEDULE_BITS * slot)
            elevation_schedule |= self.schedules[slot][JOB_ELEVATION] << (SCHEDULE_BITS * slot)
        dut.frame_log_loops.value = loops
        dut.frame_azimuth_size.value = azimuth
        dut.frame_elevation_size.value = elevation
        dut.frame_doppler_schedule.value = doppler_schedule
        dut.frame_azimuth_schedule.value = azimuth_schedule
        dut.frame_elevation_schedule.value = elevation_schedule
        await start_in_reset(dut, CLOCK_NS, 3, (
            "jobs_input_valid", "dr_seq_valid", "ang_seq_valid", "ing_seq_read_ready", "ing_seq_data_valid",
            "ro_fft_advance", "jobs_input_frame", "jobs_input_index", "jobs_input_size", "jobs_input_schedule",
            "jobs_input_half", "jobs_input_slot", "dr_seq_data", "dr_seq_first", "dr_seq_last", "dr_seq_job",
            "dr_seq_frame", "dr_seq_index", "ang_seq_data", "ang_seq_first", "ang_seq_last", "ang_seq_job",
            "ang_seq_frame", "ang_seq_index", "ing_seq_data", "ing_seq_data_last"))

    # One cycle: drive, settle, sample
    def drive(self):
        dut = self.dut
        job = self.range_jobs[0] if self.range_jobs and self.range_jobs[0].ready_cycle <= self.cycle else None
        dut.jobs_input_valid.value = job is not None
        if job:
            dut.jobs_input_frame.value = job.frame
            dut.jobs_input_index.value = job.index
            dut.jobs_input_size.value = job.size
            dut.jobs_input_schedule.value = job.schedule
            dut.jobs_input_half.value = 0
            dut.jobs_input_slot.value = job.slot

        for source in ("dr", "ang"):
            queue = self.streams[source]
            head = queue[0] if queue and queue[0].ready_cycle <= self.cycle else None
            getattr(dut, f"{source}_seq_valid").value = head is not None
            if head:
                position = self.position[source]
                getattr(dut, f"{source}_seq_data").value = head.samples[position]
                getattr(dut, f"{source}_seq_first").value = position == 0
                getattr(dut, f"{source}_seq_last").value = position == len(head.samples) - 1
                getattr(dut, f"{source}_seq_job").value = head.job
                getattr(dut, f"{source}_seq_frame").value = head.frame
                getattr(dut, f"{source}_seq_index").value = head.index

        # Chirp-buffer port, one request ahead of the one streaming
        dut.ing_seq_read_ready.value = len(self.reads) < 2
        read = self.reads[0] if self.reads else None
        streaming = read is not None and self.cycle >= read["cycle"]
        dut.ing_seq_data_valid.value = streaming
        if streaming:
            samples = read["transform"].samples
            dut.ing_seq_data.value = samples[read["position"]]
            dut.ing_seq_data_last.value = read["position"] == len(samples) - 1

        dut.ro_fft_advance.value = self.rng.random() < self.advance_rate

    def sample(self):
        dut = self.dut
        if int(dut.jobs_input_valid.value) and int(dut.input_jobs_ready.value):
            self.takes.append((self.cycle, self.range_jobs[0].slot))
            self.range_held.append(self.range_jobs.popleft())

        if int(dut.seq_ing_read_valid.value) and int(dut.ing_seq_read_ready.value):
            slot = int(dut.seq_ing_read_slot.value)
            self.requests.append((self.cycle, slot))
            matches = [job for job in self.range_held if job.slot == slot]
            if not matches:
                self.errors.append(f"cycle {self.cycle}: read of slot {slot} that no held job names")
            else:
                self.reads.append({"transform": matches[0], "cycle": self.cycle + READ_LATENCY, "position": 0})
                self.range_held.remove(matches[0])

        if int(dut.ing_seq_data_valid.value) and int(dut.seq_ing_data_ready.value):
            read = self.reads[0]
            read["position"] += 1
            if read["position"] == len(read["transform"].samples):
                self.reads.popleft()

        for source in ("dr", "ang"):
            if int(getattr(dut, f"{source}_seq_valid").value) and int(getattr(dut, f"{source}_seq_ready").value):
                head = self.streams[source][0]
                if self.position[source] == 0:
                    self.starts.append((self.cycle, head))
                    if int(dut.jobs_input_valid.value) or not int(dut.input_jobs_ready.value):
                        self.errors.append(f"cycle {self.cycle}: {JOB_NAMES[head.job]} transform started while "
                                           "a range job was held or offered")
                self.position[source] += 1
                if self.position[source] == len(head.samples):
                    self.position[source] = 0
                    self.streams[source].popleft()

        if int(dut.ro_fft_advance.value) and int(dut.fft_valid.value):
            self.taken.append({
                "cycle": self.cycle,
                "first": int(dut.fft_first.value),
                "last": int(dut.fft_last.value),
                "size": int(dut.fft_size.value),
                "schedule": int(dut.fft_schedule.value),
                "job": int(dut.fft_job.value),
                "frame": int(dut.fft_frame.value),
                "index": int(dut.fft_index.value),
                "re": int(dut.fft_re.value),
                "im": int(dut.fft_im.value),
            })
        if int(dut.input_frames_issue.value):
            self.issues.append(int(dut.input_frames_issue_frame.value))
        if int(dut.input_frames_discard.value):
            self.discards.append(int(dut.input_frames_discard_frame.value))

    def busy(self):
        return bool(self.range_jobs or self.range_held or self.reads or self.streams["dr"] or self.streams["ang"])

    async def run(self, limit):
        """Step until every source is empty and the pipeline input has drained."""
        drain = 0
        while drain < 8:
            if self.cycle >= limit:
                self.errors.append(f"watchdog: sources not empty after {limit} cycles")
                return
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            drain = 0 if self.busy() else drain + 1

    # Compare with what each source offered
    def check(self, transforms):
        expected = [transform for transform in transforms if not transform.dropped]
        groups = []
        current = []
        for sample in self.taken:
            if sample["first"] and current:
                self.errors.append(f"cycle {sample['cycle']}: first sample inside a transform")
                groups.append(current)
                current = []
            current.append(sample)
            if sample["last"]:
                groups.append(current)
                current = []
        if current:
            self.errors.append("pipeline input ended inside a transform")

        by_key = {(transform.job, transform.frame, transform.index): transform for transform in expected}
        seen_keys = []
        for group in groups:
            head = group[0]
            key = (head["job"], head["frame"], head["index"])
            transform = by_key.get(key)
            if transform is None:
                self.errors.append(f"cycle {head['cycle']}: unexpected {JOB_NAMES[head['job']]} transform "
                                   f"frame {head['frame']} index {head['index']}")
                continue
            seen_keys.append(key)
            name = f"{JOB_NAMES[transform.job]} transform frame {transform.frame} index {transform.index}"
            if len(group) != len(transform.samples):
                self.errors.append(f"{name}: {len(group)} samples, expected {len(transform.samples)}")
            for position, (sample, word) in enumerate(zip(group, transform.samples)):
                want_re = sign_extend(word, 16)
                want_im = sign_extend(word >> 16, 16)
                got_re = sign_extend(sample["re"], FFT_WIDTH)
                got_im = sign_extend(sample["im"], FFT_WIDTH)
                if (got_re, got_im) != (want_re, want_im):
                    self.errors.append(f"{name}: sample {position} is {got_re},{got_im}, expected "
                                       f"{want_re},{want_im}")
                    break
                if sample["size"] != transform.size or sample["schedule"] != transform.schedule:
                    self.errors.append(f"{name}: sample {position} has size {sample['size']} schedule "
                                       f"{sample['schedule']:#x}, expected {transform.size} "
                                       f"{transform.schedule:#x}")
                    break
                if sample["first"] != (position == 0):
                    self.errors.append(f"{name}: first flag wrong at sample {position}")
                    break

        # Every kept transform arrives once, each source in its own order
        missing = [key for key in by_key if key not in seen_keys]
        if missing:
            self.errors.append(f"{len(missing)} transforms never reached the pipeline, first {missing[0]}")
        if len(seen_keys) != len(set(seen_keys)):
            self.errors.append("a transform reached the pipeline twice")
        for source in ("range", "dr", "ang"):
            order = [(t.job, t.frame, t.index) for t in expected if t.source == source]
            got = [key for key in seen_keys if by_key[key].source == source]
            if got != order:
                self.errors.append(f"{source} transforms out of order")

        # Post-processing transforms are counted, dropped ones reported as drained
        post = [transform for transform in transforms if transform.source != "range"]
        if sorted(self.issues) != sorted(transform.frame for transform in post):
            self.errors.append(f"{len(self.issues)} issue pulses, expected {len(post)}")
        dropped = sorted(transform.frame for transform in transforms if transform.dropped)
        if sorted(self.discards) != dropped:
            self.errors.append(f"discard pulses for frames {sorted(self.discards)}, expected {dropped}")


def report(dut, bench, name):
    for error in bench.errors[:20]:
        dut._log.error(error)
    assert not bench.errors, f"{name}: {len(bench.errors)} errors"
    log(dut, f"{name}: passed")


def idle_between(bench, kinds):
    """Advancing cycles between the last sample of one transform and the first of the next."""
    gaps = []
    previous_last = None
    for sample in bench.taken:
        if sample["first"] and previous_last is not None and sample["job"] in kinds:
            gaps.append(sample["cycle"] - previous_last - 1)
        if sample["last"]:
            previous_last = sample["cycle"]
    return gaps


@cocotb.test()
async def test_angle_sizes(dut):
    """Doppler, azimuth and elevation transforms of three frames take their own sizes and schedules."""
    rng = random.Random(3)
    bench = Bench(dut, rng, advance_rate=0.85)
    await bench.start()
    transforms = []
    for step in range(60):
        frame = rng.randrange(len(FRAMES))
        if step < 30:
            transforms.append(bench.add_post("dr", JOB_DOPPLER, frame, ready_cycle=rng.randrange(0, 400)))
        else:
            job = rng.choice([JOB_AZIMUTH, JOB_ELEVATION])
            transforms.append(bench.add_post("ang", job, frame, ready_cycle=rng.randrange(600, 1200)))
    log(dut, f"{len(transforms)} transforms, advance rate {bench.advance_rate}")
    await bench.run(limit=20_000)
    bench.check(transforms)
    log(dut, f"{len(bench.taken)} samples entered the pipeline in {bench.cycle} cycles")
    report(dut, bench, "angle sizes")


@cocotb.test()
async def test_back_to_back(dut):
    """Post-processing transforms offered back to back enter without an idle cycle."""
    rng = random.Random(5)
    bench = Bench(dut, rng, advance_rate=1.0)
    await bench.start()
    transforms = [bench.add_post("dr", JOB_DOPPLER, index % 3) for index in range(24)]
    transforms += [bench.add_post("ang", rng.choice([JOB_AZIMUTH, JOB_ELEVATION]), index % 3, ready_cycle=0)
                   for index in range(24)]
    await bench.run(limit=10_000)
    bench.check(transforms)
    gaps = idle_between(bench, {JOB_DOPPLER, JOB_AZIMUTH, JOB_ELEVATION})
    samples = sum(len(transform.samples) for transform in transforms)
    span = bench.taken[-1]["cycle"] - bench.taken[0]["cycle"] + 1 if bench.taken else 0
    log(dut, f"{samples} samples of {len(transforms)} transforms in {span} cycles, "
             f"{sum(gaps)} idle cycles between transforms")
    if any(gaps):
        bench.errors.append(f"idle cycles between post-processing transforms: {sum(gaps)} in {len(gaps)} gaps")
    if span != samples:
        bench.errors.append(f"{samples} samples took {span} cycles")
    report(dut, bench, "back to back")


@cocotb.test()
async def test_range_priority(dut):
    """Range jobs go first, Doppler transforms of an aborted frame are dropped, angle ones are kept."""
    rng = random.Random(9)
    bench = Bench(dut, rng, aborted=0b010, advance_rate=0.9)
    await bench.start()
    transforms = []
    for step in range(40):
        frame = rng.randrange(len(FRAMES))
        transforms.append(bench.add_post("dr", JOB_DOPPLER, frame, ready_cycle=rng.randrange(0, 3000)))
        transforms.append(bench.add_post("ang", rng.choice([JOB_AZIMUTH, JOB_ELEVATION]), frame,
                                         ready_cycle=rng.randrange(3000, 6000)))
    for step in range(30):
        transforms.append(bench.add_range(rng.randrange(len(FRAMES)), rng.choice([3, 5, 7]),
                                          ready_cycle=rng.randrange(0, 6000)))
    for source in ("dr", "ang"):
        bench.streams[source] = deque(sorted(bench.streams[source], key=lambda transform: transform.ready_cycle))
    bench.range_jobs = deque(sorted(bench.range_jobs, key=lambda transform: transform.ready_cycle))
    transforms = list(bench.range_jobs) + list(bench.streams["dr"]) + list(bench.streams["ang"])
    dropped = sum(transform.dropped for transform in transforms)
    log(dut, f"{len(transforms)} transforms, {dropped} of them in aborted frame 1 and dropped")
    await bench.run(limit=40_000)
    bench.check(transforms)
    log(dut, f"{len(bench.taken)} samples in {bench.cycle} cycles, {len(bench.starts)} post-processing starts, "
             f"{len(bench.discards)} drained")
    report(dut, bench, "range priority")


@cocotb.test()
async def test_read_on_take(dut):
    """An engine with a free read port requests the slot in the cycle it takes a range job."""
    rng = random.Random(11)
    bench = Bench(dut, rng, advance_rate=1.0)
    await bench.start()
    transforms = []
    for step in range(16):
        transforms.append(bench.add_range(rng.randrange(len(FRAMES)), rng.choice([3, 4, 5]),
                                          ready_cycle=200 * step + rng.randrange(0, 50)))
    log(dut, f"{len(transforms)} range jobs, each offered to an idle engine")
    await bench.run(limit=10_000)
    bench.check(transforms)
    late = [(take, request) for take, request in zip(bench.takes, bench.requests) if take != request]
    log(dut, f"{len(bench.takes)} jobs taken, {len(bench.requests)} reads requested, {len(late)} not in the "
             "cycle of the take")
    if len(bench.takes) != len(transforms) or len(bench.requests) != len(transforms):
        bench.errors.append(f"{len(bench.takes)} takes and {len(bench.requests)} requests for "
                            f"{len(transforms)} jobs")
    for take, request in late[:5]:
        bench.errors.append(f"job of slot {take[1]} taken in cycle {take[0]}, its read requested in cycle "
                            f"{request[0]} for slot {request[1]}")
    report(dut, bench, "read on take")
