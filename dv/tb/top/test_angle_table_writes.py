"""Angle-table writes to free banks during the angle pass"""

from collections import Counter
from dataclasses import replace

import cocotb

from angle_env import angle_profile, log_angle, random_calibration
from frame_env import LIST_BASES, FrameEnv, check_frames, expected_irq, post_budget, random_targets, scene_events
from mrs_model import angle as angle_model
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from test_angle_traffic import first_gather, refused_write
from top_env import report, seed_for

# N = 16, R = 2, T = 2, L = 16, K = 16, both CFAR offsets 0, so the small frame has detections
CFAR = det.CfarSettings(range_window=det.Window(offset=0), doppler_window=det.Window(offset=0))
FIRST = angle_profile(lane_mask=0x0003, log_size=4, bin_start=0, bin_count=16, azimuth_log_size=4,
                      calibration_bank=1, array_map_bank=2, cfar=CFAR)
SECOND = replace(FIRST, calibration_bank=2, array_map_bank=1)
ADDRESSES = {"calibration": fm.calibration_address, "array_map": fm.array_map_address}
TARGETS = 3
SNR_DB = (22.0, 30.0)
REFUSED_EVERY = 32
MAX_WRITE_GAP = 48
MAX_REPORTED = 20
CALIBRATION_SPAN = 12_000


def bank_busy(profile):
    """Return BANK_BUSY while a profile is the only one that names banks."""
    return (1 << profile.range_window_bank | 1 << (4 + profile.doppler_window_bank)
            | 1 << (8 + profile.calibration_bank) | 1 << (12 + profile.array_map_bank))


def map_word(rng):
    return angle_model.array_map_word(True, int(rng.integers(0, 16)), int(rng.integers(0, 2)))


def calibration_word(rng):
    return angle_model.calibration_word(int(rng.integers(-CALIBRATION_SPAN, CALIBRATION_SPAN + 1)),
                                        int(rng.integers(-CALIBRATION_SPAN, CALIBRATION_SPAN + 1)))


def fresh_word(rng, table, avoid):
    """Return a new entry of a table that differs from every word in avoid."""
    while True:
        word = calibration_word(rng) if table == "calibration" else map_word(rng)
        if word not in avoid:
            return word


class WriteStream:
    """Host writes to the free banks, each checked at once by reads of its entry and of its pair."""

    def __init__(self, env, busy, free, label):
        self.env = env
        self.label = label
        self.busy = (("array_map", busy.array_map_bank), ("calibration", busy.calibration_bank))
        self.free = (("array_map", free.array_map_bank), ("calibration", free.calibration_bank))
        self.errors = []
        self.mismatches = Counter()
        self.write_cycles = []
        self.refusals = 0

    def error(self, table, message):
        self.mismatches[table] += 1
        if len(self.errors) < MAX_REPORTED:
            self.errors.append(message)

    async def write_entry(self, table, bank, channel):
        env = self.env
        words = env.angle_tables[table][bank]
        pair = channel ^ 1
        address = ADDRESSES[table](bank, channel)
        word = fresh_word(env.rng, table, (words[channel], words[pair]))

        # Write, then read the entry and the other entry of its pair
        _, slave_error = await env.access(address, word)
        self.write_cycles.append(env.cycles())
        if slave_error:
            self.error(table, f"write of {word:#010x} to {table} bank {bank} entry {channel} returned PSLVERR at "
                              f"cycle {env.cycles()}")
            return
        words[channel] = word
        for entry in (channel, pair):
            seen, slave_error = await env.access(ADDRESSES[table](bank, entry))
            if slave_error or seen != words[entry]:
                what = "written" if entry == channel else f"kept beside the write of entry {channel}"
                self.error(table, f"{table} bank {bank} entry {entry} reads {seen:#010x} (PSLVERR {slave_error}) "
                                  f"at cycle {env.cycles()}, {what} {words[entry]:#010x}")

    async def run(self, stop):
        """Sweep the free banks entry by entry until stop() holds, with a refused write now and then."""
        env = self.env
        sweeps = 0
        while True:
            for channel in range(angle_model.MAX_CHANNELS):
                if stop():
                    env.progress(f"{self.label}: {len(self.write_cycles)} writes in {sweeps} sweeps and "
                                 f"{channel} entries, {self.refusals} writes to busy banks refused, table "
                                 f"mismatches {dict(self.mismatches) or 0}")
                    return
                for table, bank in self.free:
                    await self.write_entry(table, bank, channel)

                # Write a busy bank of each table, which must be refused and leave the entry alone
                if channel % REFUSED_EVERY == 0:
                    for table, bank in self.busy:
                        words = env.angle_tables[table][bank]
                        word = fresh_word(env.rng, table, (words[channel],))
                        self.refusals += await refused_write(env, ADDRESSES[table](bank, channel), word,
                                                             f"{table} bank {bank}", self.errors)
            sweeps += 1


def header_seen(env, since):
    """Return a stop condition that holds once a list header has been written from cycle since on."""
    def seen():
        return any(cycle >= since and address in LIST_BASES for cycle, address in env.bus.aw)
    return seen


async def expect_busy(env, profile, label, errors):
    busy = await env.read(rp.REG_BANK_BUSY)
    env.progress(f"BANK_BUSY {busy:#06x} {label}")
    if busy != bank_busy(profile):
        errors.append(f"BANK_BUSY {busy:#06x} {label}, expected {bank_busy(profile):#06x}")


async def run_case(env, profile, other, number, label):
    """Play one frame and write the banks of the other profile from the frame's last chirp to its header."""
    since = env.cycles()
    array_map = env.angle_tables["array_map"][profile.array_map_bank]
    targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
    env.progress(f"{label}: frame {number} with calibration bank {profile.calibration_bank} and array-map bank "
                 f"{profile.array_map_bank}, targets "
                 + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}" for t in targets))
    await env.run(scene_events(env.rng, profile, targets, array_map=array_map))

    # Write the free banks from the end of the chirps until the header
    errors = []
    await expect_busy(env, profile, f"after the chirps of frame {number}", errors)
    stream = WriteStream(env, profile, other, label)
    start = env.cycles()
    await stream.run(header_seen(env, start))
    await expect_busy(env, profile, f"after the header of frame {number}", errors)
    await env.wait_frames_done(number + 1, 60_000, f"frame {number}")
    errors += stream.errors
    if stream.mismatches:
        errors.append(f"table mismatches in all: {dict(stream.mismatches)}")

    # Check that the writes ran through the angle pass without a long pause
    gather = first_gather(env, number)
    cycles = stream.write_cycles
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    env.progress(f"{label}: writes from cycle {cycles[0]} to {cycles[-1]}, longest gap {max(gaps)} cycles, first "
                 f"gather at cycle {gather}")
    if gather is None or not cycles[0] < gather < cycles[-1]:
        errors.append(f"first gather at cycle {gather} outside the writes, cycles {cycles[0]} to {cycles[-1]}")
    if max(gaps) > MAX_WRITE_GAP:
        errors.append(f"{max(gaps)} cycles between two writes, at most {MAX_WRITE_GAP} expected")

    # Check the cubes, the list with its angle records and the header against the model
    errors += await check_frames(env, [number], since)
    log_angle(env, number)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [number]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [number]):#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    if not any(word & angle_model.RECORD_FIRST_VALID for word in env.result(number).records):
        errors.append("no record has an azimuth peak, so the angle pass is not exercised")
    return errors


@cocotb.test()
async def test_angle_table_writes(dut):
    """Writes to the free calibration and array-map banks of the angle pass's bank numbers, both ways round."""
    env = FrameEnv(dut, seed_for("angle_table_writes"))
    await env.reset()
    env.start_watchdog(post_budget(FIRST, 2) + 400_000, "angle table writes")

    # Load the banks that the second frame names, then those of the first, and commit the first
    entries = range(angle_model.MAX_CHANNELS)
    await env.load_angle_tables(SECOND.calibration_bank, [calibration_word(env.rng) for _ in entries],
                                [map_word(env.rng) for _ in entries], SECOND.array_map_bank)
    await env.start_frames(FIRST, calibration=random_calibration(env.rng),
                           array_map=[angle_model.array_map_word(True, channel % 16, 0) for channel in entries])

    # Run case A, in which the angle pass reads calibration bank 1 and array-map bank 2
    errors = await run_case(env, FIRST, SECOND, 0, "case A")
    report(errors, "case A")

    # Run the mirror, case B, on the tables written during case A
    await env.set_profile(SECOND)
    errors = await run_case(env, SECOND, FIRST, 1, "case B")
    env.stop_watchdog()
    report(errors, "case B")
