"""Angle pass testbench helpers"""

import numpy as np

import cocotb
from cocotb.triggers import Event, FallingEdge

from frame_env import DOPPLER_CUBE_BASE, LIST_BASES, Target, frame_profile
from mrs_model import angle as angle_model
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import ingest
from top_env import ChirpStart, log

ANGLE_BANK = 1
UNITY = 1 << angle_model.CALIBRATION_FRAC_BITS
CYCLES_PER_MICROSECOND = 400
READ_LATENCY_CYCLES = 400


def angle_profile(**fields):
    """Return the small full-frame profile with the angle pass and tables in bank 1."""
    base = dict(angle_enable=True, azimuth_log_size=3, elevation_log_size=3, calibration_bank=ANGLE_BANK,
                array_map_bank=ANGLE_BANK, azimuth_out_shift=3, elevation_out_shift=1)
    base.update(fields)
    profile = frame_profile(**base)
    if "phase_step" not in fields:
        profile.phase_step = angle_model.phase_step(profile.tx_slots, profile.loops)
    return profile


# ---------------------------------------------------------------------------
# Tables


def linear_array(channels, size):
    """Place channel v at azimuth position v of row 0, as a TDM-MIMO virtual array does."""
    words = [0] * angle_model.MAX_CHANNELS
    for channel in range(min(channels, size)):
        words[channel] = angle_model.array_map_word(True, channel, 0)
    return words


def planar_array(columns, rows):
    """Place channel v at column v mod columns of row v / columns."""
    words = [0] * angle_model.MAX_CHANNELS
    for channel in range(columns * rows):
        words[channel] = angle_model.array_map_word(True, channel % columns, channel // columns)
    return words


def random_calibration(rng, spread_db=1.5, spread_degrees=20.0):
    """Return calibration words of gain near 0.9 and random phase errors."""
    words = []
    for _ in range(angle_model.MAX_CHANNELS):
        gain = 0.9 * 10 ** (rng.uniform(-spread_db, spread_db) / 20)
        phase = np.radians(rng.uniform(-spread_degrees, spread_degrees))
        words.append(angle_model.calibration_word(int(round(UNITY * gain * np.cos(phase))),
                                                  int(round(UNITY * gain * np.sin(phase)))))
    return words


# ---------------------------------------------------------------------------
# Dense scenes


def grid_cfar(offset=0x100):
    """Return an ordered-statistic CFAR whose threshold is the smallest training cell plus offset in log2.

    Targets two bins apart then each stand out against the noise cells between
    them, and every one is a peak of its 3 x 3 neighbourhood.
    """
    window = det.Window(train=4, guard=0, rank=1, offset=offset)
    return det.CfarSettings(mode=det.MODE_ORDERED_STATISTIC, range_window=window, doppler_window=window)


def grid_targets(rng, profile, range_step=2):
    """Return a target every range_step kept bins from bin 2 and at every even Doppler bin, at random azimuths."""
    size = 1 << profile.azimuth_log_size
    return [Target(k, d, 0.0, azimuth=int(rng.integers(0, size)))
            for k in range(2, profile.bin_count - 1, range_step) for d in range(0, profile.loops, 2)]


def dense_chirps(rng, profile, targets, amplitude, array_map, noise=150.0, gap=10, chirp_delay=12):
    """Return the chirps of a frame with many bin-centred targets, built as one matrix product per chirp.

    Every target has the same amplitude, a random phase and the steering of
    its azimuth bin. Valids come every gap cycles.
    """
    points, lanes = profile.points, ingest.NUM_LANES
    ranks = ingest.lane_ranks(profile.lane_mask)
    positions = []
    for word in array_map[:profile.channels]:
        enable, column, row = angle_model.array_map_entry(word)
        positions.append((column, row) if enable else (0, 0))
    columns = np.array([column for column, _ in positions], dtype=float)
    size = 1 << profile.azimuth_log_size
    k = np.array([target.k for target in targets], dtype=float)
    signed = np.array([target.d if target.d < profile.loops // 2 else target.d - profile.loops for target in targets],
                      dtype=float)
    azimuth = np.array([target.azimuth for target in targets], dtype=float)
    common = rng.uniform(0, 2 * np.pi, len(targets))
    tones = np.exp(2j * np.pi * np.outer(np.arange(points), (profile.bin_start + k) / points))
    chirps = []
    for position in range(profile.positions):
        slot = position % profile.tx_slots
        channels = slot * profile.lanes + np.arange(profile.lanes)
        phase = common[:, None] + 2 * np.pi * (signed[:, None] * position / profile.positions
                                               + azimuth[:, None] * columns[channels][None, :] / size)
        signal = np.zeros((lanes, points), dtype=complex)
        signal[ranks] = (tones @ (amplitude * np.exp(1j * phase))).T
        signal += rng.normal(0, noise, (lanes, points)) + 1j * rng.normal(0, noise, (lanes, points))
        parts = [np.clip(np.rint(part), -30000, 30000).astype(np.int64) for part in (signal.real, signal.imag)]
        gaps = np.full(points, gap, dtype=np.int64)
        gaps[0] = 4
        chirps.append(ChirpStart(ingest.Chirp(tx_slot=slot, i=parts[0], q=parts[1], gaps=gaps), chirp_delay))
    return chirps


def range_load(profile, gap, chirp_delay, first_gap=4):
    """Return the share of the two pipelines' input cycles that a profile's range transforms take."""
    cycles = chirp_delay + first_gap + gap * (profile.points - 1)
    return profile.lanes * profile.points / (2 * cycles)


# ---------------------------------------------------------------------------
# Monitors


class HoldMonitor:
    """Longest run of cycles in which each pipeline's advance enable is low, from start() on.

    The enables are the reorders' ro_fft_advance outputs, read through the
    testbench hierarchy.
    """

    def __init__(self, dut):
        self.signals = [dut.u_top.u_reorder0.ro_fft_advance, dut.u_top.u_reorder1.ro_fft_advance]
        self.dut = dut
        self.longest = [0, 0]
        self.longest_end = [None, None]
        self.held = [0, 0]
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _run(self):
        runs = [0, 0]
        while True:
            await FallingEdge(self.dut.clk)
            for pipe, signal in enumerate(self.signals):
                if int(signal.value):
                    runs[pipe] = 0
                    continue
                runs[pipe] += 1
                self.held[pipe] += 1
                if runs[pipe] > self.longest[pipe]:
                    self.longest[pipe] = runs[pipe]
                    self.longest_end[pipe] = int(self.dut.cycle_count.value)


class AngleBusMonitor:
    """Cycles of the gather reads and record writes of the angle passes."""

    def __init__(self, dut, cube_bytes):
        self.dut = dut
        self.cube_end = DOPPLER_CUBE_BASE + cube_bytes
        self.gathers = []
        self.records = []
        self.first_gather = Event()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            cycle = int(dut.cycle_count.value)
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                address = int(dut.axi_araddr.value)
                if DOPPLER_CUBE_BASE <= address < self.cube_end:
                    self.gathers.append((cycle, address))
                    self.first_gather.set()
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                address = int(dut.axi_awaddr.value)
                for base in LIST_BASES:
                    offset = address - base
                    if 0 < offset <= det.MAX_DETECTIONS * fm.BEAT_BYTES:
                        self.records.append((cycle, address))

    def throughput(self, since, count):
        """Return (detections per microsecond, cycles) from the first gather to the last record since a cycle."""
        gathers = [cycle for cycle, _ in self.gathers if cycle >= since]
        records = [cycle for cycle, _ in self.records if cycle >= since]
        if not gathers or len(records) < count:
            return None, None
        span = records[count - 1] - gathers[0]
        return count / (span / CYCLES_PER_MICROSECOND), span


def angle_summary(found):
    """Return counts of records with one and with two peaks, and with a read error."""
    fields = [angle_model.unpack_angle(word) for word in found.records]
    return (sum(field["first_valid"] for field in fields), sum(field["second_valid"] for field in fields),
            sum(field["read_error"] for field in fields))


def log_angle(env, number):
    found = env.result(number)
    first, second, errors = angle_summary(found)
    log(f"frame {number}: {len(found.records)} records, {first} with a first peak, {second} with a second, "
        f"{errors} with a read error, {len(found.gather_bursts)} gather bursts, angle samples per pipeline "
        f"{found.angle_busy}, {found.angle_overflows} angle transforms clamped")
