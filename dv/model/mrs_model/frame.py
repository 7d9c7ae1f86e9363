"""Full-frame memory model"""

import copy
from dataclasses import dataclass, field

import numpy as np

from . import angle
from . import ddm as ddm_model
from . import detection as det
from . import fft, reorder
from . import range_path as rp

BEAT_BYTES = 32
BEAT_ELEMENTS = BEAT_BYTES // rp.WORD_BYTES
DOPPLER_GROUP = 8
READ_BURST_BEATS = 16
LIST_BASES = 2
WORD_MASK = 0xFFFF_FFFF
NUM_SLOTS = 3
HEADER_SLOT_SHIFT = 56
HEADER_SLOT_MASK = 0x3 << HEADER_SLOT_SHIFT
HEADER_ABORTED = 1 << 49

# Register addresses of the post-processing profile
REG_DOPPLER_SCHEDULE = 0x114
REG_AZIMUTH_SCHEDULE = 0x118
REG_ELEVATION_SCHEDULE = 0x11C
REG_CFAR_CTRL = 0x128
REG_CFAR_RANGE_WINDOW = 0x12C
REG_CFAR_RANGE_OFFSET = 0x130
REG_CFAR_DOPPLER_WINDOW = 0x134
REG_CFAR_DOPPLER_OFFSET = 0x138
REG_ANGLE_CTRL = 0x13C
REG_PHASE_STEP = 0x140
REG_DOPPLER_CUBE_BASE = 0x168
REG_LIST_BASE = (0x170, 0x178)
REG_ABORTED_FRAME = 0x028
REG_AXI_READ_ERRORS = 0x218
REG_FIRST_READ_ERROR_LO = 0x224
REG_FIRST_READ_ERROR_HI = 0x228
REG_FRAMES_DONE = 0x23C
REG_FRAMES_ABORTED = 0x240
REG_LIST_OVERFLOWS = 0x248

CFAR_MODE_ORDERED = 1 << 0
CFAR_DOPPLER_ENABLE = 1 << 1
ANGLE_ENABLE = 1 << 0


def calibration_address(bank: int, channel: int) -> int:
    return 0x9000 + 0x400 * bank + 4 * channel


def array_map_address(bank: int, channel: int) -> int:
    return 0xA000 + 0x400 * bank + 4 * channel


def window_register(window: det.Window) -> int:
    return window.train | window.guard << 8 | window.rank << 16


def schedule_register(schedule, out_shift: int) -> int:
    value = out_shift << 16
    for stage, shift in enumerate(schedule):
        value |= shift << (2 * stage)
    return value


@dataclass
class FrameProfile(rp.Profile):
    """Whole shadowed profile of a frame with post-processing."""

    doppler_schedule: tuple = (0, 0, 0, 0, 0, 0, 0)
    doppler_out_shift: int = 8
    doppler_window_bank: int = 0
    cfar: det.CfarSettings = field(default_factory=det.CfarSettings)
    doppler_cube_base: int = 0
    list_bases: tuple = (0, 0)
    angle_enable: bool = False
    azimuth_log_size: int = 6
    elevation_log_size: int = 3
    phase_step: int = 0
    azimuth_schedule: tuple = (0, 0, 0, 0, 0, 0, 0)
    azimuth_out_shift: int = 8
    elevation_schedule: tuple = (0, 0, 0, 0, 0, 0, 0)
    elevation_out_shift: int = 8
    calibration_bank: int = 0
    array_map_bank: int = 0

    def angle_setup(self, calibration, array_map, frame: int = 0) -> angle.AngleSetup:
        """Return the angle model of this profile with the words of its named banks."""
        return angle.AngleSetup(
            lanes=self.lanes,
            tx_slots=self.ddm.tx_count if self.ddm_enabled else self.tx_slots,
            log_loops=self.log_loops,
            bin_start=self.bin_start,
            bin_count=self.bin_count,
            azimuth_log_size=self.azimuth_log_size,
            elevation_log_size=self.elevation_log_size,
            phase_step=self.phase_step,
            calibration=calibration,
            array_map=array_map,
            azimuth_schedule=tuple(self.azimuth_schedule),
            azimuth_out_shift=self.azimuth_out_shift,
            elevation_schedule=tuple(self.elevation_schedule),
            elevation_out_shift=self.elevation_out_shift,
            doppler_cube_base=self.doppler_cube_base,
            frame=frame,
            ddm=self.ddm if self.ddm_enabled else None,
        )

    def registers(self) -> list[tuple[int, int]]:
        """Return the shadow register writes that set this profile."""
        writes = [(address, value) for address, value in super().registers() if address != rp.REG_TABLE_SELECT]
        schedule = 0
        for stage, shift in enumerate(self.doppler_schedule):
            schedule |= shift << (2 * stage)
        schedule |= self.doppler_out_shift << 16
        cfar_ctrl = (CFAR_MODE_ORDERED if self.cfar.mode == det.MODE_ORDERED_STATISTIC else 0)
        cfar_ctrl |= CFAR_DOPPLER_ENABLE if self.cfar.doppler_enable else 0
        table_select = (self.range_window_bank | self.doppler_window_bank << 4 | self.calibration_bank << 8
                        | self.array_map_bank << 12)
        angle_ctrl = int(self.angle_enable) * ANGLE_ENABLE | self.azimuth_log_size << 4 | self.elevation_log_size << 8
        writes += [
            (rp.REG_TABLE_SELECT, table_select),
            (REG_DOPPLER_SCHEDULE, schedule),
            (REG_AZIMUTH_SCHEDULE, schedule_register(self.azimuth_schedule, self.azimuth_out_shift)),
            (REG_ELEVATION_SCHEDULE, schedule_register(self.elevation_schedule, self.elevation_out_shift)),
            (REG_ANGLE_CTRL, angle_ctrl),
            (REG_PHASE_STEP, self.phase_step),
            (REG_CFAR_CTRL, cfar_ctrl),
            (REG_CFAR_RANGE_WINDOW, window_register(self.cfar.range_window)),
            (REG_CFAR_RANGE_OFFSET, self.cfar.range_window.offset),
            (REG_CFAR_DOPPLER_WINDOW, window_register(self.cfar.doppler_window)),
            (REG_CFAR_DOPPLER_OFFSET, self.cfar.doppler_window.offset),
        ]
        for address, base in ((REG_DOPPLER_CUBE_BASE, self.doppler_cube_base), *zip(REG_LIST_BASE, self.list_bases)):
            writes.append((address, base & 0xFFFF_F000))
            writes.append((address + 4, base >> 32))
        return writes

    def violations(self) -> list[str]:
        problems = super().violations()
        if 3 in self.doppler_schedule:
            problems.append("Doppler stage shift 3")
        if not 0 <= self.doppler_out_shift <= 8:
            problems.append("Doppler output shift out of range")
        for window in (self.cfar.range_window, self.cfar.doppler_window):
            try:
                window.check()
            except ValueError as error:
                problems.append(str(error))
        doppler_bins = self.ddm.folded_bins(self.loops) if self.ddm_enabled else self.loops
        if self.cfar.doppler_window.guard >= det.doppler_reach(doppler_bins):
            problems.append(ddm_model.REFUSE_GUARD)
        if self.azimuth_log_size not in angle.LOG_AZIMUTH_SIZES:
            problems.append("azimuth size out of range")
        if self.elevation_log_size not in angle.LOG_ELEVATION_SIZES:
            problems.append("elevation size out of range")
        for schedule, out_shift in ((self.azimuth_schedule, self.azimuth_out_shift),
                                    (self.elevation_schedule, self.elevation_out_shift)):
            if 3 in schedule:
                problems.append("angle stage shift 3")
            if not 0 <= out_shift <= 8:
                problems.append("angle output shift out of range")
        return problems


# ---------------------------------------------------------------------------
# Addresses


def element_addresses(profile, base) -> np.ndarray:
    """Return the byte address of every range cube element x[k, v, l]."""
    k = np.arange(profile.bin_count, dtype=np.int64)[:, None, None]
    v = np.arange(profile.channels, dtype=np.int64)[None, :, None]
    loop = np.arange(profile.loops, dtype=np.int64)[None, None, :]
    tile = (k // rp.TILE_BINS * profile.channels + v) * profile.loops + loop
    return base + tile * rp.TILE_BYTES + k % rp.TILE_BINS * rp.WORD_BYTES


def beat_addresses(profile, base) -> np.ndarray:
    """Return the address of the read beat that holds each element."""
    address = element_addresses(profile, base)
    return address - address % BEAT_BYTES


def read_bursts(profile, base) -> list[int]:
    """Return the burst addresses that the Doppler pass reads, 16 beats each."""
    span = profile.loops * rp.TILE_BYTES
    bursts = []
    for block in range(profile.tiles):
        for channel in range(profile.channels):
            start = base + (block * profile.channels + channel) * span
            bursts += range(start, start + span, READ_BURST_BEATS * BEAT_BYTES)
    return bursts


def doppler_address(profile, base, k, v, d):
    """Return the byte address of one range-Doppler element."""
    group = (k * profile.loops // DOPPLER_GROUP + d // DOPPLER_GROUP) * profile.channels + v
    return base + (group * DOPPLER_GROUP + d % DOPPLER_GROUP) * rp.WORD_BYTES


def list_base(profile, number: int) -> int:
    return profile.list_bases[number % LIST_BASES]


def place_range_cube(frame: rp.FrameResult, base: int) -> bool:
    """Move a modelled frame's range tiles to the cube at base, the cube of its descriptor slot.

    Returns True when the frame moved.
    """
    shift = base - frame.base
    if shift == 0:
        return False
    frame.words = {address + shift: word for address, word in frame.words.items()}
    frame.tiles = [address + shift for address in frame.tiles]
    frame.base = base
    return True


# ---------------------------------------------------------------------------
# Inputs of the Doppler pass


def range_cube(profile, base, image):
    """Read x[k, v, l] as signed I and Q from a memory image of 32-bit words."""
    words = np.asarray(image, dtype=np.int64)[element_addresses(profile, base) // rp.WORD_BYTES]
    cube_i = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    cube_q = ((words >> 16 & 0xFFFF) ^ 0x8000) - 0x8000
    return cube_i, cube_q


def chirp_map(frame: rp.FrameResult) -> np.ndarray:
    """Return the frame's chirp map, stored[t, l]."""
    profile = frame.profile
    stored = np.zeros((profile.tx_slots, profile.loops), dtype=bool)
    for fate in frame.stored:
        stored[fate.tx_slot, fate.loop] = True
    return stored


def pass_read_errors(profile, base, error_beats) -> int:
    """Return the failing beats that the Doppler pass reads, the unused beats of partial tiles included."""
    return sum(base <= beat < base + profile.cube_bytes() and (beat - base) % BEAT_BYTES == 0
               for beat in set(error_beats))


def read_mask(profile, base, error_beats) -> np.ndarray:
    """Return read_ok[k, v, l], clear where the beat had an error response."""
    failed = np.array(sorted(error_beats), dtype=np.int64)
    return ~np.isin(beat_addresses(profile, base), failed)


def doppler_output(formed_i, formed_q, schedule, out_shift: int):
    """Run every Doppler transform, returning outputs by bin d, overflow per transform and clamps."""
    loops = formed_i.shape[-1]
    re, im, overflow = fft.transform(formed_i, formed_q, schedule)

    # place stream position m at bin bitrev(m)
    natural = fft.bitrev(np.arange(loops, dtype=np.int64), loops.bit_length() - 1)
    bin_re = np.empty_like(re)
    bin_im = np.empty_like(im)
    bin_re[..., natural] = re
    bin_im[..., natural] = im
    out_i, out_q, clamped = reorder.convert(bin_re, bin_im, out_shift)
    return np.asarray(out_i, dtype=np.int64), np.asarray(out_q, dtype=np.int64), overflow.any(axis=-1), clamped


# ---------------------------------------------------------------------------
# Frame result


@dataclass
class PostResult:
    """Expected outputs of the post-processing of one frame."""

    number: int
    profile: FrameProfile
    chirps: np.ndarray
    read_ok: np.ndarray
    doppler_i: np.ndarray
    doppler_q: np.ndarray
    overflow: np.ndarray
    saturations: int
    value: np.ndarray
    detection: det.Detection
    records: list
    header: int
    flags: det.HeaderFlags
    # byte address of every range-Doppler word, and the 256-bit list beats
    words: dict = field(default_factory=dict)
    beats: dict = field(default_factory=dict)
    # angle pass: per-record results, gather bursts, pipeline figures and read-error beats
    angle: list = field(default_factory=list)
    gather_bursts: list = field(default_factory=list)
    angle_busy: tuple = (0, 0)
    angle_overflows: int = 0
    angle_saturations: int = 0
    angle_read_errors: int = 0
    # Doppler passes started since reset before this one, and the descriptor slot
    list_index: int | None = None
    slot: int = 0
    # DDM frames: acc(k, d) of the NCI and s* of every folded cell
    totals: np.ndarray | None = None
    rotation: np.ndarray | None = None

    @property
    def list_base(self) -> int:
        return list_base(self.profile, self.number if self.list_index is None else self.list_index)

    def record_addresses(self) -> list[int]:
        return [self.list_base + BEAT_BYTES * (1 + index) for index in range(len(self.records))]

    def reported(self) -> list[tuple[int, int]]:
        """Return (range bin, Doppler bin) of every record."""
        return [(record & 0xFFFF, record >> 16 & 0xFFFF) for record in self.records]


def angle_pass(profile: FrameProfile, records, doppler_i, doppler_q, angle_tables, gather_errors=(),
               frame_slot: int = 0):
    """Run the angle pass over the records of a detection table.

    angle_tables maps "calibration" and "array_map" to dicts of bank number to
    192 words. gather_errors holds beat addresses whose reads fail.
    Returns the per-record angle results.
    """
    calibration = angle_tables.get("calibration", {}).get(profile.calibration_bank)
    array_map = angle_tables.get("array_map", {}).get(profile.array_map_bank)
    if calibration is None or array_map is None:
        raise ValueError(f"calibration bank {profile.calibration_bank} or array-map bank "
                         f"{profile.array_map_bank} was never loaded")
    setup = profile.angle_setup(calibration, array_map, frame_slot)
    results = []
    for index, word in enumerate(records):
        gathered = setup.gather_from_cube(word, doppler_i, doppler_q, gather_errors)
        results.append(setup.detection(word, gathered, index))
    return setup, results


def post_process(frame: rp.FrameResult, image, doppler_tables, error_beats=(), write_error=False,
                 range_overflow=False, angle_tables=None, gather_errors=(), list_index=None, slot=0) -> PostResult:
    """Run the Doppler, detection, angle and list phases of a frame on a memory image.

    The angle pass runs when the profile sets angle_enable, on the tables in
    angle_tables (see angle_pass), with reads of the beats in gather_errors
    failing. list_index counts the Doppler passes started before this one
    and picks the list base; without it the frame number does, which is the
    same while every frame reaches its Doppler pass. slot is the frame's
    descriptor slot, given in the header.
    """
    profile = frame.profile
    if not profile.post_enable:
        raise ValueError(f"frame {frame.number} is range-only")
    loops = profile.loops

    # form the Doppler inputs
    cube_i, cube_q = range_cube(profile, frame.base, image)
    stored = chirp_map(frame)
    read_ok = read_mask(profile, frame.base, error_beats)
    table = doppler_tables.get(profile.doppler_window_bank)
    if profile.doppler_window_enable and table is None:
        raise ValueError(f"Doppler window bank {profile.doppler_window_bank} was never loaded")
    weights = det.doppler_weights(table, loops, profile.doppler_window_enable)
    formed_i, formed_q = det.doppler_input(cube_i, cube_q, weights, stored, profile.lanes, read_ok)

    # transform and place the range-Doppler cube
    out_i, out_q, overflow, clamped = doppler_output(formed_i, formed_q, list(profile.doppler_schedule),
                                                     profile.doppler_out_shift)
    words = {}
    for k in range(profile.bin_count):
        for v in range(profile.channels):
            for d in range(loops):
                words[doppler_address(profile, profile.doppler_cube_base, k, v, d)] = rp.pack_word(
                    int(out_i[k, v, d]), int(out_q[k, v, d]))

    # integrate, fold in a DDM frame, detect and list
    totals, rotation = None, None
    if profile.ddm_enabled:
        totals = det.integrate(out_i, out_q)
        value, rotation = ddm_model.fold_map(totals, profile.ddm)
        found = ddm_model.detect_ddm(value, rotation, profile.cfar, profile.ddm, loops)
    else:
        value = det.detection_map(out_i, out_q)
        found = det.detect(value, profile.cfar)
    records = det.records(found, profile.bin_start)

    # fill the angle fields
    angle_results, bursts = [], []
    busy = [0, 0]
    if profile.angle_enable:
        setup, angle_results = angle_pass(profile, records, out_i, out_q, angle_tables or {}, gather_errors)
        records = [result.word for result in angle_results]
        for result in angle_results:
            busy[result.pipeline] += result.busy_samples
            bursts += setup.gather(result.record).bursts
    angle_overflows = sum(result.overflows for result in angle_results)
    angle_read_errors = sum(beat in set(gather_errors) for address, length in bursts
                            for beat in range(address, address + length * BEAT_BYTES, BEAT_BYTES))
    flags = det.HeaderFlags(
        write_error=write_error,
        read_error=pass_read_errors(profile, frame.base, error_beats) > 0 or angle_read_errors > 0,
        dropped_chirps=frame.dropped,
        fft_overflow=bool(overflow.any()) or range_overflow or angle_overflows > 0,
        blanked=frame.blanked,
    )
    header = det.header(frame.number, len(records), found.overflow, flags) | slot << HEADER_SLOT_SHIFT
    base = list_base(profile, frame.number if list_index is None else list_index)
    beats = {base: header}
    for index, record in enumerate(records):
        beats[base + BEAT_BYTES * (1 + index)] = record
    return PostResult(
        number=frame.number,
        profile=profile,
        chirps=stored,
        read_ok=read_ok,
        doppler_i=out_i,
        doppler_q=out_q,
        overflow=overflow,
        saturations=int(clamped.sum()),
        value=value,
        detection=found,
        records=records,
        header=header,
        flags=flags,
        words=words,
        beats=beats,
        angle=angle_results,
        gather_bursts=bursts,
        angle_busy=tuple(busy),
        angle_overflows=angle_overflows,
        angle_saturations=sum(result.saturations for result in angle_results),
        angle_read_errors=angle_read_errors,
        list_index=list_index,
        slot=slot,
        totals=totals,
        rotation=rotation,
    )


def overlay_range(image, frame: rp.FrameResult, error_tiles=()):
    """Write a frame's range tiles into an image of 32-bit words, skipping failed tiles."""
    failed = set(error_tiles)
    for address, word in frame.words.items():
        tile = address - (address - frame.base) % rp.TILE_BYTES
        if tile not in failed:
            image[address // rp.WORD_BYTES] = word


def overlay_post(image, result: PostResult):
    """Write a frame's range-Doppler cube and list into an image of 32-bit words."""
    for address, word in result.words.items():
        image[address // rp.WORD_BYTES] = word
    for address, beat in result.beats.items():
        for index in range(BEAT_ELEMENTS):
            image[address // rp.WORD_BYTES + index] = beat >> (32 * index) & WORD_MASK


def unpack_header(word: int) -> dict:
    """Split a list header into its fields."""
    return {
        "frame": word & WORD_MASK,
        "count": word >> 32 & 0x1FFF,
        "overflow": word >> 48 & 1,
        "aborted": word >> 49 & 1,
        "write_error": word >> 50 & 1,
        "read_error": word >> 51 & 1,
        "ecc_double": word >> 52 & 1,
        "dropped": word >> 53 & 1,
        "fft_overflow": word >> 54 & 1,
        "blanked": word >> 55 & 1,
        "slot": word >> HEADER_SLOT_SHIFT & 3,
        "dropped_count": word >> 64 & WORD_MASK,
        "overflow_count": word >> 96 & WORD_MASK,
        "blanked_count": word >> 128 & WORD_MASK,
        "rest": word >> 160,
    }


def with_slot(header: int, slot: int) -> int:
    """Put the descriptor slot into bits 57:56 of a list header."""
    if not 0 <= slot < NUM_SLOTS:
        raise ValueError(f"descriptor slot {slot} out of range")
    return header & ~HEADER_SLOT_MASK | slot << HEADER_SLOT_SHIFT


def aborted_header(frame: rp.FrameResult, slot: int, fft_overflow: bool = False, read_error: bool = False,
                   write_error: bool = False) -> int:
    """Return the header of a frame aborted in post-processing: bit 49, count 0 and the frame's own flags."""
    flags = det.HeaderFlags(aborted=True, write_error=write_error, read_error=read_error,
                            dropped_chirps=frame.dropped, fft_overflow=fft_overflow, blanked=frame.blanked)
    return with_slot(det.header(frame.number, 0, 0, flags), slot)


def place_list(result: PostResult, slot: int, base: int) -> PostResult:
    """Give a frame's post-processing result its slot in the header and its list at base."""
    result.header = with_slot(result.header, slot)
    result.slot = slot
    beats = {base: result.header}
    for index, record in enumerate(result.records):
        beats[base + BEAT_BYTES * (1 + index)] = record
    result.beats = beats
    return result


# ---------------------------------------------------------------------------
# Descriptor slots


RANGE = "range"
WAITING = "waiting"
POST = "post"
DONE = "done"
ABORTED = "aborted"


# A fe_frame_start counts a phase as ended from this many cycles after the B handshake that ends it
# (Interface, section Requests that meet), so a handshake in the frame-start's own cycle is not yet seen.
PHASE_END_LAG = 1


def end_seen_from(response_cycle):
    """Return the first frame-start cycle that counts the phase ended by a B handshake at response_cycle."""
    return response_cycle + PHASE_END_LAG


class SlotRuleError(ValueError):
    """An event that the frame-level rule does not allow in the present state."""


@dataclass
class SlotFrame:
    """A taken frame and its phase."""

    number: int
    slot: int
    post_enable: bool
    phase: str = RANGE
    list_index: int | None = None


@dataclass
class SlotDecision:
    """Outcome of one frame-start: the slot taken, or None, and the waiting frame aborted, if any."""

    number: int
    slot: int | None
    victim: int | None = None

    @property
    def taken(self) -> bool:
        return self.slot is not None


class FrameSlots:
    """Descriptor slots, list bases, aborts and refusals of a run of frames.

    Give the events in the order a frame-start sees them. A phase end counts
    from end_seen_from() of its B handshake, and it and a Doppler start of
    the same cycle come before a frame-start of that cycle. A Doppler pass
    starts only when no frame is in post-processing, so a frame-start is
    refused only when two or three frames are in range processing.
    """

    def __init__(self):
        self.reset()

    @classmethod
    def holding(cls, frames):
        """Return a model whose slots hold the given live frames, to decide a frame-start seen from outside."""
        model = cls()
        for frame in frames:
            if model.slots[frame.slot] is not None:
                raise SlotRuleError(f"frames {model.slots[frame.slot].number} and {frame.number} both in slot "
                                    f"{frame.slot}")
            model.slots[frame.slot] = frame
            model.frames[frame.number] = frame
        return model

    def reset(self):
        self.slots: list[SlotFrame | None] = [None] * NUM_SLOTS
        self.frames: dict[int, SlotFrame] = {}
        self.decisions: dict[int, SlotDecision] = {}
        self.refused: list[int] = []
        self.aborted: list[int] = []
        self.completed: list[int] = []
        self.doppler_starts = 0
        self.frames_done = 0
        self.frames_aborted = 0
        self.aborted_frame = 0
        self.irq_status = 0

    def phase(self, number) -> str | None:
        frame = self.frames.get(number)
        return None if frame is None else frame.phase

    def in_phase(self, phase) -> list[int]:
        """Return the live frames in a phase, oldest first."""
        return sorted(frame.number for frame in self.slots if frame is not None and frame.phase == phase)

    def waiting(self) -> list[int]:
        """Return the waiting frames, oldest first."""
        return self.in_phase(WAITING)

    def can_start(self) -> int | None:
        """Return the frame whose Doppler pass may start now, or None."""
        waiting = self.waiting()
        if not waiting or self.in_phase(POST):
            return None
        return waiting[0]

    def decide(self, number, started=()) -> SlotDecision:
        """Return the outcome of a frame-start, with the frames in started taken as already in their Doppler pass."""
        for frame in started:
            if frame != self.can_start():
                raise SlotRuleError(f"frame {frame} cannot start its Doppler pass: waiting {self.waiting()}, in "
                                    f"post-processing {self.in_phase(POST)}")
        free = [slot for slot, frame in enumerate(self.slots) if frame is None]
        if free:
            return SlotDecision(number, free[0])
        waiting = [frame for frame in self.waiting() if frame not in started]
        if waiting:
            victim = self.frames[waiting[0]]
            return SlotDecision(number, victim.slot, victim.number)
        return SlotDecision(number, None)

    def frame_start(self, number, post_enable=True, decision=None) -> SlotDecision:
        """Apply a frame-start, by the rule or as the given decision."""
        decision = decision or self.decide(number)
        if decision.victim is not None:
            victim = self._live(decision.victim, WAITING)
            victim.phase = ABORTED
            self.slots[victim.slot] = None
            self.aborted.append(victim.number)
            self.frames_aborted += 1
            self.aborted_frame = victim.number
            self.irq_status |= rp.IRQ_FRAME_OVERRUN
        if decision.taken:
            if self.slots[decision.slot] is not None:
                raise SlotRuleError(f"frame {number} given slot {decision.slot}, held by frame "
                                    f"{self.slots[decision.slot].number}")
            frame = SlotFrame(number, decision.slot, post_enable)
            self.frames[number] = frame
            self.slots[decision.slot] = frame
        else:
            self.refused.append(number)
        self.decisions[number] = decision
        return decision

    def range_end(self, number):
        """Every range write of the frame has its response: it waits, or is done when range-only."""
        frame = self._live(number, RANGE)
        if frame.post_enable:
            frame.phase = WAITING
        else:
            self._done(frame)

    def doppler_start(self, number) -> int:
        """Start the Doppler pass of the oldest waiting frame and return its list base index."""
        frame = self._live(number, WAITING)
        oldest = self.waiting()[0]
        if oldest != number:
            raise SlotRuleError(f"frame {number} starts its Doppler pass while frame {oldest} waits longer")
        busy = self.in_phase(POST)
        if busy:
            raise SlotRuleError(f"frame {number} starts its Doppler pass while frame {busy[0]} is in post-processing")
        frame.phase = POST
        frame.list_index = self.doppler_starts % LIST_BASES
        self.doppler_starts += 1
        return frame.list_index

    def post_end(self, number):
        """The frame's list header has its write response."""
        self._done(self._live(number, POST))

    def _live(self, number, phase) -> SlotFrame:
        frame = self.frames.get(number)
        if frame is None or frame.phase != phase:
            raise SlotRuleError(f"frame {number} is {self.phase(number) or 'not taken'}, not {phase}")
        return frame

    def _done(self, frame: SlotFrame):
        frame.phase = DONE
        self.slots[frame.slot] = None
        self.completed.append(frame.number)
        self.frames_done += 1
        self.irq_status |= rp.IRQ_FRAME_DONE


@dataclass
class SlotChoice:
    """Slot taken by one frame-start, and the slots that the observed timing leaves open."""

    number: int
    slot: int | None
    candidates: tuple = ()
    held: tuple = ()

    @property
    def ambiguous(self) -> bool:
        return len(self.candidates) > 1


class SlotReplay:
    """FrameSlots run on the frame-starts and on the cycles at which frames were seen done.

    release(number) gives the cycle at which a frame was seen done, or None
    while it is live. Only that end is seen, so a frame stays in range
    processing here until then and runs through its remaining phases at once.
    The frame-start that aborts a waiting frame names it. A frame seen done
    within margin cycles of a frame-start may have ended on either side of
    the decision, because the bus model does not give the B handshake to the
    cycle, so every slot that the rule gives for one of those orders is a
    candidate.
    """

    def __init__(self, release, margin):
        self.release = release
        self.margin = margin
        self.slots = FrameSlots()
        self.errors: list[str] = []

    def frame_start(self, number, start, post_enable=True, slot=None, victim=None, pick=None) -> SlotChoice:
        """Decide and apply a frame-start at cycle start.

        slot and victim give an outcome seen elsewhere, which is applied and
        checked against the slots held. Without slot the rule decides, and
        pick(candidates) may choose among several slots, or return None.
        """
        certain, steps = self._seen_done(start, victim)
        for frame in certain:
            self._finish(frame)

        # Apply an outcome seen elsewhere
        if slot is not None:
            holder = self.slots.slots[slot]
            if holder is not None and holder.number != victim:
                for count, step in enumerate(steps):
                    if holder.number in step:
                        for frame in (frame for step in steps[:count + 1] for frame in step):
                            self._finish(frame)
                        break
            held = self._held()
            self._wait(victim)
            self._apply(number, post_enable, SlotDecision(number, slot, victim))
            return SlotChoice(number, slot, (slot,), held)

        # Decide once for each order of the frames seen done near the frame-start
        self._wait(victim)
        held = self._held()
        outcomes = []
        for count in range(len(steps) + 1):
            trial = copy.deepcopy(self.slots)
            for frame in (frame for step in steps[:count] for frame in step):
                self._finish(frame, trial)
            outcomes.append(trial.decide(number))
        candidates = tuple(sorted({outcome.slot for outcome in outcomes if outcome.taken}))
        chosen = candidates[0] if candidates else None
        if len(candidates) > 1 and pick is not None:
            picked = pick(candidates)
            chosen = picked if picked in candidates else chosen
        count = next((count for count, outcome in enumerate(outcomes) if outcome.slot == chosen), 0)
        for frame in (frame for step in steps[:count] for frame in step):
            self._finish(frame)
        self._apply(number, post_enable, outcomes[count])
        return SlotChoice(number, chosen, candidates, held)

    def drain(self):
        """End every frame after the last frame-start, so each frame with post-processing has its list base.

        Frames seen done end in the order seen, and the others in the order
        the rule runs them.
        """
        certain, steps = self._seen_done(None, None)
        for frame in certain + [frame for step in steps for frame in step]:
            self._finish(frame)
        model = self.slots
        for frame in model.in_phase(RANGE):
            self._step(model, model.range_end, frame)
        while model.can_start() is not None:
            frame = model.can_start()
            self._step(model, model.doppler_start, frame)
            self._step(model, model.post_end, frame)

    def _seen_done(self, start, victim):
        """Return the live frames seen done well before start, and those near it grouped by cycle, in order."""
        certain, near = [], {}
        for frame in self.slots.in_phase(RANGE):
            done = None if frame == victim else self.release(frame)
            if done is None or (start is not None and done > start + self.margin):
                continue
            if start is None or done < start - self.margin:
                certain.append((done, frame))
            else:
                near.setdefault(done, []).append(frame)
        return [frame for _, frame in sorted(certain)], [sorted(near[done]) for done in sorted(near)]

    def _held(self):
        return tuple(slot for slot, frame in enumerate(self.slots.slots) if frame is not None)

    def _wait(self, victim):
        if victim is not None and self.slots.phase(victim) == RANGE:
            self._step(self.slots, self.slots.range_end, victim)

    def _finish(self, number, model=None):
        """Run a frame seen done through its remaining phases."""
        model = model or self.slots
        self._step(model, model.range_end, number)
        if model.frames[number].post_enable:
            self._step(model, model.doppler_start, number)
            self._step(model, model.post_end, number)

    def _apply(self, number, post_enable, decision):
        try:
            self.slots.frame_start(number, post_enable, decision)
        except SlotRuleError as error:
            self.errors.append(f"frame-start {number}: {error}")

    def _step(self, model, event, number):
        try:
            event(number)
        except SlotRuleError as error:
            if model is self.slots:
                self.errors.append(f"frame {number}: {error}")
