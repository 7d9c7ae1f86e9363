"""Sequencer frame flow: reset profile, pass order, slot rule at frame-starts, ABORT_POST, busy banks, list header,
the map of DDM frames and the stage shifts in the FFT input tags"""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout

from mrs_model import frame as fp
from mrs_model import range_path as rp
from unit_bench import start_in_reset

CLOCK_NS = 10
LOOPS = 8
BINS = 2
AZIMUTH = 8
ELEVATION = 4
DETECTIONS = 3
JOB_AZIMUTH, JOB_ELEVATION = 2, 3
CALIBRATION_BUSY = 8
ARRAY_MAP_BUSY = 12
WATCHDOG_CYCLES = 40_000

# Frame-start arguments of a frame with post-processing and no angle pass
PLAIN = {"post": 1, "angle": 0, "calibration_bank": 1, "array_map_bank": 1}

# Cycles the stand-in angle unit waits for the frame to reach its angle phase
ANGLE_ENTRY_CYCLES = 8

# BANK_BUSY offsets of the range and Doppler window banks
RANGE_WINDOW_BUSY = 0
DOPPLER_WINDOW_BUSY = 4

# Fields of frame_desc_t in mrs_pkg, the most significant first
BASE_BITS = 52
CFAR_WINDOW_FIELDS = (("train", 6), ("guard", 4), ("rank", 7), ("offset", 16))
DESCRIPTOR_FIELDS = (
    ("lane_mask", 16), ("rx_count", 5), ("tx_slots", 4), ("channel_count", 8), ("log_loops", 4),
    ("range_size", 4), ("bin_start", 12), ("bin_count", 13), ("group_chirps", 12), ("group_count", 13),
    ("range_schedule", 14), ("doppler_schedule", 14), ("azimuth_schedule", 14), ("elevation_schedule", 14),
    ("range_out_shift", 4), ("doppler_out_shift", 4), ("azimuth_out_shift", 4), ("elevation_out_shift", 4),
    ("dc_enable", 1), ("range_window_enable", 1), ("doppler_window_enable", 1), ("blank_enable", 1),
    ("blank_threshold", 16), ("range_window_bank", 1), ("doppler_window_bank", 2), ("calibration_bank", 2),
    ("array_map_bank", 2), ("cfar_mode", 1), ("cfar_doppler_enable", 1),
    *((f"cfar_range_{name}", width) for name, width in CFAR_WINDOW_FIELDS),
    *((f"cfar_doppler_{name}", width) for name, width in CFAR_WINDOW_FIELDS),
    ("azimuth_size", 4), ("elevation_size", 4), ("angle_enable", 1), ("phase_step", 24), ("post_enable", 1),
    ("range_cube_base_0", BASE_BITS), ("range_cube_base_1", BASE_BITS), ("range_cube_base_2", BASE_BITS),
    ("doppler_cube_base", BASE_BITS), ("list_base_0", BASE_BITS), ("list_base_1", BASE_BITS),
    ("ddm_enable", 1), ("ddm_log_bands", 3), ("ddm_tx_count", 4), ("ddm_bands", 48),
)

# Stage shifts S0 to S6 of the schedule registers the testbench offers unless a test sets its own
SCHEDULE_JOBS = ("range", "doppler", "azimuth", "elevation")
DEFAULT_SCHEDULES = {"range": 0x0000, "doppler": 0x0011, "azimuth": 0x0155, "elevation": 0x02AA}

# Full chain of 4,096 points with positions S0 to S6, and the samples of each job in one frame of the stand-ins
CHAIN_LOG_SIZE = 12
CHAIN_POSITIONS = 7
RANGE_SIZE = 8
FRAME_SAMPLES = {"range": LOOPS * RANGE_SIZE, "doppler": BINS * LOOPS, "azimuth": DETECTIONS * AZIMUTH,
                 "elevation": DETECTIONS * ELEVATION}

# DDM registers, Interface, Registers
REG_DDM_CTRL = 0x180
REG_DDM_BANDS_LO = 0x184
REG_DDM_BANDS_HI = 0x188
DDM_CTRL_RESET = 0x0000_0120
DESCRIPTOR_WIDTH = sum(width for _, width in DESCRIPTOR_FIELDS)


def field(word, low, width):
    return word >> low & ((1 << width) - 1)


def decode_descriptor(word):
    fields = {}
    low = DESCRIPTOR_WIDTH
    for name, width in DESCRIPTOR_FIELDS:
        low -= width
        fields[name] = field(word, low, width)
    return fields


def profile_of_registers(registers):
    """Return the descriptor fields that a set of shadow register values gives, by the register map."""
    lane_mask = field(registers[rp.REG_LANE_MASK], 0, 16)
    chirp = registers[rp.REG_CHIRP_PROFILE]
    lanes = bin(lane_mask).count("1")
    profile = {
        "lane_mask": lane_mask,
        "rx_count": lanes,
        "tx_slots": field(chirp, 4, 4),
        "channel_count": field(chirp, 4, 4) * lanes,
        "log_loops": field(chirp, 8, 4),
        "range_size": field(chirp, 0, 4),
        "bin_start": field(registers[rp.REG_RANGE_BINS], 0, 12),
        "bin_count": field(registers[rp.REG_RANGE_BINS], 16, 13),
        "group_chirps": field(registers[rp.REG_GROUP], 0, 12),
        "group_count": field(registers[rp.REG_GROUP], 16, 13),
    }
    for name, address in (("range", rp.REG_RANGE_SCHEDULE), ("doppler", fp.REG_DOPPLER_SCHEDULE),
                          ("azimuth", fp.REG_AZIMUTH_SCHEDULE), ("elevation", fp.REG_ELEVATION_SCHEDULE)):
        profile[f"{name}_schedule"] = field(registers[address], 0, 14)
        profile[f"{name}_out_shift"] = field(registers[address], 16, 4)
    ingest_ctrl = registers[rp.REG_INGEST_CTRL]
    table_select = registers[rp.REG_TABLE_SELECT]
    cfar_ctrl = registers[fp.REG_CFAR_CTRL]
    angle_ctrl = registers[fp.REG_ANGLE_CTRL]
    profile.update({
        "dc_enable": field(ingest_ctrl, 0, 1),
        "range_window_enable": field(ingest_ctrl, 1, 1),
        "doppler_window_enable": field(ingest_ctrl, 2, 1),
        "blank_enable": field(ingest_ctrl, 3, 1),
        "blank_threshold": field(ingest_ctrl, 16, 16),
        "range_window_bank": field(table_select, 0, 1),
        "doppler_window_bank": field(table_select, 4, 2),
        "calibration_bank": field(table_select, 8, 2),
        "array_map_bank": field(table_select, 12, 2),
        "cfar_mode": field(cfar_ctrl, 0, 1),
        "cfar_doppler_enable": field(cfar_ctrl, 1, 1),
        "azimuth_size": field(angle_ctrl, 4, 4),
        "elevation_size": field(angle_ctrl, 8, 4),
        "angle_enable": field(angle_ctrl, 0, 1),
        "phase_step": field(registers[fp.REG_PHASE_STEP], 0, 24),
        "post_enable": field(registers[rp.REG_FRAME_CTRL], 0, 1),
    })
    for name, window, offset in (("range", fp.REG_CFAR_RANGE_WINDOW, fp.REG_CFAR_RANGE_OFFSET),
                                 ("doppler", fp.REG_CFAR_DOPPLER_WINDOW, fp.REG_CFAR_DOPPLER_OFFSET)):
        profile[f"cfar_{name}_train"] = field(registers[window], 0, 6)
        profile[f"cfar_{name}_guard"] = field(registers[window], 8, 4)
        profile[f"cfar_{name}_rank"] = field(registers[window], 16, 7)
        profile[f"cfar_{name}_offset"] = field(registers[offset], 0, 16)
    bases = (("range_cube_base_0", rp.REG_RANGE_CUBE_BASE[0]), ("range_cube_base_1", rp.REG_RANGE_CUBE_BASE[1]),
             ("range_cube_base_2", rp.REG_RANGE_CUBE_BASE[2]), ("doppler_cube_base", fp.REG_DOPPLER_CUBE_BASE),
             ("list_base_0", fp.REG_LIST_BASE[0]), ("list_base_1", fp.REG_LIST_BASE[1]))
    for name, address in bases:
        profile[name] = field(registers[address], 12, 20) | registers[address + 4] << 20
    ddm_ctrl = registers.get(REG_DDM_CTRL, DDM_CTRL_RESET)
    profile.update({
        "ddm_enable": field(ddm_ctrl, 0, 1),
        "ddm_log_bands": field(ddm_ctrl, 4, 3),
        "ddm_tx_count": field(ddm_ctrl, 8, 4),
        "ddm_bands": registers.get(REG_DDM_BANDS_LO, 0) | field(registers.get(REG_DDM_BANDS_HI, 0), 0, 16) << 32,
    })
    if profile["ddm_enable"]:
        profile["tx_slots"] = 1
        profile["channel_count"] = lanes
    return profile


def header_of(number, slot, aborted=False, blanked_count=0):
    """Return the decoded list header that the stand-ins expect of a frame."""
    return {"number": number, "count": 0 if aborted else DETECTIONS, "aborted": int(aborted),
            "blanked": int(blanked_count > 0), "blanked_count": blanked_count, "slot": slot}


def decode_header(word):
    return {
        "number": field(word, 0, 32),
        "count": field(word, 32, 13),
        "aborted": field(word, 49, 1),
        "blanked": field(word, 55, 1),
        "slot": field(word, 56, 2),
        "blanked_count": field(word, 128, 32),
    }


class Partners:
    """Stand-ins for the ingest, the Doppler reader, CFAR, peak grouping, angle unit and cube writer."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.angle_frames = set()
        self.headers = []
        self.events = []
        self.done_count = 0
        self.aborted_count = 0
        self.aborted_numbers = []
        self.list_bits = []
        self.angle_taken = 0
        self.hold_cfar = False
        self.hold_pending = {}
        self.hold_angle_done = 0
        self.next_chirp_slot = 0
        self.map_cells = {}
        self.hold_last_map = 0
        self.descriptors = {}
        # DDM fields of the profile the sequencer keeps, (enable, LOG_BANDS)
        self.kept_ddm = (0, 2)

    def log(self, message):
        self.dut._log.info(f"[cycle {self.cycle}] {message}")

    def mark(self, name, **fields):
        self.events.append((self.cycle, name, fields))
        self.log(name + " " + " ".join(f"{key} {value}" for key, value in fields.items()))

    def first(self, name, **fields):
        for cycle, event, values in self.events:
            if event == name and all(values.get(key) == value for key, value in fields.items()):
                return cycle
        return None

    async def start(self):
        dut = self.dut
        dut.header_ready.value = 1
        dut.profile_valid.value = 1
        dut.profile_ddm_log_bands.value = 2
        self.offer_schedules(DEFAULT_SCHEDULES)
        await start_in_reset(dut, CLOCK_NS, 3, (
            "profile_ddm_enable",
            "profile_post_enable", "profile_angle_enable", "profile_calibration_bank", "profile_array_map_bank",
            "commit_pending", "abort_post", "frame_start", "frame_end", "chirp_stored", "chirp_frame", "blanked",
            "blanked_frame", "job_valid", "job_frame", "job_slot", "job_loop", "cw_pending", "dr_valid", "dr_first",
            "dr_last", "dr_desc_frame", "dr_desc_channel", "dr_desc_index", "dr_done", "map_writes", "cfar_done",
            "pk_done", "pk_count", "ang_done", "ang_valid", "ang_first", "ang_last", "ang_desc_job", "ang_desc_frame",
            "ang_desc_index", "header_done", "header_done_frame"))
        for task in (self.clock_count, self.monitor, self.doppler_reader, self.cfar_and_peak, self.angle_unit,
                     self.cube_writer, self.pending):
            cocotb.start_soon(task())

    async def clock_count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def monitor(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if int(dut.frame_done.value):
                self.done_count += 1
                self.mark("frame done")
            if int(dut.frame_aborted.value):
                self.aborted_count += 1
                number = int(dut.aborted_number.value)
                self.aborted_numbers.append(number)
                self.mark("frame aborted", number=number)
            taken = int(dut.angle_taken.value)
            self.angle_taken += bin(taken).count("1")
            await RisingEdge(dut.clk)

    async def pulse(self, signal, value=1):
        signal.value = value
        await RisingEdge(self.dut.clk)
        signal.value = 0

    def offer_schedules(self, schedules):
        for job in SCHEDULE_JOBS:
            getattr(self.dut, f"profile_{job}_schedule").value = schedules[job]

    # Ingest: a frame-start, the chirps with their range jobs, blanking and the frame end
    async def frame(self, post, angle, calibration_bank, array_map_bank, blanked=(), hold_range=None,
                    abort_at_decision=False, ddm=(0, 2), commit=True, valid=True):
        """Offer a set with the given DDM fields (enable, LOG_BANDS) and start a frame. The frame takes the
        set when it is committed and valid, and keeps the DDM fields of the last set taken otherwise."""
        dut = self.dut
        dut.profile_post_enable.value = post
        dut.profile_angle_enable.value = angle
        dut.profile_calibration_bank.value = calibration_bank
        dut.profile_array_map_bank.value = array_map_bank
        dut.profile_ddm_enable.value = ddm[0]
        dut.profile_ddm_log_bands.value = ddm[1]
        dut.profile_valid.value = int(valid)
        dut.commit_pending.value = int(commit)
        if commit and valid:
            self.kept_ddm = ddm
        await self.pulse(dut.frame_start)

        # Raise ABORT_POST in the cycle in which the sequencer decides the frame-start
        if abort_at_decision:
            await self.command_abort()
        for _ in range(6 - int(abort_at_decision)):
            await RisingEdge(dut.clk)
        dut.commit_pending.value = 0
        await ReadOnly()
        if not int(dut.frame_valid.value):
            self.mark("frame not taken")
            await RisingEdge(dut.clk)
            return None
        slot = int(dut.frame_slot.value)
        descriptor = decode_descriptor(int(dut.frame_profile.value))
        self.descriptors[slot] = descriptor
        taken_ddm = (descriptor["ddm_enable"], descriptor["ddm_log_bands"])
        enable, log_bands = self.kept_ddm
        self.map_cells[slot] = BINS * (LOOPS >> log_bands if enable else LOOPS)
        self.mark("frame taken", slot=slot, ddm=taken_ddm)
        if angle:
            self.angle_frames.add(slot)
        else:
            self.angle_frames.discard(slot)
        # Keep a range write open, so the frame stays in range processing
        if hold_range is not None:
            self.hold_pending[slot] = self.cycle + hold_range
        await RisingEdge(dut.clk)
        for count in blanked:
            dut.blanked.value = count
            dut.blanked_frame.value = slot
            await RisingEdge(dut.clk)
        dut.blanked.value = 0
        for loop in range(LOOPS):
            dut.chirp_frame.value = slot
            await self.pulse(dut.chirp_stored)
            dut.job_valid.value = 1
            dut.job_frame.value = slot
            dut.job_slot.value = self.next_chirp_slot
            dut.job_loop.value = loop
            self.next_chirp_slot = (self.next_chirp_slot + 1) % 2048
            while True:
                await ReadOnly()
                ready = int(dut.job_ready.value)
                await RisingEdge(dut.clk)
                if ready:
                    break
            dut.job_valid.value = 0
        await self.pulse(dut.frame_end)
        return slot

    # Doppler reader: K x V transforms of L samples, bin k on pipeline k mod 2, then the map writes
    async def doppler_reader(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if not int(dut.dr_start.value):
                await RisingEdge(dut.clk)
                continue
            frame = int(dut.dr_frame.value)
            list_bit = int(dut.frame_lists.value) >> frame & 1
            self.list_bits.append(list_bit)
            self.mark("Doppler start", slot=frame, list=list_bit)
            await RisingEdge(dut.clk)
            for k in range(BINS):
                pipe = k % 2
                dut.dr_desc_frame.value = frame
                dut.dr_desc_channel.value = 0
                dut.dr_desc_index.value = k
                position = 0
                while position < LOOPS:
                    dut.dr_valid.value = 1 << pipe
                    dut.dr_first.value = (position == 0) << pipe
                    dut.dr_last.value = (position == LOOPS - 1) << pipe
                    await ReadOnly()
                    taken = int(dut.dr_ready.value) >> pipe & 1
                    await RisingEdge(dut.clk)
                    position += taken
                dut.dr_valid.value = 0
            await self.pulse(dut.dr_done)
            cells = self.map_cells.get(frame, BINS * LOOPS)
            for cell in range(cells):
                if cell == cells - 1 and self.hold_last_map:
                    await ClockCycles(dut.clk, self.hold_last_map)
                    self.mark("last map write", slot=frame, cells=cells)
                await self.pulse(dut.map_writes, 1 << (cell % 2))

    # CFAR, and the peak grouping for frames without the angle pass
    async def cfar_and_peak(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if not int(dut.cfar_start.value):
                await RisingEdge(dut.clk)
                continue
            frame = int(dut.cfar_frame.value)
            self.mark("CFAR start", slot=frame)
            await ClockCycles(dut.clk, 20)
            while self.hold_cfar:
                await RisingEdge(dut.clk)
            await self.pulse(dut.cfar_done)
            self.mark("CFAR done", slot=frame)
            if frame not in self.angle_frames:
                await ClockCycles(dut.clk, 5)
                dut.pk_count.value = DETECTIONS
                await self.pulse(dut.pk_done)

    # Angle unit: one azimuth and one elevation transform per detection, or drop everything after an abort
    async def angle_unit(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if not int(dut.ang_start.value):
                await RisingEdge(dut.clk)
                continue
            frame = int(dut.ang_frame.value)
            pulse = self.cycle
            self.mark("angle pulse", slot=frame)
            await RisingEdge(dut.clk)

            # Take the records once the CFAR pass has ended and the frame is in its angle phase
            while not any(cycle >= pulse and event == "CFAR done" and values.get("slot") == frame
                          for cycle, event, values in self.events):
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, ANGLE_ENTRY_CYCLES)
            while self.hold_pending.get(frame, 0) > self.cycle:
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, ANGLE_ENTRY_CYCLES)
            await ReadOnly()
            aborted = int(dut.ang_abort.value)
            busy = int(dut.bank_busy.value)
            self.mark("angle start", slot=frame, abort=aborted, bank_busy=hex(busy))
            await RisingEdge(dut.clk)
            if not aborted:
                for detection in range(DETECTIONS):
                    for job, size in ((JOB_AZIMUTH, AZIMUTH), (JOB_ELEVATION, ELEVATION)):
                        await self.angle_transform(detection % 2, job, frame, detection, size)
            dut.pk_count.value = DETECTIONS
            await self.pulse(dut.pk_done)
            await ClockCycles(dut.clk, 40 + self.hold_angle_done)
            busy = int(dut.bank_busy.value)
            self.mark("angle done", slot=frame, bank_busy=hex(busy))
            await self.pulse(dut.ang_done)

    async def angle_transform(self, pipe, job, frame, index, size):
        dut = self.dut
        dut.ang_desc_job.value = job
        dut.ang_desc_frame.value = frame
        dut.ang_desc_index.value = index
        position = 0
        while position < size:
            dut.ang_valid.value = 1 << pipe
            dut.ang_first.value = (position == 0) << pipe
            dut.ang_last.value = (position == size - 1) << pipe
            await ReadOnly()
            taken = int(dut.ang_ready.value) >> pipe & 1
            await RisingEdge(dut.clk)
            position += taken
        dut.ang_valid.value = 0

    # Cube writer: take every header and answer it
    async def cube_writer(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if not (int(dut.header_valid.value) and int(dut.header_ready.value)):
                await RisingEdge(dut.clk)
                continue
            word = int(dut.header.value)
            frame = int(dut.header_frame.value)
            header = decode_header(word)
            self.headers.append((frame, header))
            self.mark("header", **{**header, "header_slot": header["slot"], "slot": frame})
            await ClockCycles(dut.clk, 10)
            dut.header_done_frame.value = frame
            await self.pulse(dut.header_done)

    # Range-Doppler writes of a slot held open for a while after its CFAR ends
    async def pending(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            level = 0
            for slot, until in list(self.hold_pending.items()):
                if self.cycle < until:
                    level |= 1 << slot
                else:
                    del self.hold_pending[slot]
                    self.mark("pending released", slot=slot)
            dut.cw_pending.value = level

    async def hold_in_cfar(self, first=PLAIN, waiting=(PLAIN,), settle=60):
        """Start a frame held in its CFAR pass and frames that wait behind it, and return their slots."""
        self.hold_cfar = True
        slots = [await self.frame(**first)]
        await self.wait_for(lambda: self.first("CFAR start", slot=slots[0]) is not None, 5000, "CFAR start")
        for arguments in waiting:
            slots.append(await self.frame(**arguments))
        await ClockCycles(self.dut.clk, settle)
        return slots

    async def wait_ends(self, headers, done):
        """Wait for the headers and then the frame_done events of the frames so far."""
        await self.wait_for(lambda: len(self.headers) == headers, 20000, f"{headers} headers")
        await self.wait_for(lambda: self.done_count == done, 2000, f"{done} frame_done events")

    def end_errors(self, want, aborted, done=None, list_bits=(0, 1, 0)):
        """Compare the headers, the frames of the abort events, the frame_done events and the list bases."""
        errors = []
        if self.headers != want:
            errors.append(f"headers {self.headers}, expected {want}")
        if self.aborted_numbers != aborted:
            errors.append(f"abort events with ABORTED_FRAME {self.aborted_numbers}, expected {aborted}")
        if done is not None and self.done_count != done:
            errors.append(f"{self.done_count} frame_done events, expected {done}")
        if self.list_bits != list(list_bits):
            errors.append(f"list bases {self.list_bits} at the Doppler starts, expected {list(list_bits)}")
        return errors

    async def command_abort(self):
        self.mark("ABORT_POST")
        await self.pulse(self.dut.abort_post)

    async def wait_for(self, condition, cycles, what):
        for _ in range(cycles):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} not seen within {cycles} cycles")


def busy_bit(word, offset, bank):
    return int(word, 16) >> (offset + bank) & 1


@cocotb.test()
async def test_angle_pass_order(dut):
    """A frame with the angle pass: start with the CFAR, end after the writes, next Doppler pass after it."""
    partners = Partners(dut)
    await partners.start()
    errors = []

    async def body():
        # Frame 0 with the angle pass, calibration bank 2 and array-map bank 3, some blanking
        slot0 = await partners.frame(post=1, angle=1, calibration_bank=2, array_map_bank=3,
                                     blanked=(1, 2, 2, 1, 2))
        partners.hold_angle_done = 300
        # Frame 1 without it, waiting behind frame 0
        slot1 = await partners.frame(**PLAIN)
        # Hold a range-Doppler write of frame 0 open across the end of its CFAR pass
        await partners.wait_for(lambda: partners.first("CFAR start", slot=slot0) is not None, 5000, "CFAR start")
        partners.hold_pending[slot0] = partners.cycle + 120
        await partners.wait_ends(2, 2)
        return slot0, slot1

    slot0, slot1 = await with_timeout(body(), WATCHDOG_CYCLES * CLOCK_NS, "ns")

    cfar_done = partners.first("CFAR done", slot=slot0)
    released = partners.first("pending released", slot=slot0)
    angle_start = partners.first("angle start", slot=slot0)
    angle_done = partners.first("angle done", slot=slot0)
    doppler1 = partners.first("Doppler start", slot=slot1)
    partners.log(f"CFAR done {cfar_done}, writes answered {released}, angle start {angle_start}, angle done "
                 f"{angle_done}, next Doppler pass {doppler1}")
    if cfar_done is None or released is None or released <= cfar_done:
        errors.append(f"writes answered at {released}, not after the CFAR ended at {cfar_done}")
    angle_pulse = partners.first("angle pulse", slot=slot0)
    cfar_start = partners.first("CFAR start", slot=slot0)
    if angle_pulse is None or angle_pulse != cfar_start:
        errors.append(f"seq_ang_start at {angle_pulse}, expected with the CFAR start at {cfar_start}")
    if angle_done is None or released is None or angle_done <= released:
        errors.append(f"angle pass ended at {angle_done}, before the writes were answered at {released}")
    if doppler1 is None or angle_done is None or doppler1 <= angle_done:
        errors.append(f"next Doppler pass at {doppler1}, angle pass of the frame before ended at {angle_done}")
    if partners.first("angle pulse", slot=slot1) is not None:
        errors.append("frame without the angle pass got seq_ang_start")
    if partners.angle_taken != 2 * DETECTIONS:
        errors.append(f"{partners.angle_taken} angle transforms entered the pipelines, expected {2 * DETECTIONS}")

    # Angle tables busy through the pass, free once the frame is done
    events = {name: fields for _, name, fields in partners.events if fields.get("slot") == slot0}
    for name in ("angle start", "angle done"):
        busy = events[name]["bank_busy"]
        if not (busy_bit(busy, CALIBRATION_BUSY, 2) and busy_bit(busy, ARRAY_MAP_BUSY, 3)):
            errors.append(f"BANK_BUSY {busy} at {name}, calibration bank 2 or array-map bank 3 not busy")
    final = hex(int(dut.bank_busy.value))
    if busy_bit(final, CALIBRATION_BUSY, 2) or busy_bit(final, ARRAY_MAP_BUSY, 3):
        errors.append(f"BANK_BUSY {final} after the frame ended, its angle tables still busy")

    # List headers
    headers = dict(partners.headers)
    expected = {slot0: header_of(0, slot0, blanked_count=8), slot1: header_of(1, slot1)}
    for slot, want in expected.items():
        if headers.get(slot) != want:
            errors.append(f"header of slot {slot} is {headers.get(slot)}, expected {want}")
    finish(dut, errors, "angle pass order")
    partners.log("angle pass order: passed")


def finish(dut, errors, label):
    for error in errors:
        dut._log.error(error)
    assert not errors, f"{label}: {len(errors)} errors"


async def run_reset_profile(dut, fft_log_max_size, angle_log_max_azimuth):
    """Check that a frame-start without a commit takes the profile of the host's reset registers."""
    partners = Partners(dut)
    await partners.start()
    errors = []
    expected = profile_of_registers(rp.reset_registers(fft_log_max_size, angle_log_max_azimuth))
    partners.log(f"reset profile of a build with FFT log size {fft_log_max_size}, azimuth log size "
                 f"{angle_log_max_azimuth}: range size {expected['range_size']}, {expected['bin_count']} bins, "
                 f"azimuth size {expected['azimuth_size']}")
    built = (int(dut.FftLogMaxSize.value), int(dut.AngleLogMaxAzimuth.value))
    if built != (fft_log_max_size, angle_log_max_azimuth):
        errors.append(f"testbench built with FftLogMaxSize, AngleLogMaxAzimuth {built}, the test expects "
                      f"{(fft_log_max_size, angle_log_max_azimuth)}")
    if len(dut.frame_profile) != DESCRIPTOR_WIDTH:
        errors.append(f"frame_profile has {len(dut.frame_profile)} bits, the field table {DESCRIPTOR_WIDTH}")

    # Check the banks named by the reset profile
    await ReadOnly()
    busy = int(dut.bank_busy.value)
    want_busy = (1 << RANGE_WINDOW_BUSY + expected["range_window_bank"]
                 | 1 << DOPPLER_WINDOW_BUSY + expected["doppler_window_bank"]
                 | 1 << CALIBRATION_BUSY + expected["calibration_bank"]
                 | 1 << ARRAY_MAP_BUSY + expected["array_map_bank"])
    if busy != want_busy:
        errors.append(f"BANK_BUSY {busy:#06x} after reset, expected {want_busy:#06x}")

    # Start a frame with no commit pending
    await RisingEdge(dut.clk)
    dut.commit_pending.value = 0
    await partners.pulse(dut.frame_start)
    await partners.wait_for(lambda: int(dut.frame_valid.value) == 1, 10, "frame taken")
    await ReadOnly()
    seen = decode_descriptor(int(dut.frame_profile.value))
    partners.log(f"frame took slot {int(dut.frame_slot.value)}, range size {seen['range_size']}, "
                 f"{seen['bin_count']} bins, azimuth size {seen['azimuth_size']}")
    for name, value in expected.items():
        if seen[name] != value:
            errors.append(f"{name} {seen[name]:#x} in the frame, the reset registers give {value:#x}")
    partners.log(f"compared {len(expected)} fields and BANK_BUSY")
    finish(dut, errors, "reset profile")
    partners.log("reset profile: passed")


@cocotb.test()
async def test_reset_profile(dut):
    """The first frame without a commit runs with the reset profile of the default build."""
    await run_reset_profile(dut, 12, 8)


@cocotb.test()
async def test_abort_post(dut):
    """ABORT_POST aborts the frame in its CFAR and peak pass or its Doppler pass, and nothing else."""
    partners = Partners(dut)
    await partners.start()
    errors = []

    async def quiet(cycles, label):
        before = partners.aborted_count
        await ClockCycles(dut.clk, cycles)
        if partners.aborted_count != before:
            errors.append(f"ABORT_POST {label} raised an abort event")

    async def body():
        # Frame 0 with the angle pass held in its CFAR pass, frame 1 waiting behind it
        slot0, slot1 = await partners.hold_in_cfar(first={**PLAIN, "angle": 1, "calibration_bank": 2,
                                                          "array_map_bank": 3})

        partners.log("ABORT_POST in the CFAR pass of frame 0, frame 1 waiting")
        await partners.command_abort()
        await partners.wait_for(lambda: partners.aborted_count == 1, 10, "abort event of the command")
        if partners.aborted_numbers != [0]:
            errors.append(f"ABORTED_FRAME {partners.aborted_numbers}, expected [0]")
        await ClockCycles(dut.clk, 20)
        partners.log("second ABORT_POST on the aborted frame")
        await partners.command_abort()
        await quiet(30, "on an aborted frame")
        partners.hold_cfar = False
        await partners.wait_ends(2, 2)

        partners.log("ABORT_POST with no frame in post-processing")
        await partners.command_abort()
        await quiet(30, "with no frame in post-processing")

        # Frame 2 aborted in its Doppler pass skips the CFAR pass
        async def abort_at_doppler():
            while True:
                await ReadOnly()
                if int(dut.dr_start.value):
                    break
                await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            await partners.command_abort()

        watcher = cocotb.start_soon(abort_at_doppler())
        slot2 = await partners.frame(**PLAIN)
        await watcher
        doppler2 = max(cycle for cycle, name, fields in partners.events
                       if name == "Doppler start" and fields.get("slot") == slot2)
        await partners.wait_for(lambda: int(dut.dr_abort.value) == 1, 10, "seq_dr_abort")
        partners.log("seq_dr_abort raised for frame 2")
        await partners.wait_ends(3, 3)
        return slot0, slot1, slot2, doppler2

    slot0, slot1, slot2, doppler2 = await with_timeout(body(), WATCHDOG_CYCLES * CLOCK_NS, "ns")

    # The angle pass of frame 0 ran with the abort, dropped its records and kept its tables busy
    events = {name: fields for _, name, fields in partners.events if fields.get("slot") == slot0}
    start = events.get("angle start")
    if start is None or start["abort"] != 1:
        errors.append(f"aborted frame's angle pass started as {start}, expected seq_ang_abort high")
    else:
        for name in ("angle start", "angle done"):
            busy = events[name]["bank_busy"]
            if not (busy_bit(busy, CALIBRATION_BUSY, 2) and busy_bit(busy, ARRAY_MAP_BUSY, 3)):
                errors.append(f"BANK_BUSY {busy} at {name} of the aborted frame, its angle tables not busy")
    if partners.angle_taken != 0:
        errors.append(f"{partners.angle_taken} angle transforms of the aborted frame entered the pipelines")
    cfar_after = [cycle for cycle, name, fields in partners.events
                  if name == "CFAR start" and fields.get("slot") == slot2 and cycle > doppler2]
    if cfar_after:
        errors.append(f"frame aborted in its Doppler pass started its CFAR pass at {cfar_after[0]}")

    errors += partners.end_errors([(slot0, header_of(0, slot0, aborted=True)), (slot1, header_of(1, slot1)),
                                   (slot2, header_of(2, slot2, aborted=True))], [0, 2])
    partners.log(f"headers {len(partners.headers)}, abort events {partners.aborted_numbers}")
    finish(dut, errors, "abort post")
    partners.log("abort post: passed")


@cocotb.test()
async def test_slot_rule(dut):
    """Frame-starts without a free slot abort the older waiting frame, or refuse the frame when none waits."""
    partners = Partners(dut)
    await partners.start()
    errors = []
    hold = 10 ** 9

    async def expect_abort(count, number, taken, slot, label):
        await partners.wait_for(lambda: partners.aborted_count == count, 20, f"abort event of {label}")
        if partners.aborted_numbers[-1] != number:
            errors.append(f"{label}: ABORTED_FRAME {partners.aborted_numbers[-1]}, expected {number}")
        if taken != slot:
            errors.append(f"{label}: new frame took slot {taken}, expected slot {slot} of frame {number}")

    async def body():
        # Frame 0 held in post-processing, frames 1 and 2 waiting, frame 1 with the angle pass on calibration bank 3
        slot0, slot1, slot2 = await partners.hold_in_cfar(
            waiting=({**PLAIN, "angle": 1, "calibration_bank": 3, "array_map_bank": 3}, PLAIN))
        busy = hex(int(dut.bank_busy.value))
        if not busy_bit(busy, CALIBRATION_BUSY, 3):
            errors.append(f"BANK_BUSY {busy} while frame 1 waits, its calibration bank 3 not busy")
        if sorted((slot0, slot1, slot2)) != [0, 1, 2]:
            errors.append(f"first three frames took slots {slot0}, {slot1}, {slot2}")

        partners.log("frame 3 finds no free slot, frames 1 and 2 wait")
        slot3 = await partners.frame(**PLAIN)
        await expect_abort(1, 1, slot3, slot1, "frame 3")
        await ClockCycles(dut.clk, 3)
        busy = hex(int(dut.bank_busy.value))
        if busy_bit(busy, CALIBRATION_BUSY, 3) or busy_bit(busy, ARRAY_MAP_BUSY, 3):
            errors.append(f"BANK_BUSY {busy} after frame 1 was aborted, its angle tables still busy")

        await ClockCycles(dut.clk, 60)
        partners.log("frame 4 finds frames 2 and 3 waiting and stays in range processing")
        slot4 = await partners.frame(**PLAIN, hold_range=hold)
        await expect_abort(2, 2, slot4, slot2, "frame 4")

        await ClockCycles(dut.clk, 60)
        partners.log("frame 5 finds frame 3 waiting and stays in range processing")
        slot5 = await partners.frame(**PLAIN, hold_range=hold)
        await expect_abort(3, 3, slot5, slot3, "frame 5")

        partners.log("frame 6 finds two frames in range processing and none waiting")
        slot6 = await partners.frame(**PLAIN)
        await ClockCycles(dut.clk, 20)
        if slot6 is not None:
            errors.append(f"frame 6 took slot {slot6} with no slot free and no frame waiting")
        if partners.aborted_count != 3:
            errors.append(f"{partners.aborted_count} abort events after frame 6, expected 3")

        partners.log("releasing the range writes of frames 4 and 5 and the CFAR pass of frame 0")
        partners.hold_pending[slot4] = 0
        partners.hold_pending[slot5] = 0
        partners.hold_cfar = False
        await partners.wait_ends(3, 3)
        await ClockCycles(dut.clk, 50)
        return slot0, slot4, slot5

    slot0, slot4, slot5 = await with_timeout(body(), WATCHDOG_CYCLES * CLOCK_NS, "ns")

    errors += partners.end_errors([(slot0, header_of(0, slot0)), (slot4, header_of(4, slot4)),
                                   (slot5, header_of(5, slot5))], [1, 2, 3], done=3)
    partners.log(f"abort events {partners.aborted_numbers}, headers of frames "
                 f"{[header['number'] for _, header in partners.headers]}, list bases {partners.list_bits}")
    finish(dut, errors, "slot rule")
    partners.log("slot rule: passed")


@cocotb.test()
async def test_abort_both(dut):
    """ABORT_POST in the cycle of a frame-start abort: both frames aborted, two events, the numbers in order."""
    partners = Partners(dut)
    await partners.start()
    errors = []

    async def body():
        # Range-only frame 0, so the frame aborted by the command has a number other than 0
        await partners.frame(**{**PLAIN, "post": 0})
        await partners.wait_for(lambda: partners.done_count == 1, 2000, "frame_done of frame 0")

        # Frame 1 held in its CFAR pass, frames 2 and 3 waiting
        slot1, slot2, slot3 = await partners.hold_in_cfar(waiting=(PLAIN, PLAIN), settle=100)

        partners.log("frame 4 aborts frame 2 while ABORT_POST hits frame 1")
        slot4 = await partners.frame(**PLAIN, abort_at_decision=True)
        await partners.wait_for(lambda: partners.aborted_count == 2, 20, "two abort events")
        await ClockCycles(dut.clk, 20)
        if partners.aborted_count != 2:
            errors.append(f"{partners.aborted_count} abort events, expected 2")

        partners.hold_cfar = False
        await partners.wait_ends(3, 4)
        await ClockCycles(dut.clk, 50)
        return slot1, slot2, slot3, slot4

    slot1, slot2, slot3, slot4 = await with_timeout(body(), WATCHDOG_CYCLES * CLOCK_NS, "ns")

    if slot4 != slot2:
        errors.append(f"frame 4 took slot {slot4}, expected slot {slot2} of the waiting frame 2")
    cycles = [cycle for cycle, name, _ in partners.events if name == "frame aborted"]
    if len(cycles) == 2 and cycles[1] != cycles[0] + 1:
        errors.append(f"abort events in cycles {cycles}, expected in two cycles back to back")
    errors += partners.end_errors([(slot1, header_of(1, slot1, aborted=True)), (slot3, header_of(3, slot3)),
                                   (slot4, header_of(4, slot4))], [2, 1], done=4)
    partners.log(f"abort events {partners.aborted_numbers} in cycles {cycles}, headers of frames "
                 f"{[header['number'] for _, header in partners.headers]}")
    finish(dut, errors, "abort both")
    partners.log("abort both: passed")


@cocotb.test()
async def test_random_frames(dut):
    """Random frame-starts, range holds, CFAR holds and ABORT_POST commands: every frame accounted for once."""
    partners = Partners(dut)
    await partners.start()
    errors = []
    rng = random.Random(0x5107)
    frames = 60
    taken = {}
    refused = []
    commands = []
    running = True

    async def commander():
        while running:
            await ClockCycles(dut.clk, rng.randrange(150, 900))
            if running:
                commands.append(partners.cycle)
                await partners.command_abort()

    async def cfar_holder():
        while running:
            await ClockCycles(dut.clk, rng.randrange(50, 400))
            partners.hold_cfar = running and rng.random() < 0.5
        partners.hold_cfar = False

    async def body():
        nonlocal running
        tasks = [cocotb.start_soon(commander()), cocotb.start_soon(cfar_holder())]
        for number in range(frames):
            await ClockCycles(dut.clk, rng.choice((1, 5, 20, rng.randrange(20, 300))))
            post = int(rng.random() < 0.85)
            angle = int(post and rng.random() < 0.3)
            hold = rng.choice((None, None, rng.randrange(20, 800)))
            slot = await partners.frame(post=post, angle=angle, calibration_bank=1, array_map_bank=1,
                                        hold_range=hold)
            if slot is None:
                refused.append(number)
            else:
                taken[number] = (slot, post)
            if number % 10 == 9:
                partners.log(f"{number + 1} frame-starts, {len(taken)} taken, {len(refused)} refused, "
                             f"{partners.aborted_count} abort events, {len(commands)} commands")
        running = False
        for task in tasks:
            await task
        partners.hold_cfar = False
        partners.hold_pending.clear()
        await ClockCycles(dut.clk, 3000)
        if int(dut.frame_valid.value):
            await partners.pulse(dut.frame_end)
        await ClockCycles(dut.clk, 3000)

    await with_timeout(body(), 20 * WATCHDOG_CYCLES * CLOCK_NS, "ns")

    headers = partners.headers
    header_numbers = [header["number"] for _, header in headers]
    command_aborted = {header["number"] for _, header in headers if header["aborted"]}
    waiting_aborted = [number for number in partners.aborted_numbers if number not in command_aborted]
    range_only = [number for number, (_, post) in taken.items() if not post]
    partners.log(f"{len(taken)} taken, {len(refused)} refused, {len(headers)} headers "
                 f"({len(command_aborted)} aborted by the command), {len(waiting_aborted)} aborted while waiting, "
                 f"{len(range_only)} range-only, {partners.done_count} frame_done events")

    if len(set(header_numbers)) != len(header_numbers):
        errors.append(f"a frame has two headers: {header_numbers}")
    for frame_slot, header in headers:
        if header["number"] not in taken:
            errors.append(f"header of frame {header['number']}, which was not taken")
        elif taken[header["number"]][0] != frame_slot or header["slot"] != frame_slot:
            errors.append(f"header of frame {header['number']} on slot {frame_slot} names slot {header['slot']}, "
                          f"taken in slot {taken[header['number']][0]}")
    if sorted(partners.aborted_numbers) != sorted(set(partners.aborted_numbers)):
        errors.append(f"a frame aborted twice: {partners.aborted_numbers}")
    for number in waiting_aborted:
        if number in header_numbers:
            errors.append(f"frame {number} aborted while waiting has a header")
        if number not in taken or not taken[number][1]:
            errors.append(f"frame {number} aborted while waiting was not a taken frame with post-processing")
    accounted = set(header_numbers) | set(waiting_aborted) | set(range_only)
    if accounted != set(taken):
        errors.append(f"frames neither done nor aborted: {sorted(set(taken) - accounted)}")
    if partners.done_count != len(headers) + len(range_only):
        errors.append(f"{partners.done_count} frame_done events, expected {len(headers) + len(range_only)}")
    if any(bit != index % 2 for index, bit in enumerate(partners.list_bits)):
        errors.append(f"list bases at the Doppler starts do not alternate: {partners.list_bits}")
    if not refused or not waiting_aborted or not command_aborted:
        errors.append(f"stimulus too weak: {len(refused)} refused, {len(waiting_aborted)} aborted while waiting, "
                      f"{len(command_aborted)} aborted by the command")
    finish(dut, errors, "random frames")
    partners.log("random frames: passed")


@cocotb.test()
async def test_end_near_start(dut):
    """Frame ends 1 to 4 cycles after a frame-start, and frame-starts back to back, each cut by the next."""
    partners = Partners(dut)
    await partners.start()
    errors = []
    commits = []

    async def count_commits():
        while True:
            await ReadOnly()
            if int(dut.commit_taken.value):
                commits.append(partners.cycle)
            await RisingEdge(dut.clk)

    async def starts_and_ends(starts, ends, label):
        """Pulse frame_start and frame_end in the cycles given from now, then expect one frame_done a frame."""
        done_before = partners.done_count
        commits_before = len(commits)
        for cycle in range(max(starts + ends) + 1):
            dut.frame_start.value = int(cycle in starts)
            dut.frame_end.value = int(cycle in ends)
            await RisingEdge(dut.clk)
        dut.frame_start.value = 0
        dut.frame_end.value = 0
        try:
            await partners.wait_for(lambda: partners.done_count == done_before + len(starts), 40,
                                    f"{label}: frame_done events")
        except AssertionError as error:
            errors.append(str(error))
        await ClockCycles(dut.clk, 10)
        await ReadOnly()
        done = partners.done_count - done_before
        taken = len(commits) - commits_before
        active = int(dut.range_active.value)
        live = int(dut.frames_live.value)
        partners.log(f"{label}: {done} frame_done events, {taken} commits taken, RANGE_ACTIVE {active}, "
                     f"FRAMES_LIVE {live}")
        if done != len(starts):
            errors.append(f"{label}: {done} frame_done events, expected {len(starts)}")
        if taken != 1:
            errors.append(f"{label}: commit taken {taken} times, expected once")
        if active or live:
            errors.append(f"{label}: RANGE_ACTIVE {active} and FRAMES_LIVE {live} after every frame ended")
        await RisingEdge(dut.clk)

    async def body():
        cocotb.start_soon(count_commits())
        dut.profile_post_enable.value = 0
        dut.commit_pending.value = 1

        # The cycle after a frame-start pulse is the cycle of its decision
        for delay in range(1, 5):
            await starts_and_ends([0], [delay], f"end {delay} cycles after the frame-start")
        await starts_and_ends([0, 1], [1, 5], "two frame-starts back to back")
        await starts_and_ends([0, 1], [1, 2], "two frame-starts back to back, each ended at its decision")
        await starts_and_ends([0, 1, 2], [1, 2, 3], "three frame-starts back to back")
        await starts_and_ends([0, 2], [2, 3], "two frame-starts two cycles apart")
        dut.commit_pending.value = 0

        # Check that an ordinary frame with post-processing follows
        slot = await partners.frame(**PLAIN)
        await partners.wait_for(lambda: len(partners.headers) == 1, 5000, "header of the last frame")
        return slot

    slot = await with_timeout(body(), WATCHDOG_CYCLES * CLOCK_NS, "ns")
    frame, header = partners.headers[0]
    if frame != slot or header["aborted"] or header["count"] != DETECTIONS:
        errors.append(f"last frame: header {header} on slot {frame}, expected slot {slot} with {DETECTIONS} records")
    finish(dut, errors, "end near start")
    partners.log("end near start: passed")


@cocotb.test()
async def test_ddm_map_count(dut):
    """A DDM frame ends its Doppler pass after K x L / M map writes, and takes DDM fields only from a valid commit."""
    partners = Partners(dut)
    await partners.start()
    errors = []
    answers = {"taken": 0, "refused": 0}

    async def count_answers():
        while True:
            await ReadOnly()
            answers["taken"] += int(dut.commit_taken.value)
            answers["refused"] += int(dut.commit_refused.value)
            await RisingEdge(dut.clk)

    # Hold back the last map write of every frame, so an early CFAR start shows
    partners.hold_last_map = 80
    cocotb.start_soon(count_answers())
    steps = (
        ("DDM M 2 committed", {"ddm": (1, 1)}, (1, 1), BINS * LOOPS // 2),
        ("DDM M 4 offered without a commit", {"ddm": (1, 2), "commit": False}, (1, 1), BINS * LOOPS // 2),
        ("DDM M 4 committed and refused", {"ddm": (1, 2), "valid": False}, (1, 1), BINS * LOOPS // 2),
        ("DDM M 4 committed", {"ddm": (1, 2)}, (1, 2), BINS * LOOPS // 4),
        ("TDM committed", {"ddm": (0, 2)}, (0, 2), BINS * LOOPS),
    )

    async def body():
        for number, (label, arguments, taken_ddm, cells) in enumerate(steps):
            slot = await partners.frame(**PLAIN, **arguments)
            if slot is None:
                errors.append(f"{label}: frame not taken")
                continue
            await partners.wait_ends(number + 1, number + 1)
            seen = next(values["ddm"] for _, name, values in reversed(partners.events) if name == "frame taken")
            last_write = partners.first("last map write", slot=slot, cells=cells)
            starts = [cycle for cycle, name, values in partners.events
                      if name == "CFAR start" and values.get("slot") == slot]
            cfar = starts[-1] if starts else None
            writes = [cycle for cycle, name, values in partners.events
                      if name == "last map write" and values.get("slot") == slot]
            partners.log(f"{label}: DDM fields {seen}, {cells} map writes, last at {writes[-1] if writes else None}, "
                         f"CFAR start {cfar}")
            if seen != taken_ddm:
                errors.append(f"{label}: frame took DDM fields {seen}, expected {taken_ddm}")
            if last_write is None or not writes or cfar is None or cfar <= writes[-1]:
                errors.append(f"{label}: CFAR start {cfar} not after the last of {cells} map writes {writes}")

    await with_timeout(body(), WATCHDOG_CYCLES * CLOCK_NS, "ns")
    if answers != {"taken": 3, "refused": 1}:
        errors.append(f"commit answers {answers}, expected 3 taken and 1 refused")
    partners.log(f"commit answers {answers}, headers {len(partners.headers)}")
    finish(dut, errors, "DDM map count")
    partners.log("DDM map count: passed")


def build_shifts(register, fft_log_max_size):
    """Return the stage shifts that a schedule register gives a pipeline built for 2**F points, by its own
    positions. Its first position is chain position (12 - F) / 2, and the fields ahead of it are unused."""
    first = (CHAIN_LOG_SIZE - fft_log_max_size) // 2
    return [field(register, 2 * (first + position), 2) for position in range(fft_log_max_size // 2 + 1)]


def tag_shifts(schedule, fft_log_max_size):
    return [field(schedule, 2 * position, 2) for position in range(fft_log_max_size // 2 + 1)]


def schedule_sets():
    """Return the schedule registers of the frames: a single field in each register, every field of every
    register once with a shift of 1 and once with 2, and then two sets with every field drawn."""
    sets = []
    for shift, spread in ((1, (0, 2, 4, 6)), (2, (0, 3, 5, 1))):
        for index in range(CHAIN_POSITIONS):
            sets.append({job: shift << 2 * ((index + step) % CHAIN_POSITIONS)
                         for job, step in zip(SCHEDULE_JOBS, spread)})
    rng = random.Random(0x5C4E)
    for _ in range(2):
        sets.append({job: sum(rng.randrange(3) << 2 * position for position in range(CHAIN_POSITIONS))
                     for job in SCHEDULE_JOBS})
    return sets


async def run_schedule_fields(dut, log_max_size):
    """Commit schedule registers, run a frame with the angle pass for each, and compare the tag schedule of
    every sample at both FFT inputs with the positions of the build."""
    partners = Partners(dut)
    await partners.start()
    errors = []
    built = int(dut.FftLogMaxSize.value)
    if built != log_max_size:
        errors.append(f"testbench built with FftLogMaxSize {built}, the test expects {log_max_size}")
    first = (CHAIN_LOG_SIZE - log_max_size) // 2
    frame_bits = len(dut.fft_frame) // 2
    schedule_bits = len(dut.fft_schedule) // 2
    sets = schedule_sets()
    samples = []
    partners.log(f"build of {1 << log_max_size} points: positions 0 to {log_max_size // 2} take fields "
                 f"S{first} to S{CHAIN_POSITIONS - 1}, {len(sets)} frames")

    # Record the job, slot and schedule of every valid sample at the FFT inputs
    async def watch():
        while True:
            await ReadOnly()
            valid = int(dut.fft_valid.value)
            if valid:
                jobs = int(dut.fft_job.value)
                frames = int(dut.fft_frame.value)
                schedules = int(dut.fft_schedule.value)
                for pipe in range(2):
                    if valid >> pipe & 1:
                        samples.append((pipe, field(jobs, 2 * pipe, 2), field(frames, frame_bits * pipe, frame_bits),
                                        field(schedules, schedule_bits * pipe, schedule_bits)))
            await RisingEdge(dut.clk)

    def check_frame(number, slot, registers):
        counts = {job: 0 for job in SCHEDULE_JOBS}
        pipes = set()
        wrong = {}
        for pipe, job_code, frame, schedule in samples:
            job = SCHEDULE_JOBS[job_code]
            counts[job] += 1
            pipes.add((job, pipe))
            want = build_shifts(registers[job], log_max_size)
            seen = tag_shifts(schedule, log_max_size)
            if frame != slot or seen != want:
                first_seen, count = wrong.get((job, pipe), ((frame, seen), 0))
                wrong[(job, pipe)] = (first_seen, count + 1)

        # Report each job and pipeline once, with its first wrong sample
        for (job, pipe), ((frame, seen), count) in sorted(wrong.items()):
            errors.append(f"frame {number} pipeline {pipe}: {count} {job} samples wrong, the first of slot {frame} "
                          f"with shifts {seen} by build position, expected {build_shifts(registers[job], log_max_size)} "
                          f"of slot {slot} from {job} schedule {registers[job]:#06x}")
        if counts != FRAME_SAMPLES:
            errors.append(f"frame {number}: samples per job {counts}, expected {FRAME_SAMPLES}")
        descriptor = partners.descriptors.get(slot, {})
        for job in SCHEDULE_JOBS:
            if descriptor.get(f"{job}_schedule") != registers[job]:
                errors.append(f"frame {number}: {job} schedule {descriptor.get(f'{job}_schedule')} in the descriptor "
                              f"of slot {slot}, the register holds {registers[job]:#06x}")
        partners.log(f"frame {number} on slot {slot}: schedules "
                     + ", ".join(f"{job} {registers[job]:#06x}" for job in SCHEDULE_JOBS)
                     + f", {len(samples)} samples, {sum(count for _, count in wrong.values())} wrong")
        samples.clear()
        return pipes

    async def body():
        cocotb.start_soon(watch())
        pipes = set()
        for number, registers in enumerate(sets):
            partners.offer_schedules(registers)
            slot = await partners.frame(post=1, angle=1, calibration_bank=1, array_map_bank=1)
            if slot is None:
                errors.append(f"frame {number} not taken")
                break
            await partners.wait_ends(number + 1, number + 1)
            await ClockCycles(dut.clk, 10)
            pipes |= check_frame(number, slot, registers)
        return pipes

    pipes = await with_timeout(body(), len(sets) * WATCHDOG_CYCLES * CLOCK_NS, "ns")
    missing = {(job, pipe) for job in SCHEDULE_JOBS for pipe in range(2)} - pipes
    if missing:
        errors.append(f"no samples of {sorted(missing)} at the FFT inputs")
    finish(dut, errors, "schedule fields")
    partners.log("schedule fields: passed")


@cocotb.test()
async def test_schedule_fields(dut):
    """Single stage shifts in each schedule register reach the FFT input tags at the positions of the build."""
    await run_schedule_fields(dut, CHAIN_LOG_SIZE)
