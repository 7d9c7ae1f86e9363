"""Range path model: front-end chirps to range-cube memory"""

import os
from dataclasses import dataclass, field, replace

from . import ddm as ddm_model
from . import ingest
from .reorder import JOB_RANGE, Descriptor, transform_output

TILE_BINS = 16
TILE_BYTES = 64
WORD_BYTES = 4
PARTIAL_TILE_BINS = 8
CUBE_BASES = 3
BASE_ALIGN = 1 << 12
CHIRP_HALF_SAMPLES = 16384
MAX_RANGE_ELEMENTS = 65536

# Sizes of the build under test, mrs_top defaults unless the testbench that
# built a reduced block sets them in the environment
FFT_LOG_MAX_SIZE = int(os.environ.get("FFT_LOG_MAX_SIZE", "12"))
ANGLE_LOG_MAX_AZIMUTH = int(os.environ.get("ANGLE_LOG_MAX_AZIMUTH", "8"))
LOG_MIN_SIZE = 3
MIN_LOG_LOOPS = 4
LOOP_LOG_LIMIT = 9
MIN_BIN_COUNT = 8
BIN_COUNT_STEP = 8

# Register addresses
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_COMMIT = 0x00C
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_BANK_BUSY = 0x01C
REG_ERR_INJECT = 0x020
REG_FRAME_NUMBER = 0x024
REG_LANE_MASK = 0x100
REG_CHIRP_PROFILE = 0x104
REG_RANGE_BINS = 0x108
REG_GROUP = 0x10C
REG_RANGE_SCHEDULE = 0x110
REG_INGEST_CTRL = 0x120
REG_TABLE_SELECT = 0x124
REG_FRAME_CTRL = 0x144
REG_RANGE_CUBE_BASE = (0x150, 0x158, 0x160)
REG_CHIRPS_STORED = 0x200
REG_CHIRPS_DROPPED = 0x204
REG_DROP_CAUSE = 0x208
REG_EXTRA_SAMPLES = 0x20C
REG_EXTRA_CHIRPS = 0x210
REG_AXI_WRITE_ERRORS = 0x214
REG_FIRST_WRITE_ERROR_LO = 0x21C
REG_FIRST_WRITE_ERROR_HI = 0x220
REG_FFT_OVERFLOWS = 0x234
REG_OUTPUT_SATURATIONS = 0x238
REG_FRAMES_DONE = 0x23C
REG_CONFIG_ERRORS = 0x244
REG_BUSY_CYCLES_0 = 0x24C
REG_BUSY_CYCLES_1 = 0x250
REG_BLANKED_SAMPLES = 0x254

CTRL_ENABLE = 1 << 0
CTRL_END_FRAME = 1 << 8

# Interrupt bits
IRQ_FRAME_DONE = 1 << 0
IRQ_CHIRP_DROP = 1 << 1
IRQ_AXI_WRITE_ERROR = 1 << 2
IRQ_AXI_READ_ERROR = 1 << 3
IRQ_ECC_DOUBLE = 1 << 4
IRQ_LIST_OVERFLOW = 1 << 5
IRQ_FRAME_OVERRUN = 1 << 6
IRQ_CONFIG_ERROR = 1 << 7
IRQ_ECC_SINGLE = 1 << 8
IRQ_FFT_OVERFLOW = 1 << 9
IRQ_EXTRA_SAMPLES = 1 << 10


@dataclass
class Profile:
    """Range fields of the shadowed profile, reset values by default."""

    lane_mask: int = 0x000F
    log_size: int = 8
    tx_slots: int = 3
    log_loops: int = 4
    bin_start: int = 0
    bin_count: int = 256
    group_chirps: int = 16
    group_count: int = 3
    range_schedule: tuple = (0, 0, 0, 0, 0, 0, 0)
    range_out_shift: int = 8
    dc_enable: bool = True
    range_window_enable: bool = True
    doppler_window_enable: bool = True
    blank_enable: bool = False
    blank_threshold: int = 0
    range_window_bank: int = 0
    post_enable: bool = True
    range_cube_bases: tuple = (0, 0, 0)
    # None leaves the DDM registers alone, TDM from reset
    ddm: ddm_model.DdmProfile | None = None

    @property
    def ddm_enabled(self) -> bool:
        return self.ddm is not None and self.ddm.enable

    def descriptor(self) -> "Profile":
        """Return the profile that a taken set gives the frame, one TX slot in a DDM frame."""
        return replace(self, tx_slots=1) if self.ddm_enabled else replace(self)

    @property
    def points(self) -> int:
        return 1 << self.log_size

    @property
    def loops(self) -> int:
        return 1 << self.log_loops

    @property
    def lanes(self) -> int:
        return bin(self.lane_mask).count("1")

    @property
    def channels(self) -> int:
        return self.tx_slots * self.lanes

    @property
    def positions(self) -> int:
        return self.tx_slots * self.loops

    @property
    def tiles(self) -> int:
        """Return the tiles of one range transform, a partial last tile included."""
        return -(-self.bin_count // TILE_BINS)

    @property
    def partial_tile(self) -> bool:
        return self.bin_count % TILE_BINS == PARTIAL_TILE_BINS

    def cube_bytes(self) -> int:
        """Return the span of one range cube, whole tiles."""
        return self.tiles * TILE_BINS * self.channels * self.loops * WORD_BYTES

    def doppler_cube_bytes(self) -> int:
        """Return the span of the range-Doppler cube."""
        return self.bin_count * self.channels * self.loops * WORD_BYTES

    def registers(self) -> list[tuple[int, int]]:
        """Return the shadow register writes that set this profile."""
        schedule = 0
        for stage, shift in enumerate(self.range_schedule):
            schedule |= shift << (2 * stage)
        schedule |= self.range_out_shift << 16
        ingest_ctrl = (
            int(self.dc_enable)
            | int(self.range_window_enable) << 1
            | int(self.doppler_window_enable) << 2
            | int(self.blank_enable) << 3
            | self.blank_threshold << 16
        )
        writes = [
            (REG_LANE_MASK, self.lane_mask),
            (REG_CHIRP_PROFILE, self.log_size | self.tx_slots << 4 | self.log_loops << 8),
            (REG_RANGE_BINS, self.bin_start | self.bin_count << 16),
            (REG_GROUP, self.group_chirps | self.group_count << 16),
            (REG_RANGE_SCHEDULE, schedule),
            (REG_INGEST_CTRL, ingest_ctrl),
            (REG_TABLE_SELECT, self.range_window_bank),
            (REG_FRAME_CTRL, int(self.post_enable)),
        ]
        for address, base in zip(REG_RANGE_CUBE_BASE, self.range_cube_bases):
            writes.append((address, base & 0xFFFF_F000))
            writes.append((address + 4, base >> 32))
        if self.ddm is not None:
            writes += self.ddm.registers()
        return writes

    def violations(self, fft_log_max_size: int | None = None) -> list[str]:
        """Return the limits of the commit check that this profile breaks, on a build
        with the given largest transform (FFT_LOG_MAX_SIZE when None)."""
        log_max = FFT_LOG_MAX_SIZE if fft_log_max_size is None else fft_log_max_size
        problems = []
        lanes, points, loops = self.lanes, self.points, self.loops

        # A DDM set is checked with T = 1, its own K x L rule and the DDM rules.
        tx_slots = 1 if self.ddm_enabled else self.tx_slots
        if self.lane_mask == 0:
            problems.append("lane mask is 0")
        if not LOG_MIN_SIZE <= self.log_size <= log_max:
            problems.append("range size out of range")
        if not 1 <= tx_slots <= 12:
            problems.append("TX slots out of range")
        if not MIN_LOG_LOOPS <= self.log_loops <= min(LOOP_LOG_LIMIT, log_max):
            problems.append("loops out of range")
        if not MIN_BIN_COUNT <= self.bin_count <= 1 << log_max or self.bin_count % BIN_COUNT_STEP:
            problems.append("bin count out of range")
        if not 0 <= self.blank_threshold <= 0xFFFF:
            problems.append("blank threshold out of range")
        if not 0 <= self.range_out_shift <= 8:
            problems.append("output shift out of range")
        if lanes * points > CHIRP_HALF_SAMPLES:
            problems.append("R x N exceeds a half")
        if self.group_chirps == 0 or self.group_chirps * lanes * points > CHIRP_HALF_SAMPLES:
            problems.append("group does not fit a half")
        if not self.ddm_enabled and self.group_chirps * self.group_count != tx_slots * loops:
            problems.append("G x GROUP_COUNT differs from T x L")
        if self.bin_start + self.bin_count > points:
            problems.append("bin window exceeds N")
        if not self.ddm_enabled and self.bin_count * loops > MAX_RANGE_ELEMENTS:
            problems.append("K x L exceeds 65,536")
        if 3 in self.range_schedule:
            problems.append("stage shift 3")
        if self.ddm_enabled:
            problems += ddm_model.ddm_refusals(self.ddm, self.log_loops, self.bin_count, None, self.group_chirps,
                                               self.group_count)
        return problems


def reset_registers(fft_log_max_size: int | None = None, angle_log_max_azimuth: int | None = None) -> dict:
    """Return the reset value of every shadow register by address. A size above
    the largest of the build resets to that largest size."""
    log_max = FFT_LOG_MAX_SIZE if fft_log_max_size is None else fft_log_max_size
    azimuth_max = ANGLE_LOG_MAX_AZIMUTH if angle_log_max_azimuth is None else angle_log_max_azimuth
    range_log = min(8, log_max)
    azimuth_log = min(6, azimuth_max, log_max)
    registers = {
        REG_LANE_MASK: 0x0000_000F,
        REG_CHIRP_PROFILE: 0x0000_0430 | range_log,
        REG_RANGE_BINS: (1 << range_log) << 16,
        REG_GROUP: 0x0003_0010,
        REG_RANGE_SCHEDULE: 0x0008_0000,
        0x114: 0x0008_0000,
        0x118: 0x0008_0000,
        0x11C: 0x0008_0000,
        REG_INGEST_CTRL: 0x0000_0001,
        REG_TABLE_SELECT: 0,
        0x128: 0x0000_0002,
        0x12C: 0x0008_0208,
        0x130: 0x0000_0300,
        0x134: 0x0008_0208,
        0x138: 0x0000_0300,
        0x13C: 0x0000_0300 | azimuth_log << 4,
        0x140: 0,
        REG_FRAME_CTRL: 0x0000_0001,
    }
    registers.update({address: 0 for address in range(0x150, 0x180, 4)})
    registers.update({ddm_model.REG_DDM_CTRL: ddm_model.CTRL_RESET, ddm_model.REG_DDM_BANDS_LO: 0,
                      ddm_model.REG_DDM_BANDS_HI: 0})
    return registers


def largest_group(profile: Profile) -> int:
    """Return the largest G that divides T x L and fits a half."""
    best = 0
    for chirps in range(1, profile.positions + 1):
        if profile.positions % chirps == 0 and chirps * profile.lanes * profile.points <= CHIRP_HALF_SAMPLES:
            best = chirps
    return best


def tile_address(profile: Profile, base: int, kept_bin: int, channel: int, loop: int) -> int:
    """Return the byte address of one kept bin in the range cube."""
    tile = (kept_bin // TILE_BINS * profile.channels + channel) * profile.loops + loop
    return base + tile * TILE_BYTES + kept_bin % TILE_BINS * WORD_BYTES


def pack_word(i: int, q: int) -> int:
    return (q & 0xFFFF) << 16 | (i & 0xFFFF)


@dataclass
class FrameResult:
    """Expected effect of one frame."""

    number: int
    profile: Profile
    base: int
    fates: list = field(default_factory=list)
    missing: int = 0
    blanked: int = 0
    # False for a frame-start that found no descriptor slot
    taken: bool = True
    # byte address of every 32-bit word written, and the tiles in write order
    words: dict = field(default_factory=dict)
    tiles: list = field(default_factory=list)

    @property
    def stored(self) -> list:
        return [fate for fate in self.fates if fate.stored]

    @property
    def dropped(self) -> int:
        return sum(not fate.stored for fate in self.fates) + self.missing


class RangePathModel:
    """Expected range cubes, counters and interrupt bits of a stream of front-end events.

    Call the methods in the order in which the events reach the block. Window
    tables are given per bank as lists of 2,048 coefficients.
    """

    def __init__(self, tables=None, lanes: int = ingest.NUM_LANES):
        self.tables = tables if tables is not None else {}
        self.ingest = ingest.IngestModel(lanes)
        self.reset()

    def reset(self):
        self.ingest.reset()
        self.profile = Profile()
        self.pending = None
        self.frame_count = 0
        self.frames: list[FrameResult] = []
        self.current: FrameResult | None = None
        self.position = 0
        self.irq_status = 0
        self.counters = {
            "chirps_stored": 0,
            "chirps_dropped": 0,
            "drop_cause": 0,
            "extra_samples": 0,
            "extra_chirps": 0,
            "fft_overflows": 0,
            "output_saturations": 0,
            "config_errors": 0,
            "frames_done": 0,
            "busy_cycles": 0,
            "blanked_samples": 0,
        }

    # shadow set

    def commit(self, profile: Profile):
        """Set COMMIT after writing the shadow registers of a profile."""
        self.pending = replace(profile)

    def shadow_write(self):
        """A write to a shadow register clears a pending commit."""
        self.pending = None

    # front-end events

    def frame_start(self, taken: bool = True) -> FrameResult:
        """Start a frame; taken is False when the block has no free descriptor slot for it."""
        self._end_frame()
        if taken and self.pending is not None:
            if self.pending.violations():
                self.counters["config_errors"] += 1
                self.irq_status |= IRQ_CONFIG_ERROR
            else:
                self.profile = self.pending.descriptor()
            self.pending = None
        number = self.frame_count
        self.frame_count += 1
        base = self.profile.range_cube_bases[number % CUBE_BASES]
        self.current = FrameResult(number=number, profile=self.profile, base=base, taken=taken)
        self.frames.append(self.current)
        self.position = 0
        return self.current

    def chirp(self, chirp: ingest.Chirp, no_buffer: bool = False) -> ingest.ChirpFate | None:
        """Take one chirp; return its fate, or None when it is ignored."""
        frame = self.current
        if frame is None or (frame.taken and self.position >= frame.profile.positions):
            self.counters["extra_chirps"] += 1
            self.counters["extra_samples"] += chirp.valids
            self.irq_status |= IRQ_EXTRA_SAMPLES
            return None
        profile = frame.profile
        table = self.tables.get(profile.range_window_bank)
        if profile.range_window_enable and table is None:
            raise ValueError(f"range window bank {profile.range_window_bank} was never loaded")
        # Drop every chirp of a frame without a slot, whatever its position
        fate = self.ingest.take(chirp, self.position, profile, table, no_buffer or not frame.taken)
        self.position += 1
        frame.fates.append(fate)
        frame.blanked += fate.blanked
        self.counters["blanked_samples"] += fate.blanked

        if fate.extra_samples > 0:
            self.counters["extra_samples"] += fate.extra_samples
            self.irq_status |= IRQ_EXTRA_SAMPLES
        if fate.stored:
            self.counters["chirps_stored"] += 1
            self._store(frame, fate)
        else:
            self._drop(fate.causes)
        if frame.taken and self.position == profile.positions:
            self._end_frame()
        return fate

    def stray_valids(self, count: int = 1):
        """Valids of no chirp that no chirp event carries, such as those before the first chirp-start of a frame."""
        if count:
            self.counters["extra_samples"] += count
            self.irq_status |= IRQ_EXTRA_SAMPLES

    def end_frame(self):
        """CTRL.END_FRAME."""
        self._end_frame()

    # internals

    def _drop(self, causes, count: int = 1):
        self.counters["chirps_dropped"] += count
        for cause in causes:
            self.counters["drop_cause"] |= 1 << cause
        self.irq_status |= IRQ_CHIRP_DROP

    def _end_frame(self):
        frame = self.current
        if frame is None:
            return
        self.current = None
        if not frame.taken:
            return
        missing = frame.profile.positions - self.position
        if missing:
            frame.missing = missing
            self._drop({ingest.CAUSE_MISSING}, missing)
        if not frame.profile.post_enable:
            self.counters["frames_done"] += 1
            self.irq_status |= IRQ_FRAME_DONE

    def _store(self, frame: FrameResult, fate: ingest.ChirpFate):
        profile = frame.profile
        desc = Descriptor(
            job=JOB_RANGE,
            frame=0,
            out_shift=profile.range_out_shift,
            bin_start=profile.bin_start,
            bin_count=profile.bin_count,
        )
        schedule = list(profile.range_schedule)
        for rank in range(profile.lanes):
            channel = fate.tx_slot * profile.lanes + rank
            samples, saturated = transform_output(fate.y_i[rank], fate.y_q[rank], schedule, desc)
            self.counters["output_saturations"] += saturated
            self.counters["busy_cycles"] += profile.points
            if samples[0].overflow:
                self.counters["fft_overflows"] += 1
                self.irq_status |= IRQ_FFT_OVERFLOW
            for kept, sample in enumerate(samples):
                address = tile_address(profile, frame.base, kept, channel, fate.loop)
                frame.words[address] = pack_word(sample.i, sample.q)
                if kept % TILE_BINS == 0:
                    frame.tiles.append(address)

            # Write zeros into the second beat of a partial last tile
            if profile.partial_tile:
                for kept in range(profile.bin_count, profile.bin_count + TILE_BINS - PARTIAL_TILE_BINS):
                    frame.words[tile_address(profile, frame.base, kept, channel, fate.loop)] = 0

