"""Frame owners of AXI writes"""

import bisect
from collections import Counter, defaultdict
from dataclasses import dataclass

from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp

RANGE = "range cube"
DOPPLER = "range-Doppler cube"
LIST = "list"
LIST_BYTES = (det.MAX_DETECTIONS + 1) * fm.BEAT_BYTES
MAX_LISTED = 6


class Burst(tuple):
    """An AXI burst that counts and compares as (address, beats), with its cycle, data and reset count.

    failed marks a write answered with an error, which memory did not store.
    """

    def __new__(cls, address, beats, cycle, data=b"", epoch=0, failed=False):
        burst = super().__new__(cls, (address, beats))
        burst.cycle = cycle
        burst.data = data
        burst.epoch = epoch
        burst.failed = failed
        burst.response = None
        return burst

    @property
    def address(self) -> int:
        return self[0]

    @property
    def beats(self) -> int:
        return self[1]

    def beat(self, index) -> int:
        return int.from_bytes(self.data[index * fm.BEAT_BYTES:(index + 1) * fm.BEAT_BYTES], "little")

    def word(self, index) -> int:
        return int.from_bytes(self.data[index * rp.WORD_BYTES:(index + 1) * rp.WORD_BYTES], "little")


@dataclass
class Region:
    """Addresses a frame may write, and the span of the write log in which it may write them.

    A region takes a write whose last beat came at or after the opening cycle
    and before the closing cycle, and whose log index is at most last_index.
    """

    number: int
    kind: str
    low: int
    high: int
    opened: int
    closed: int | None = None
    last_index: int | None = None

    def covers(self, address) -> bool:
        return self.low <= address < self.high

    def describe(self) -> str:
        return f"frame {self.number} {self.kind} {self.low:#x} to {self.high:#x}"


def words_to_beats(words):
    """Pack 32-bit words into the 256-bit beats that hold them."""
    beats = defaultdict(int)
    for address, word in words.items():
        beats[address - address % fm.BEAT_BYTES] |= word << (address % fm.BEAT_BYTES * 8)
    return beats


def list_base(profile, number):
    return tuple(getattr(profile, "list_bases", (0, 0)))[number % fm.LIST_BASES]


def frame_list_base(frame):
    """Return a frame's list base, from its place in the order of Doppler starts when that is known."""
    index = getattr(frame, "list_index", None)
    if index is None:
        return list_base(frame.profile, frame.number)
    return tuple(getattr(frame.profile, "list_bases", (0, 0)))[index]


def sweep(regions, bursts):
    """Yield each burst with its log index and the regions that hold it.

    The bursts come in log order with cycles that never fall, so a region
    joins the live set at its opening cycle and leaves once it has closed.
    """
    waiting = sorted(regions, key=lambda region: region.opened)
    live = []
    for index, burst in enumerate(bursts):
        while waiting and waiting[0].opened <= burst.cycle:
            live.append(waiting.pop(0))
        live = [region for region in live if (region.closed is None or burst.cycle < region.closed)
                and (region.last_index is None or index <= region.last_index)]
        yield index, burst, [region for region in live if region.covers(burst.address)]


class Attribution:
    """Every write of a run given to the one live frame whose region holds its address.

    frames are the model's frame results, starts the frame-start cycles seen
    since reset (index = frame number), writes and reads the bursts in bus
    order. A range cube region is live from its frame-start until the
    frame-start of a later frame whose range cube overlaps it, because that
    frame takes the cube. The range-Doppler cube and list regions of a frame
    with post-processing are live from the first read of its Doppler pass up
    to and including its list header. A frame whose Doppler pass never read
    (aborted while waiting) owns nothing beyond its range cube.
    """

    def __init__(self, frames, starts, writes, reads=()):
        self.frames = {frame.number: frame for frame in frames if frame.taken}
        self.regions = []
        self.owned = defaultdict(lambda: defaultdict(list))
        self.headers = {}
        self.errors = []
        self.readless = []
        self.unowned = []
        self._place(starts, writes, reads)
        self._attribute(writes)

    # regions

    def _place(self, starts, writes, reads):
        ranges = {}
        for number, frame in sorted(self.frames.items()):
            if number >= len(starts):
                self.errors.append(f"frame {number}: no frame-start seen, {len(starts)} seen since reset")
                continue
            region = Region(number, RANGE, frame.base, frame.base + frame.profile.cube_bytes(), starts[number])
            for later, other in sorted(self.frames.items()):
                if later > number and later < len(starts) and other.base < region.high and \
                        region.low < other.base + other.profile.cube_bytes():
                    region.closed = starts[later]
                    break
            ranges[number] = region
            self.regions.append(region)

        # Find the first read of each frame's Doppler pass
        first_reads = {}
        for index, burst, owners in sweep(list(ranges.values()), reads):
            for region in owners:
                first_reads.setdefault(region.number, burst.cycle)

        # Open each post-processing frame's regions at that read, and close them after its header
        bases = {frame_list_base(self.frames[number]) for number in ranges}
        at_base = defaultdict(list)
        for index, burst in enumerate(writes):
            if burst.address in bases:
                at_base[burst.address].append((burst.cycle, index))
        for number in ranges:
            profile = self.frames[number].profile
            if not profile.post_enable:
                continue
            base = frame_list_base(self.frames[number])
            first = first_reads.get(number)
            if first is None:
                self.readless.append((number, base, ranges[number].opened))
                continue
            headers = at_base.get(base, [])
            position = bisect.bisect_left(headers, (first, -1))
            header = headers[position][1] if position < len(headers) else None
            doppler = getattr(profile, "doppler_cube_base", 0)
            self.regions.append(Region(number, DOPPLER, doppler, doppler + profile.doppler_cube_bytes(), first,
                                       last_index=header))
            self.regions.append(Region(number, LIST, base, base + LIST_BYTES, first, last_index=header))

    # writes

    def _attribute(self, writes):
        unowned, shared = [], []
        for index, burst, owners in sweep(self.regions, writes):
            if len(owners) == 1:
                region = owners[0]
                self.owned[region.number][region.kind].append((index, burst))
                if burst.address + burst.beats * fm.BEAT_BYTES > region.high:
                    self.errors.append(f"burst of {burst.beats} beats at {burst.address:#x} (cycle {burst.cycle}) "
                                       f"runs past the end of {region.describe()}")
                if region.kind == LIST and burst.address == region.low and not burst.failed:
                    self.headers[region.number] = burst
            elif owners:
                shared.append((burst, owners))
            else:
                unowned.append((index, burst))

        self.unowned = unowned
        for index, burst in unowned[:MAX_LISTED]:
            self.errors.append(f"write burst {index} of {burst.beats} beats at {burst.address:#x} (cycle "
                               f"{burst.cycle}) lies in no live frame's region")
        for burst, owners in shared[:MAX_LISTED]:
            self.errors.append(f"write burst at {burst.address:#x} (cycle {burst.cycle}) lies in "
                               + " and ".join(region.describe() for region in owners))
        if len(unowned) > MAX_LISTED or len(shared) > MAX_LISTED:
            self.errors.append(f"{len(unowned)} write bursts with no owner and {len(shared)} with two or more")

    def summary(self) -> str:
        counts = Counter(kind for kinds in self.owned.values() for kind, bursts in kinds.items() for _ in bursts)
        return (f"{len(self.frames)} frames, {len(self.regions)} regions, "
                + ", ".join(f"{counts[kind]} {kind} bursts" for kind in (RANGE, DOPPLER, LIST)))

    # per-frame checks

    def bursts(self, number, kind):
        return [burst for _, burst in self.owned[number][kind]]

    def range_errors(self, number):
        """Compare every range tile burst given to a frame with the model, each tile once."""
        frame = self.frames[number]
        expected = set(frame.tiles)
        seen = Counter()
        errors = []
        for burst in self.bursts(number, RANGE):
            seen[burst.address] += 1
            if burst.address not in expected:
                errors.append(f"frame {number}: range burst at {burst.address:#x} is none of its tiles")
            elif burst.beats != 2:
                errors.append(f"frame {number}: range tile {burst.address:#x} written as {burst.beats} beats")
            else:
                wrong = [bin_index for bin_index in range(rp.TILE_BINS)
                         if burst.word(bin_index) != frame.words[burst.address + bin_index * rp.WORD_BYTES]]
                if wrong:
                    errors.append(f"frame {number}: range tile {burst.address:#x} differs in {len(wrong)} words, first "
                                  f"bin {wrong[0]}: expected "
                                  f"{frame.words[burst.address + wrong[0] * rp.WORD_BYTES]:#010x}, seen "
                                  f"{burst.word(wrong[0]):#010x}")
        repeated = sorted(address for address, count in seen.items() if count > 1)
        missing = sorted(expected - set(seen))
        if repeated:
            errors.append(f"frame {number}: {len(repeated)} range tiles written more than once, first {repeated[0]:#x}")
        if missing:
            errors.append(f"frame {number}: {len(missing)} of {len(expected)} range tiles never written, first "
                          f"{missing[0]:#x}")
        return errors[:MAX_LISTED] + ([f"frame {number}: {len(errors)} range mismatches in all"]
                                      if len(errors) > MAX_LISTED else [])

    def doppler_beats(self, number):
        """Return the stored range-Doppler beats given to a frame by address, and the addresses written twice."""
        beats, repeated = {}, []
        for burst in self.bursts(number, DOPPLER):
            if burst.failed:
                continue
            for index in range(burst.beats):
                address = burst.address + index * fm.BEAT_BYTES
                if address in beats:
                    repeated.append(address)
                beats[address] = burst.beat(index)
        return beats, repeated

    def list_of(self, number):
        """Return the header burst of a frame, or None, and its records by index."""
        records = {}
        header = self.headers.get(number)
        for burst in self.bursts(number, LIST):
            if burst is not header and not burst.failed:
                records[(burst.address - frame_list_base(self.frames[number])) // fm.BEAT_BYTES - 1] = burst.beat(0)
        return header, records
