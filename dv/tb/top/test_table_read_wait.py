"""APB table reads while a unit reads the same bank"""

import re

import cocotb
from cocotb.triggers import FallingEdge

import spec_tables as spec
from angle_env import angle_profile, linear_array, random_calibration
from frame_env import (DOPPLER_WINDOW_ENTRIES, POST_CYCLES, FrameEnv, doppler_window_address, frame_profile,
                       post_budget, random_targets, scene_events)
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from top_env import report, seed_for

STATUS_POST_ACTIVE = 1 << 1
NUMBER_WORDS = {"no": 0, "one": 1, "two": 2, "three": 3, "four": 4}
TARGETS = 2
SNR_DB = (20.0, 26.0)
MIN_BUSY_READS = 200
CHANNELS = 192
STOP_CHECK = 32

PROFILE = frame_profile(range_window_enable=True, doppler_window_enable=True)


def stated_bound():
    """Return the wait states that the interface chapter allows a table read, or None."""
    with open(spec.INTERFACE_DOC, encoding="utf-8") as handle:
        text = " ".join(handle.read().split())
    match = re.search(r"A table read takes at most (\w+) wait states?", text)
    if not match:
        return None
    word = match.group(1).lower()
    return NUMBER_WORDS[word] if word in NUMBER_WORDS else int(word)


class WaitMonitor:
    """Wait states of every APB access, by address."""

    def __init__(self, dut):
        self.dut = dut
        self.accesses = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        waits = 0
        while True:
            await FallingEdge(dut.clk)
            if not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
                waits = 0
                continue
            if int(dut.apb_pready.value):
                self.accesses.append((int(dut.apb_paddr.value), int(dut.apb_pwrite.value), waits,
                                      int(dut.cycle_count.value)))
                waits = 0
            else:
                waits += 1

    def stop(self):
        self._task.cancel()

    def reads_in(self, low, high, since):
        return [waits for address, write, waits, cycle in self.accesses
                if not write and low <= address < high and cycle >= since]


async def read_bank_until(env, addresses, table, stop, errors, label, stride=1):
    """Read a table bank over and over until stop() holds, checking every value."""
    reads = 0
    index = 0
    while reads % STOP_CHECK or not await stop():
        seen = await env.read(addresses[index])
        reads += 1
        if seen != table[index] and len(errors) < 20:
            errors.append(f"{label} entry {index}: read {seen:#x}, loaded {table[index]:#x}")
        index = (index + stride) % len(addresses)
    return reads


@cocotb.test()
async def test_table_read_wait(dut):
    """Range window bank read during the chirps and Doppler window bank during the Doppler pass, waits bounded."""
    bound = stated_bound()
    env = FrameEnv(dut, seed_for("table_read_wait"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 1) + 200_000, "table read wait")
    monitor = WaitMonitor(dut)
    await env.start_frames(PROFILE)
    errors = []
    if bound is None:
        errors.append("the interface chapter states no bound on the wait states of a table read")
    env.progress(f"stated bound: {bound} wait states")

    # Range window bank while the ingest windows every sample
    range_table = env.tables[PROFILE.range_window_bank]
    range_addresses = [0x4000 + 0x2000 * PROFILE.range_window_bank + 4 * index
                       for index in range(ingest.WINDOW_ENTRIES)]
    player = cocotb.start_soon(env.run(scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS,
                                                                                      SNR_DB))))
    since = env.cycles()

    async def player_done():
        return player.done()

    reads = await read_bank_until(env, range_addresses, range_table, player_done, errors, "range window", stride=7)
    await player
    range_waits = monitor.reads_in(0x4000 + 0x2000 * PROFILE.range_window_bank,
                                   0x6000 + 0x2000 * PROFILE.range_window_bank, since)
    env.progress(f"range window: {reads} reads during the chirps, longest wait {max(range_waits, default=0)}")

    # Doppler window bank through the Doppler pass
    doppler_table = env.doppler_tables[PROFILE.doppler_window_bank]
    doppler_addresses = [doppler_window_address(PROFILE.doppler_window_bank, index)
                         for index in range(DOPPLER_WINDOW_ENTRIES)]
    start = env.cycles()
    while not await env.read(rp.REG_STATUS) & STATUS_POST_ACTIVE:
        if env.cycles() - start > POST_CYCLES:
            raise AssertionError("post-processing never started")
    since = env.cycles()

    async def post_done():
        return await env.read(rp.REG_FRAMES_DONE) >= 1

    reads = await read_bank_until(env, doppler_addresses, doppler_table, post_done, errors, "Doppler window")
    doppler_waits = monitor.reads_in(doppler_addresses[0], doppler_addresses[-1] + 4, since)
    env.progress(f"Doppler window: {reads} reads during the Doppler pass, "
                 f"longest wait {max(doppler_waits, default=0)}")
    monitor.stop()

    # Compare the longest waits with the stated bound, after contention was seen at least once
    if not any(range_waits + doppler_waits):
        errors.append("no table read waited, so no read met a unit's read of its bank")
    for label, waits in (("range window", range_waits), ("Doppler window", doppler_waits)):
        if len(waits) < MIN_BUSY_READS:
            errors.append(f"{label}: only {len(waits)} reads while the unit read the bank")
        longest = max(waits, default=0)
        if bound is not None and longest > bound:
            errors.append(f"{label}: a read waited {longest} cycles, the bound is {bound}")
        waited = sum(1 for value in waits if value)
        env.progress(f"{label}: {len(waits)} reads, {waited} with a wait state, longest {longest}")
    env.stop_watchdog()
    report(errors, "table read wait")


@cocotb.test()
async def test_table_read_wait_angle(dut):
    """Calibration and array-map banks read through the post-processing of a frame with the angle pass."""
    bound = stated_bound()
    profile = angle_profile()
    env = FrameEnv(dut, seed_for("table_read_wait_angle"))
    await env.reset()
    env.start_watchdog(post_budget(profile, 1) + 200_000, "table read wait, angle pass")
    monitor = WaitMonitor(dut)
    array_map = linear_array(profile.channels, 1 << profile.azimuth_log_size)
    calibration = random_calibration(env.rng)
    await env.start_frames(profile, calibration=calibration, array_map=array_map)
    errors = []
    if bound is None:
        errors.append("the interface chapter states no bound on the wait states of a table read")

    # Play the frame, then read both angle banks until the frame is done
    targets = random_targets(env.rng, profile, TARGETS, SNR_DB)
    await env.run(scene_events(env.rng, profile, targets, array_map=array_map))
    since = env.cycles()
    bank = profile.calibration_bank
    addresses = [fm.calibration_address(bank, channel) for channel in range(CHANNELS)]
    addresses += [fm.array_map_address(bank, channel) for channel in range(CHANNELS)]
    words = list(calibration[:CHANNELS]) + list(array_map[:CHANNELS])

    async def post_done():
        return await env.read(rp.REG_FRAMES_DONE) >= 1

    reads = await read_bank_until(env, addresses, words, post_done, errors, "angle tables")
    monitor.stop()
    waits = monitor.reads_in(fm.calibration_address(bank, 0), fm.calibration_address(bank, CHANNELS), since)
    waits += monitor.reads_in(fm.array_map_address(bank, 0), fm.array_map_address(bank, CHANNELS), since)
    longest = max(waits, default=0)
    env.progress(f"angle tables: {reads} reads through the post-processing, {sum(1 for w in waits if w)} with a "
                 f"wait state, longest {longest}")
    if len(waits) < MIN_BUSY_READS:
        errors.append(f"angle tables: only {len(waits)} reads during the post-processing")
    if bound is not None and longest > bound:
        errors.append(f"angle tables: a read waited {longest} cycles, the bound is {bound}")
    env.stop_watchdog()
    report(errors, "table read wait, angle pass")
