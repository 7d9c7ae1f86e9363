"""Frame slots under overload"""

import copy
import heapq
import math
from collections import Counter
from dataclasses import dataclass, field

import period_env
from frame_env import LIST_BASES, FrameEnv, write_burst_errors
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import CUBE_BASES, ChirpStart, FrameStart, event_cycles

# A Doppler pass issues its first read within this many cycles of its grant while reads are never held
READ_ISSUE_CYCLES = 64

# Phase ends sort before a Doppler start, and both before a frame-start of the same cycle
ORDER_END = 0
ORDER_DOPPLER = 1
NEVER = math.inf


def post_period(profile, records=0, read_latency=0, write_latency=0):
    """Return P_min of the design chapter for the profile and the given memory latencies."""
    return period_env.post_period(profile, read_latency, write_latency, period_env.interference_bound(profile),
                                  records)


def range_period(profile, write_latency=0):
    """Return P_range of the design chapter, with the longest write response latency as WRITE."""
    return period_env.range_period(profile, write_latency)


def chirp_span(events):
    """Return the cycles from a frame's frame-start to its last valid."""
    return event_cycles([event for event in events if isinstance(event, ChirpStart)])


def start_on_last_valid(frames, number):
    """Return the frames as the model takes them when frame number + 1 starts in the cycle of frame number's last valid.

    That valid belongs to the new frame and to no chirp, so the chirp ends one
    valid short and the valid counts in EXTRA_SAMPLES.
    """
    modelled = copy.deepcopy(frames)
    chirp = modelled[number][-1].chirp
    valids = chirp.valids - 1
    chirp.i, chirp.q, chirp.gaps = chirp.i[:, :valids], chirp.q[:, :valids], chirp.gaps[:valids]
    return modelled, {number + 1: 1}


def at_period(frames, period):
    """Set each frame-start delay so that the frame-starts come period cycles apart."""
    for previous, events in zip(frames, frames[1:]):
        delay = period - chirp_span(previous)
        if delay < 1:
            raise ValueError(f"a frame of {chirp_span(previous)} cycles does not fit a period of {period}")
        events[0].delay = delay
    return frames


# ---------------------------------------------------------------------------
# Bus observations


@dataclass
class Write:
    cycle: int
    response: float
    burst: object


@dataclass
class Observed:
    """Write and read handshakes of a run, in bus order."""

    writes: list
    reads: list
    errors: list = field(default_factory=list)

    def writes_in(self, low, high, after):
        return [write for write in self.writes if low <= write.burst.address < high and write.cycle > after]

    def reads_in(self, low, high, after, before=NEVER):
        return [cycle for cycle, address in self.reads if low <= address < high and after < cycle < before]


def observe(env) -> Observed:
    """Pair the logged write bursts with their AW and B cycles and collect the read handshakes."""
    bursts = env.write_log()
    errors = []
    writes = []
    for index, burst in enumerate(bursts):
        if index >= len(env.bus.aw) or env.bus.aw[index][1] != burst.address:
            errors.append(f"write log and bus monitor disagree at write {index}")
            break
        response = env.bus.response_cycle(index)
        writes.append(Write(env.bus.aw[index][0], NEVER if response is None else response, burst))
    reads = [(cycle, address) for _, cycle, address in env.bus.ar_log]
    return Observed(writes, reads, errors)


# ---------------------------------------------------------------------------
# Slot timeline


class SlotTimeline:
    """The frame-level model run on the order of events seen at the AXI ports.

    The last range write response of a frame ends its range processing, its
    first read of its range cube shows that its Doppler pass has started and
    the response of its list header ends it. A frame-start sees either end
    from fm.end_seen_from() of its response. The Doppler pass starts some
    cycles before its first read. A frame-start in that gap, whose outcome
    depends on whether the oldest waiting frame has started, is decided by
    whether that frame ever reads its cube, and only when the pass could
    have started by then: after the frame's range end, with no frame left in
    post-processing, and no more than READ_ISSUE_CYCLES before its first read.
    """

    def __init__(self, observed: Observed, profiles, starts, tile_counts, cut=()):
        self.seen = observed
        self.profiles = profiles
        self.starts = starts
        self.tile_counts = tile_counts
        self.cut = set(cut)
        self.slots = fm.FrameSlots()
        self.events = []
        self.range_ends = {}
        self.first_reads = {}
        self.header_responses = {}
        self.started = set()
        self.log = []
        self.errors = list(observed.errors)

    # observations per frame

    def cube(self, slot, number):
        base = CUBE_BASES[slot]
        return base, base + self.profiles[number].cube_bytes()

    def range_end(self, number, slot):
        """Return the response cycle of the frame's last range tile, or None when some tile was never written."""
        low, high = self.cube(slot, number)
        tiles = self.seen.writes_in(low, high, self.starts[number])
        count = self.tile_counts[number]
        if count == 0 or len(tiles) < count:
            self.errors.append(f"frame {number}: {len(tiles)} of {count} range tiles written to slot {slot}")
            return None
        end = tiles[count - 1].response
        if number in self.cut and number + 1 < len(self.starts):
            end = max(end, self.starts[number + 1] + 1)
        return end

    def first_read(self, number, slot, range_end):
        """Return the first read of the frame's range cube after its range end and before the next owner's tiles."""
        low, high = self.cube(slot, number)
        later = [write.cycle for write in self.seen.writes_in(low, high, range_end)]
        reads = self.seen.reads_in(low, high, range_end, later[0] if later else NEVER)
        return reads[0] if reads else None

    def header_response(self, number):
        found = [write for write in self.seen.writes if write.burst.address in LIST_BASES and write.burst.beats == 1
                 and not write.burst.failed and fm.unpack_header(write.burst.beat(0))["frame"] == number]
        if len(found) > 1:
            self.errors.append(f"frame {number}: {len(found)} list headers written")
        return found[0].response if found else None

    def start_bound(self, number):
        """Return the earliest cycle at which the frame's Doppler pass can have started: its range end and the
        header response of the last frame to leave post-processing, as a frame-start sees them."""
        headers = [self.header_responses[done] for done in self.slots.completed
                   if self.header_responses.get(done) is not None]
        return fm.end_seen_from(max([self.range_ends[number]] + headers))

    def in_range(self, cycle, exclude=()):
        """Return the taken frames in range processing for a frame-start at a cycle, seen from the bus."""
        return [number for number, end in self.range_ends.items()
                if number not in exclude and self.starts[number] < cycle < fm.end_seen_from(end)]

    # events

    def push(self, cycle, order, kind, number):
        if cycle is not None and cycle != NEVER:
            heapq.heappush(self.events, (cycle, order, number, kind))

    def push_end(self, response, kind, number):
        if response is not None and response != NEVER:
            self.push(fm.end_seen_from(response), ORDER_END, kind, number)

    def apply(self, cycle, kind, number):
        try:
            if kind == "range":
                self.slots.range_end(number)
                first = self.first_reads.get(number)
                self.push(first, ORDER_DOPPLER, "doppler", number)
            elif kind == "doppler":
                if number not in self.started:
                    self.started.add(number)
                    self.slots.doppler_start(number)
                self.push_end(self.header_responses.get(number), "post", number)
            elif kind == "post":
                self.slots.post_end(number)
        except fm.SlotRuleError as error:
            self.errors.append(f"cycle {cycle}: {kind} event of frame {number}: {error}")

    def advance(self, until):
        while self.events and self.events[0][0] <= until:
            cycle, _, number, kind = heapq.heappop(self.events)
            self.apply(cycle, kind, number)

    def run(self):
        """Decide every frame-start in order, then play the events after the last one."""
        for number, start in enumerate(self.starts):
            self.advance(start)
            decision, note = self.decide(number, start)
            self.slots.frame_start(number, self.profiles[number].post_enable, decision)
            self.log.append((number, start, decision, note))
            if decision.taken:
                end = self.range_end(number, decision.slot)
                if end is not None:
                    self.range_ends[number] = end
                    self.first_reads[number] = self.first_read(number, decision.slot, end)
                    self.header_responses[number] = self.header_response(number)
                    self.push_end(end, "range", number)
        self.advance(NEVER)
        return self

    def decide(self, number, start):
        """Return the rule's decision, and a note when the bus had to settle it."""
        waiting = self.slots.waiting()
        ruled = self.slots.decide(number)
        if not waiting:
            return ruled, ""
        oldest = waiting[0]
        busy = self.slots.in_phase(fm.POST)
        if busy:
            return ruled, f"frame {oldest} waiting behind frame {busy[0]} in post-processing"
        if_started = self.slots.decide(number, started=(oldest,))
        if if_started == ruled:
            return ruled, ""
        bound = self.start_bound(oldest)
        first = self.first_reads.get(oldest)
        if first is None:
            return ruled, f"frame {oldest} may have started from cycle {bound} but never read"
        if first > start + READ_ISSUE_CYCLES:
            return ruled, f"frame {oldest} waiting, its first read at cycle {first} is too late to have started"
        self.started.add(oldest)
        try:
            self.slots.doppler_start(oldest)
        except fm.SlotRuleError as error:
            self.errors.append(f"frame-start {number}: {error}")
        return if_started, f"frame {oldest} may have started from cycle {bound}, first read at {first}"

    def describe(self):
        for number, start, decision, note in self.log:
            outcome = ("not taken" if not decision.taken else f"slot {decision.slot}"
                       + (f", frame {decision.victim} aborted" if decision.victim is not None else ""))
            yield f"frame-start {number} at cycle {start}: {outcome}" + (f" ({note})" if note else "")


# ---------------------------------------------------------------------------
# Environment


class OverloadEnv(FrameEnv):
    """FrameEnv whose expectations follow the descriptor slots of the frame-level rule."""

    def restart(self):
        """Forget the expectations of the run before a reset."""
        self.results.clear()
        self.range_overflow.clear()
        self.known_slots.clear()
        self.waiting_aborts.clear()
        self._image = None
        self._image_frames = 0
        self._placed = None
        self._owners = (None, None)

    def tile_counts(self, frames, profile):
        """Return each frame's range tiles when every frame is taken, from a scratch range model."""
        scratch = rp.RangePathModel(self.tables)
        scratch.commit(profile)
        for events in frames:
            for event in events:
                if isinstance(event, FrameStart):
                    scratch.frame_start()
                elif isinstance(event, ChirpStart):
                    scratch.chirp(event.chirp)
        return [len(frame.tiles) for frame in scratch.frames]

    def resolve(self, frames, profile, cut=(), stray=None) -> SlotTimeline:
        """Run the slot timeline on the bus, then model every frame with the slot, list and header it gets.

        stray gives the valids of no chirp that follow a frame's frame-start, by frame number.
        """
        profiles = [profile] * len(frames)
        if len(self.frame_starts) != len(frames):
            raise AssertionError(f"{len(self.frame_starts)} frame-starts seen, {len(frames)} played")
        timeline = SlotTimeline(observe(self), profiles, list(self.frame_starts), self.tile_counts(frames, profile),
                                cut).run()
        for line in timeline.describe():
            self.progress(line)

        # Model the range path again with each frame's slot
        self.model.reset()
        self.model.commit(profile)
        self.restart()
        for number, events in enumerate(frames):
            decision = timeline.slots.decisions[number]
            for event in events:
                if isinstance(event, FrameStart):
                    frame = self.model.frame_start(taken=decision.taken)
                    if decision.taken:
                        fm.place_range_cube(frame, CUBE_BASES[decision.slot])
                    self.model.stray_valids((stray or {}).get(number, 0))
                elif isinstance(event, ChirpStart):
                    self.model.chirp(event.chirp, no_buffer=event.no_buffer)
        self.model.end_frame()

        # Hand the slots and the aborts of waiting frames to the placement of the environment
        for number, decision in timeline.slots.decisions.items():
            if decision.taken:
                self.known_slots[number] = decision.slot
            if decision.victim is not None:
                self.waiting_aborts[decision.victim] = number
        self.place_frames()
        for number, slot_frame in timeline.slots.frames.items():
            if slot_frame.list_index is not None and self.list_base_of(number) != LIST_BASES[slot_frame.list_index]:
                timeline.errors.append(f"frame {number}: list base {self.list_base_of(number):#x} placed, the model "
                                       f"gives {LIST_BASES[slot_frame.list_index]:#x}")
        self._owners = (None, None)
        return timeline

    # checks

    def headers_of(self, number):
        return [burst for burst in self.write_log() if burst.address in LIST_BASES and burst.beats == 1
                and fm.unpack_header(burst.beat(0))["frame"] == number]

    def check_outcomes(self, timeline):
        """Check the lists of completed frames, the missing lists of the others and the alternating bases."""
        slots = timeline.slots
        errors = list(timeline.errors)
        started = [number for number, frame in slots.frames.items() if frame.list_index is not None]
        for number in started:
            if number not in slots.completed:
                errors.append(f"frame {number} started its Doppler pass but its header has no response")
        for number in slots.completed:
            if self.profiles_post(number):
                errors += self.check_captured(number)
                errors += self.check_cube(number)
        for number in slots.aborted + slots.refused + [n for n in slots.completed if not self.profiles_post(n)]:
            if self.headers_of(number):
                errors.append(f"frame {number} ({slots.phase(number) or 'not taken'}) wrote a list header")

        # Consecutive lists in alternate bases, in the order of their headers
        written = sorted((timeline.header_responses[number], number) for number in slots.completed
                         if timeline.header_responses.get(number) is not None)
        bases = [self.headers_of(number)[0].address for _, number in written]
        for (_, first), (_, second), base, after in zip(written, written[1:], bases, bases[1:]):
            if base == after:
                errors.append(f"frames {first} and {second} wrote their lists one after the other at {base:#x}")
        self.progress(f"completed {slots.completed}, aborted {slots.aborted}, not taken {slots.refused}, list bases "
                      f"{[hex(base) for base in bases]}")
        return errors

    def profiles_post(self, number):
        return self.model.frames[number].profile.post_enable

    def check_memory_by_slot(self, timeline):
        """Compare the memory and every write burst with the taken frames' cubes and the completed lists."""
        slots = timeline.slots
        image = self.fill.copy()
        expected = Counter()
        for frame in self.model.frames:
            if frame.taken:
                fm.overlay_range(image, frame)
                expected.update((address, 2) for address in frame.tiles)
        passes = sorted((timeline.first_reads[number], number) for number in slots.completed
                        if self.profiles_post(number))
        for _, number in passes:
            fm.overlay_post(image, self.result(number))
        wrong = (image != self.memory.words()).nonzero()[0]
        errors = [f"word {int(index) * 4:#x} ({self.locate(int(index) * 4)}): expected {int(image[index]):#010x}, "
                  f"seen {int(self.memory.words()[index]):#010x}" for index in wrong[:8]]
        if len(wrong) > 8:
            errors.append(f"{len(wrong)} memory words differ in all")
        self.progress(f"memory: {len(wrong)} words differ from the model")
        errors += write_burst_errors(self, expected, [number for _, number in passes])
        errors += self.range_tile_errors()
        return errors

    async def check_counters_by_slot(self, timeline, post_counts=True):
        """Compare the drop counters, FRAMES_DONE, FRAMES_ABORTED, ABORTED_FRAME and FRAME_OVERRUN with the model."""
        slots = timeline.slots
        seen = await self.read_counters()
        errors = []
        model = self.model.counters
        for name in ("chirps_stored", "chirps_dropped", "drop_cause", "extra_samples", "extra_chirps"):
            if seen[name] != model[name]:
                errors.append(f"{name}: expected {model[name]}, seen {seen[name]}")
        if post_counts and seen["frames_done"] != slots.frames_done:
            errors.append(f"FRAMES_DONE {seen['frames_done']}, the model completes {slots.frames_done}")
        aborted = await self.read(fm.REG_FRAMES_ABORTED)
        if aborted != slots.frames_aborted:
            errors.append(f"FRAMES_ABORTED {aborted}, the model aborts {slots.frames_aborted}")
        number, slave_error = await self.access(fm.REG_ABORTED_FRAME)
        if slave_error:
            errors.append("ABORTED_FRAME read returned PSLVERR")
        elif number != slots.aborted_frame:
            errors.append(f"ABORTED_FRAME {number}, the model's last aborted frame is {slots.aborted_frame}")
        status = await self.read(rp.REG_IRQ_STATUS)
        overrun = bool(status & rp.IRQ_FRAME_OVERRUN)
        if overrun != bool(slots.aborted):
            errors.append(f"IRQ_STATUS {status:#x}: FRAME_OVERRUN {int(overrun)} with {len(slots.aborted)} aborts")
        self.progress(f"FRAMES_DONE {seen['frames_done']}, FRAMES_ABORTED {aborted}, ABORTED_FRAME {number}, "
                      f"CHIRPS_DROPPED {seen['chirps_dropped']}, DROP_CAUSE {seen['drop_cause']:#x}, IRQ_STATUS "
                      f"{status:#x}")
        return errors
