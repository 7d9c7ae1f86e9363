"""Ingest unit tests of DDM frames: the TX-slot input is ignored and every chirp is the next loop."""

import random

import cocotb

from test_ingest_blank import (CAUSE_TX_SLOT, MIN_SPACING, NUM_LANES, Bench, burst_value, noise_chirp,
                               profile_of, put)


def quiet_chirp(rng, size, lanes):
    chirp = noise_chirp(rng, size, 800, 100)
    for lane in range(lanes):
        put(chirp, lane, rng.randrange(size), burst_value(rng), 0)
    return chirp


@cocotb.test()
async def test_ddm_slot_input_ignored(dut):
    """A DDM frame stores chirps whose TX-slot inputs are out of range and repeated, one loop per chirp."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(80000))
    rng = random.Random(37)

    # Slot inputs that a TDM frame of one slot would drop: above T, repeated and all 15 values
    slots = [0, 5, 5, 15, 1, 12, 0, 0, 3, 9, 14, 2, 7, 7, 11, 13]
    profile = profile_of(lane_mask=0x0003, log_size=4, tx_slots=1, log_loops=4, group=4, threshold=3000, ddm=True)
    chirps = [dict(quiet_chirp(rng, 16, 2), tx=tx) for tx in slots]
    dut._log.info(f"DDM frame of {len(chirps)} chirps with TX-slot inputs {slots}")
    await bench.frame(profile, chirps, MIN_SPACING)
    dut._log.info(f"{bench.checked} transforms checked, {bench.dropped} drops, {bench.stored} chirps stored")
    assert bench.dropped == 0, f"{bench.dropped} chirps of a DDM frame dropped"
    assert bench.stored == len(slots), f"{bench.stored} chirps stored, expected {len(slots)}"
    assert bench.checked == 2 * len(slots)


@cocotb.test()
async def test_ddm_mode_changes(dut):
    """TDM and DDM frames in turn: the TDM frame drops bad slots, the DDM frames around it drop none."""
    bench = Bench(dut)
    await bench.start()
    cocotb.start_soon(bench.watchdog(120000))
    rng = random.Random(41)
    ddm = profile_of(lane_mask=0x0101, log_size=3, tx_slots=1, log_loops=3, group=2, threshold=3000, ddm=True)
    tdm = profile_of(lane_mask=0x0101, log_size=3, tx_slots=2, log_loops=2, group=2, threshold=3000)
    expected_checked = 0
    expected_drops = 0
    for label, profile, slots in (("DDM", ddm, [3, 3, 0, 1, 9, 9, 9, 2]),
                                  ("TDM", tdm, [0, 1, 1, 0, 0, 3, 1, 0]),
                                  ("DDM", ddm, [1, 0, 2, 0, 15, 4, 4, 8])):
        chirps = [dict(quiet_chirp(rng, 8, NUM_LANES), tx=tx) for tx in slots]
        drops = 0
        if profile is tdm:
            # Loop of slots (0, 1) each, a repeat or a slot at or above T is dropped
            for loop in range(len(slots) // 2):
                first, second = slots[2 * loop:2 * loop + 2]
                drops += int(first >= 2) + int(second >= 2 or second == first)
        dut._log.info(f"{label} frame, TX-slot inputs {slots}, {drops} drops expected")
        await bench.frame(profile, chirps, MIN_SPACING)
        expected_drops += drops
        expected_checked += 2 * (len(slots) - drops)
        assert bench.dropped == expected_drops, f"{bench.dropped} drops after the {label} frame, " \
            f"expected {expected_drops}"
        assert bench.checked == expected_checked, f"{bench.checked} transforms after the {label} frame, " \
            f"expected {expected_checked}"
    tx_drops = [event for event in bench.events if event[1] & 1 << CAUSE_TX_SLOT]
    dut._log.info(f"{len(tx_drops)} TX_SLOT drops, all in the TDM frame")
    assert len(tx_drops) == expected_drops
