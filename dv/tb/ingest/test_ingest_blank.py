"""Ingest unit tests: blanking, drop causes, and both chirp-buffer read ports at small sizes."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from unit_bench import start_in_reset

NUM_LANES = 16

# Lanes of the build, which ignores the lane-mask bits above them
BUILD_LANES = int(os.environ.get("INGEST_NUM_LANES", NUM_LANES))
NUM_SLOTS = 3
CLOCK_NS = 10
WINDOW_ONE = 1 << 17
WINDOW_STEP = 61
MIN_SPACING = 8
LOOKAHEAD = 3

# Ramp shift by distance to the nearest burst sample
RAMP_SHIFT = {1: 3, 2: 2, 3: 1}

# Drop causes, bit positions of DROP_CAUSE
CAUSE_SHORT = 1
CAUSE_TX_SLOT = 2
CAUSE_SPACING = 3
CAUSE_MISSING = 4


# ---------------------------------------------------------------------------
# Reference chain


def rhe(value, shift):
    if shift == 0:
        return value
    quotient, remainder = divmod(value, 1 << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def sat16(value):
    return max(-32768, min(32767, value))


def blank_lane(d_i, d_q, enable, threshold):
    """Blank one lane of one chirp, return the values and the changed flags."""
    count = len(d_i)
    bursts = [n for n in range(count) if enable and max(abs(d_i[n]), abs(d_q[n])) > threshold]
    out_i = []
    out_q = []
    changed = []
    for n in range(count):
        distance = min([abs(n - m) for m in bursts] + [LOOKAHEAD + 1])
        if distance == 0:
            b_i, b_q = 0, 0
        elif distance in RAMP_SHIFT:
            b_i = rhe(d_i[n], RAMP_SHIFT[distance])
            b_q = rhe(d_q[n], RAMP_SHIFT[distance])
        else:
            b_i, b_q = d_i[n], d_q[n]
        out_i.append(b_i)
        out_q.append(b_q)
        changed.append(b_i != d_i[n] or b_q != d_q[n])
    return out_i, out_q, changed


def window_coef(profile, n, size):
    if not profile["window_enable"]:
        return WINDOW_ONE
    return WINDOW_ONE - WINDOW_STEP * min(n, size - 1 - n)


class Chain:
    """DC removal, blanking and window of every lane, with the lane means."""

    def __init__(self):
        self.mean = [[0, 0] for _ in range(NUM_LANES)]

    def chirp(self, profile, chirp):
        """Return the stored lane outputs and the blanked count of one chirp."""
        size = 1 << profile["log_size"]
        taken = chirp.get("cut", size)
        lanes = [lane for lane in range(BUILD_LANES) if profile["lane_mask"] >> lane & 1]
        outputs = {}
        blanked = 0
        for rank, lane in enumerate(lanes):
            mean = self.mean[lane] if profile["dc_enable"] else [0, 0]
            d_i = [chirp["i"][n][lane] - mean[0] for n in range(taken)]
            d_q = [chirp["q"][n][lane] - mean[1] for n in range(taken)]
            b_i, b_q, changed = blank_lane(d_i, d_q, profile["blank_enable"], profile["threshold"])

            # Count the blanked samples of a stored chirp only
            if taken == size:
                blanked += sum(changed)
            outputs[rank] = [
                (
                    sat16(rhe(b_i[n] * window_coef(profile, n, size), 17)),
                    sat16(rhe(b_q[n] * window_coef(profile, n, size), 17)),
                )
                for n in range(taken)
            ]

        # Every chirp that reaches its Nth valid updates the means
        if taken == size:
            for lane in range(NUM_LANES):
                for part, key in enumerate(("i", "q")):
                    total = sum(chirp[key][n][lane] for n in range(size))
                    self.mean[lane][part] = rhe(total, profile["log_size"])
        return outputs, blanked


# ---------------------------------------------------------------------------
# Stimulus


def noise_chirp(rng, size, amplitude, offset):
    return {
        "i": [[rng.randint(-amplitude, amplitude) + offset for _ in range(NUM_LANES)] for _ in range(size)],
        "q": [[rng.randint(-amplitude, amplitude) - offset for _ in range(NUM_LANES)] for _ in range(size)],
    }


def chirp_causes(profile, chirp, tx, loop_slots):
    """Return the DROP_CAUSE bits of a chirp of a taken frame with a free half.

    loop_slots holds the TX slots below T of the earlier chirps of its loop.
    """
    size = 1 << profile["log_size"]
    taken = chirp.get("cut", size)
    causes = 0
    if taken < size:
        causes |= 1 << CAUSE_SHORT
    if tx >= profile["tx_slots"] or tx in loop_slots:
        causes |= 1 << CAUSE_TX_SLOT
    if any(gap < MIN_SPACING for n, gap in chirp.get("gaps", {}).items() if 0 < n < taken):
        causes |= 1 << CAUSE_SPACING
    return causes


def put(chirp, lane, n, value_i, value_q):
    chirp["i"][n][lane] = value_i
    chirp["q"][n][lane] = value_q


def burst_value(rng):
    return rng.choice((-1, 1)) * rng.randint(12000, 32767)


def burst_chirp(rng, size, threshold):
    """Quiet lanes with bursts at the edges, close together and at the threshold."""
    chirp = noise_chirp(rng, size, 1500, 200)
    put(chirp, 0, 0, burst_value(rng), 0)
    put(chirp, 1, size - 1, 0, burst_value(rng))
    for n in (size // 2 - 1, size // 2, size // 2 + 1):
        put(chirp, 2, n, burst_value(rng), burst_value(rng))
    put(chirp, 3, 8, burst_value(rng), 10)
    put(chirp, 3, 12, -10, burst_value(rng))
    put(chirp, 4, 5, burst_value(rng), 0)
    put(chirp, 4, 12, burst_value(rng), 0)
    put(chirp, 5, 1, 0, burst_value(rng))
    put(chirp, 5, size - 2, burst_value(rng), 0)
    put(chirp, 6, 4, threshold + 200, 0)
    put(chirp, 6, 9, 0, -threshold + 150)
    put(chirp, 7, 6, 32767, -32768)
    put(chirp, 7, 7, -32768, 32767)
    for lane in range(8, NUM_LANES):
        for n in range(size):
            if rng.random() < 0.06:
                put(chirp, lane, n, burst_value(rng), burst_value(rng))
    return chirp


# ---------------------------------------------------------------------------
# Testbench


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.chain = Chain()
        self.frame_count = 0
        self.jobs = deque()
        self.samples = [[], []]
        self.refused = [0, 0]
        self.backpressure = None
        self.expected = {}
        self.expected_blanked = [0] * NUM_SLOTS
        self.seen_blanked = [0] * NUM_SLOTS
        self.expected_jobs = [0] * NUM_SLOTS
        self.seen_jobs = [0] * NUM_SLOTS
        self.expected_drops = 0
        self.events = []
        self.expected_events = []
        self.stored = 0
        self.dropped = 0
        self.checked = 0
        self.cycle = 0
        self.last_valid_cycle = 0
        self.last_write_cycle = 0

    async def start(self, ports=1, backpressure=None):
        dut = self.dut
        dut.job_ready.value = 1
        dut.data_ready.value = 1
        dut.data1_ready.value = 1
        self.backpressure = backpressure
        await start_in_reset(dut, CLOCK_NS, 4, (
            "fe_valid", "fe_i", "fe_q", "fe_frame_start", "fe_chirp_start", "fe_tx_slot", "end_frame", "read_valid",
            "read_half", "read_slot", "read1_valid", "read1_half", "read1_slot"))
        built = int(dut.lane_count.value)
        assert built == BUILD_LANES, f"build of {built} lanes, the test expects {BUILD_LANES}"
        cocotb.start_soon(self.monitor())
        for port in range(ports):
            cocotb.start_soon(self.reader(port))
        if backpressure is not None:
            cocotb.start_soon(self.stall())

    def set_profile(self, profile):
        dut = self.dut
        dut.lane_mask.value = profile["lane_mask"]
        dut.range_size.value = profile["log_size"]
        dut.tx_slots.value = profile["tx_slots"]
        dut.ddm_enable.value = int(profile.get("ddm", False))
        dut.log_loops.value = profile["log_loops"]
        dut.group_chirps.value = profile["group"]
        dut.dc_enable.value = int(profile["dc_enable"])
        dut.window_enable.value = int(profile["window_enable"])
        dut.blank_enable.value = int(profile["blank_enable"])
        dut.blank_threshold.value = profile["threshold"]

    async def watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"watchdog: test still running after {cycles} cycles")

    async def monitor(self):
        """Collect jobs, read data and blanking counts once per cycle."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.fe_valid.value):
                self.last_valid_cycle = self.cycle
            if int(dut.u_ingest.lanes_buffer_write.value):
                self.last_write_cycle = self.cycle
            blanked = int(dut.blanked.value)
            assert int(dut.event_blanked.value) == blanked, "host event and sequencer counts differ"
            self.seen_blanked[int(dut.blanked_frame.value)] += blanked
            self.stored += int(dut.event_stored.value)
            self.dropped += int(dut.event_dropped.value)
            event = (int(dut.event_dropped.value), int(dut.event_cause.value), int(dut.event_missing.value))
            if any(event):
                self.events.append(event)
            if int(dut.job_valid.value):
                frame = int(dut.job_frame.value)
                self.jobs.append(
                    (
                        int(dut.job_half.value),
                        int(dut.job_slot.value),
                        (frame, int(dut.job_loop.value), int(dut.job_tx.value), int(dut.job_rank.value)),
                    )
                )

                # Every blanked count of a frame comes before its last range job
                self.seen_jobs[frame] += 1
                if self.seen_jobs[frame] == self.expected_jobs[frame]:
                    assert self.seen_blanked[frame] == self.expected_blanked[frame], (
                        f"frame slot {frame}: {self.seen_blanked[frame]} blanked samples by its last job, "
                        f"expected {self.expected_blanked[frame]}"
                    )
            for port, prefix in enumerate(("data", "data1")):
                valid = int(getattr(dut, f"{prefix}_valid").value)
                if valid and int(getattr(dut, f"{prefix}_ready").value):
                    value_i = getattr(dut, f"{prefix}_i").value.to_signed()
                    value_q = getattr(dut, f"{prefix}_q").value.to_signed()
                    last = int(getattr(dut, f"{prefix}_last").value)
                    self.samples[port].append((value_i, value_q, last))
            refused = int(dut.buffer_refused.value)
            for port in range(2):
                self.refused[port] += refused >> port & 1

    async def stall(self):
        """Hold the consumers of both read ports at random."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.data_ready.value = int(self.backpressure.random() < 0.75)
            dut.data1_ready.value = int(self.backpressure.random() < 0.75)

    async def reader(self, port=0):
        """Read every offered range transform and compare it with the chain."""
        dut = self.dut
        prefix = "read" if port == 0 else "read1"
        while True:
            await RisingEdge(dut.clk)
            if not self.jobs:
                continue
            half, slot, key = self.jobs.popleft()
            getattr(dut, f"{prefix}_valid").value = 1
            getattr(dut, f"{prefix}_half").value = half
            getattr(dut, f"{prefix}_slot").value = slot
            while True:
                await ReadOnly()
                accepted = int(getattr(dut, f"{prefix}_ready").value)
                await RisingEdge(dut.clk)
                if accepted:
                    break
            getattr(dut, f"{prefix}_valid").value = 0
            while not (self.samples[port] and self.samples[port][-1][2]):
                await RisingEdge(dut.clk)
            got = [(value_i, value_q) for value_i, value_q, _ in self.samples[port]]
            self.samples[port] = []
            assert key in self.expected, f"job {key} was not expected"
            want = self.expected.pop(key)
            assert len(got) == len(want), f"job {key}: {len(got)} samples, expected {len(want)}"
            for n, (sample, reference) in enumerate(zip(got, want)):
                assert sample == reference, f"job {key} sample {n}: {sample}, expected {reference}"
            self.checked += 1

    async def frame(self, profile, chirps, spacing, rng=None, wait=True, end_frame=False):
        """Drive one frame and queue what its range transforms and drop events must hold.

        A chirp may carry "cut" (valids before the next chirp-start or the
        frame's end), "tx" (its TX slot input) and "gaps" (cycles from valid
        n - 1 to valid n, by n). A frame of fewer than T x L chirps must end
        with END_FRAME or the next frame-start. A profile with "ddm" set is a
        DDM frame, whose descriptor has one TX slot.
        """
        dut = self.dut
        size = 1 << profile["log_size"]

        # The wrapper moves to the next frame slot on every frame-start
        slot = (self.frame_count + 1) % NUM_SLOTS
        self.frame_count += 1
        self.set_profile(profile)
        dut.fe_frame_start.value = 1
        await RisingEdge(dut.clk)
        dut.fe_frame_start.value = 0
        await ClockCycles(dut.clk, 2 * MIN_SPACING)

        # A DDM frame takes every chirp as TX slot 0, whatever its slot input
        loop_slots = set()
        for position, chirp in enumerate(chirps):
            tx = 0 if profile.get("ddm") else chirp.get("tx", position % profile["tx_slots"])
            loop = position // profile["tx_slots"]
            if position % profile["tx_slots"] == 0:
                loop_slots = set()
            outputs, blanked = self.chain.chirp(profile, chirp)
            causes = chirp_causes(profile, chirp, tx, loop_slots)
            if tx < profile["tx_slots"]:
                loop_slots.add(tx)
            if causes:
                self.expected_drops += 1
                self.expected_events.append((1, causes, 0))
            else:
                self.expected_blanked[slot] += blanked
                self.expected_jobs[slot] += len(outputs)
                for rank, values in outputs.items():
                    self.expected[(slot, loop, tx, rank)] = values

        # A chirp still open when the frame is cut reports the missing positions with its own causes
        missing = (profile["tx_slots"] << profile["log_loops"]) - len(chirps)
        if missing and "cut" in chirps[-1]:
            _, causes, _ = self.expected_events.pop()
            self.expected_events.append((1, causes | 1 << CAUSE_MISSING, missing))
        elif missing:
            self.expected_events.append((0, 1 << CAUSE_MISSING, missing))

        for position, chirp in enumerate(chirps):
            dut.fe_chirp_start.value = 1
            dut.fe_tx_slot.value = chirp.get("tx", position % profile["tx_slots"])
            gaps = chirp.get("gaps", {})
            for n in range(chirp.get("cut", size)):
                if n in gaps:
                    await ClockCycles(dut.clk, gaps[n] - 1)
                elif n:
                    gap = spacing if rng is None else rng.randint(spacing, spacing + 4)
                    await ClockCycles(dut.clk, gap - 1)
                    await RisingEdge(dut.clk)
                dut.fe_valid.value = 1
                dut.fe_i.value = pack(chirp["i"][n])
                dut.fe_q.value = pack(chirp["q"][n])
                await RisingEdge(dut.clk)
                dut.fe_valid.value = 0
                dut.fe_chirp_start.value = 0
            await ClockCycles(dut.clk, spacing - 1)
        if end_frame:
            await ClockCycles(dut.clk, spacing)
            dut.end_frame.value = 1
            await RisingEdge(dut.clk)
            dut.end_frame.value = 0
        dut._log.info(f"frame in slot {slot}: {len(chirps)} chirps driven" + (", then END_FRAME" if end_frame else ""))
        if wait:
            await self.drain()

    async def drain(self):
        dut = self.dut
        while self.expected or self.jobs:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 100)
        assert self.seen_blanked == self.expected_blanked, (
            f"blanked counts by frame slot {self.seen_blanked}, expected {self.expected_blanked}"
        )
        assert self.dropped == self.expected_drops, f"{self.dropped} drops, expected {self.expected_drops}"
        assert self.events == self.expected_events, (
            f"drop events (dropped, cause, missing) {self.events}, expected {self.expected_events}"
        )
        dut._log.info(f"{self.checked} transforms checked, blanked counts {self.seen_blanked}, "
                      f"{len(self.events)} drop events")


def pack(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & 0xFFFF) << (16 * lane)
    return word


def profile_of(**fields):
    profile = {
        "lane_mask": 0xFFFF,
        "log_size": 5,
        "tx_slots": 2,
        "log_loops": 1,
        "group": 2,
        "dc_enable": True,
        "window_enable": True,
        "blank_enable": True,
        "threshold": 6000,
    }
    profile.update(fields)
    return profile


# ---------------------------------------------------------------------------
# Tests


@cocotb.test()
async def test_bursts_all_lanes(dut):
    """16 lanes at the minimum valid spacing, bursts at the edges, close and at the threshold."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(40000))
    rng = random.Random(3)
    profile = profile_of()
    chirps = [burst_chirp(rng, 32, profile["threshold"]) for _ in range(4)]
    await bench.frame(profile, chirps, MIN_SPACING)
    assert bench.checked == 4 * NUM_LANES
    assert bench.seen_blanked[1] > 0
    latency = bench.last_write_cycle - bench.last_valid_cycle
    dut._log.info(f"last chirp-buffer write {latency} cycles after the last valid at the ingest inputs")


@cocotb.test()
async def test_disabled_is_unchanged(dut):
    """BLANK_ENABLE at 0 leaves every sample as DC removal made it, even at threshold 0."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(40000))
    rng = random.Random(5)
    profile = profile_of(blank_enable=False, threshold=0)
    chirps = [burst_chirp(rng, 32, 6000) for _ in range(4)]
    await bench.frame(profile, chirps, MIN_SPACING)
    assert bench.checked == 4 * NUM_LANES
    assert bench.seen_blanked == [0] * NUM_SLOTS


@cocotb.test()
async def test_odd_lanes_minimum_size(dut):
    """Five lanes, N of 8 and threshold 0, so every nonzero sample is a burst."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(40000))
    rng = random.Random(9)
    profile = profile_of(lane_mask=0xA049, log_size=3, tx_slots=1, log_loops=2, group=4,
                         dc_enable=False, window_enable=False, threshold=0)
    chirps = []
    for _ in range(4):
        chirp = noise_chirp(rng, 8, 0, 0)
        for lane in range(NUM_LANES):
            for n in range(8):
                if rng.random() < 0.3:
                    put(chirp, lane, n, rng.randint(-9, 9), rng.randint(-9, 9))
        chirps.append(chirp)
    await bench.frame(profile, chirps, MIN_SPACING, rng=rng)
    assert bench.checked == 4 * 5


@cocotb.test()
async def test_short_chirp_counts(dut):
    """A chirp cut after m valids writes its samples 0 to m - 4 and counts none of them as blanked."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(60000))
    rng = random.Random(13)
    profile = profile_of(lane_mask=0x000F, log_size=4, tx_slots=1, log_loops=2, group=2, threshold=100)
    for cut in (9, 2):
        chirps = []
        for position in range(4):
            chirp = noise_chirp(rng, 16, 60, 20)
            for lane in range(4):
                for n in range(16):
                    if rng.random() < 0.2:
                        put(chirp, lane, n, burst_value(rng), 0)
            if position == 1:
                chirp["cut"] = cut
            chirps.append(chirp)
        await bench.frame(profile, chirps, MIN_SPACING)
    assert bench.checked == 2 * 3 * 4


@cocotb.test()
async def test_flush_into_next_frame(dut):
    """The last chirp's flush overlaps the next frame, which has other lanes and settings."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(60000))
    rng = random.Random(17)
    first = profile_of(log_size=4, tx_slots=1, log_loops=1, group=2, threshold=5000)
    second = profile_of(lane_mask=0x00F0, log_size=4, tx_slots=1, log_loops=1, group=2,
                        window_enable=False, blank_enable=False)
    chirps_first = [burst_chirp(rng, 16, 5000) for _ in range(2)]
    chirps_second = [burst_chirp(rng, 16, 5000) for _ in range(2)]
    await bench.frame(first, chirps_first, MIN_SPACING, wait=False)
    await bench.frame(second, chirps_second, MIN_SPACING)
    assert bench.checked == 2 * NUM_LANES + 2 * 4


@cocotb.test()
async def test_two_ports_small_slots(dut):
    """Both read ports share the banks of one half at N of 8, 16 and 32 with 1 and 2 lanes."""
    bench = Bench(dut)
    await bench.start(ports=2, backpressure=random.Random(23))
    cocotb.start_soon(bench.watchdog(80000))
    rng = random.Random(19)
    expected = 0
    for log_size, lane_mask in ((3, 0x0003), (4, 0x0001), (5, 0x0003), (3, 0x0001), (4, 0x0003)):
        size = 1 << log_size
        profile = profile_of(lane_mask=lane_mask, log_size=log_size, tx_slots=2, log_loops=2, group=4,
                             threshold=5000)
        chirps = []
        for _ in range(8):
            chirp = noise_chirp(rng, size, 1500, 200)
            for lane in range(2):
                for n in range(size):
                    if rng.random() < 0.1:
                        put(chirp, lane, n, burst_value(rng), burst_value(rng))
            chirps.append(chirp)
        await bench.frame(profile, chirps, MIN_SPACING, rng=rng)
        expected += 8 * bin(lane_mask).count("1")
    assert bench.checked == expected
    dut._log.info(f"bank conflicts lost by port 0 and port 1: {bench.refused}")
    assert bench.refused[0] > 0 and bench.refused[1] > 0, "the ports never met at the bank arbitration"


@cocotb.test()
async def test_drop_cause_bits(dut):
    """Every cause of a dropped chirp in its event, missing positions at END_FRAME and at a frame-start."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(60000))
    rng = random.Random(29)
    profile = profile_of(lane_mask=0x000F, log_size=4, tx_slots=2, log_loops=2, group=2, threshold=3000)

    def chirp(**shape):
        made = noise_chirp(rng, 16, 800, 100)
        for lane in range(4):
            for n in range(16):
                if rng.random() < 0.15:
                    put(made, lane, n, burst_value(rng), 0)

        # The last sample of the last lane pair is counted by the chirp's final flush pass
        put(made, 3, 15, 0, burst_value(rng))
        made.update(shape)
        return made

    # Frame with causes alone and together, ended early by END_FRAME
    first = [
        chirp(),
        chirp(cut=9),
        chirp(tx=2),
        chirp(gaps={5: 3}),
        chirp(cut=6, tx=3, gaps={3: 2}),
        chirp(gaps={4: MIN_SPACING}),
    ]
    await bench.frame(profile, first, MIN_SPACING, wait=False, end_frame=True)

    # Frame cut by the next frame-start in a short chirp, a close last valid before it
    second = [chirp(), chirp(gaps={15: MIN_SPACING - 1}), chirp(), chirp(cut=5)]
    await bench.frame(profile, second, MIN_SPACING, wait=False)
    third = [chirp() for _ in range(8)]
    await bench.frame(profile, third, MIN_SPACING)
    assert bench.checked == (2 + 2 + 8) * 4
    assert bench.dropped == 6
    assert all(count > 0 for count in bench.seen_blanked)


@cocotb.test()
async def test_repeated_tx_slot(dut):
    """A TX slot repeated within a loop drops the repeat as TX_SLOT, the first chirp of the slot kept or dropped."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(80000))
    rng = random.Random(31)
    profile = profile_of(lane_mask=0x0003, log_size=4, tx_slots=3, log_loops=2, group=2, threshold=3000)

    def chirp(tx, **shape):
        made = noise_chirp(rng, 16, 800, 100)
        put(made, 0, 7, burst_value(rng), 0)
        made.update(shape, tx=tx)
        return made

    # Repeats in the middle and at the end of a loop, a permuted loop, a repeat of a short chirp's slot
    slots = (0, 0, 2, 1, 2, 2, 2, 1, 0)
    first = [chirp(tx) for tx in slots] + [chirp(1, cut=9), chirp(1), chirp(0)]
    await bench.frame(profile, first, MIN_SPACING)
    assert bench.checked == 8 * 2
    assert bench.events == [(1, 1 << CAUSE_TX_SLOT, 0), (1, 1 << CAUSE_TX_SLOT, 0), (1, 1 << CAUSE_SHORT, 0),
                            (1, 1 << CAUSE_TX_SLOT, 0)]

    # A frame cut after two chirps, then a frame whose first loop reuses their slots
    await bench.frame(profile, [chirp(0), chirp(1)], MIN_SPACING, wait=False)
    third = [chirp(tx) for tx in (1, 0, 2) * 4]
    await bench.frame(profile, third, MIN_SPACING)
    assert bench.checked == (8 + 2 + 12) * 2
    assert bench.dropped == 4
