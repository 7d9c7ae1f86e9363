"""Ingest and range path model checks"""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import ingest, range_path  # noqa: E402
from mrs_model.range_path import Profile, RangePathModel  # noqa: E402

SPACING = 8


def make_chirp(tx_slot, i, q, gaps=None):
    """Build a chirp from per-lane rows, valids 8 cycles apart."""
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    if gaps is None:
        gaps = np.full(i.shape[1], SPACING, dtype=np.int64)
    return ingest.Chirp(tx_slot=tx_slot, i=i, q=q, gaps=np.asarray(gaps, dtype=np.int64))


def constant_chirp(tx_slot, points, value_i, value_q=0):
    shape = (ingest.NUM_LANES, points)
    return make_chirp(tx_slot, np.full(shape, value_i), np.full(shape, value_q))


def plain_profile(**fields):
    """Small profile with the window off, so conditioned samples are easy to predict."""
    base = Profile(
        lane_mask=0b0101,
        log_size=3,
        tx_slots=2,
        log_loops=4,
        bin_start=0,
        bin_count=8,
        group_chirps=32,
        group_count=1,
        range_out_shift=0,
        range_window_enable=False,
        post_enable=False,
        range_cube_bases=(0x1000, 0x2000, 0x3000),
    )
    return replace(base, **fields)


def test_tile_address_by_hand():
    """Kept bin 17 of channel 3, loop 5, with V = 4 and L = 16."""
    profile = Profile(lane_mask=0b0101, tx_slots=2, log_loops=4, bin_count=32)
    print("checking a hand-computed range-cube address")
    # tile (17 / 16) x V + v = 7, times L plus l = 117, times 64, plus 1 x 4
    assert range_path.tile_address(profile, 0x1000, 17, 3, 5) == 0x1000 + 117 * 64 + 4
    assert range_path.tile_address(profile, 0, 0, 0, 0) == 0
    assert range_path.tile_address(profile, 0, 15, 0, 0) == 60
    assert range_path.tile_address(profile, 0, 0, 0, 1) == 64
    assert range_path.tile_address(profile, 0, 0, 1, 0) == 16 * 64
    assert range_path.tile_address(profile, 0, 16, 0, 0) == 4 * 16 * 64


def test_mean_rounds_half_to_even():
    print("checking rhe of the chirp sum")
    lanes = np.array([[1] * 4 + [2] * 4, [2] * 4 + [3] * 4, [0] * 7 + [-4], [0] * 7 + [4]])
    # sums 12, 20, -4, 4 over 8 samples: 1.5, 2.5, -0.5, 0.5
    assert list(ingest.chirp_mean(lanes, 3)) == [2, 2, 0, 0]


def test_dc_removal_after_reset_and_across_chirps():
    profile = plain_profile()
    state = ingest.IngestModel()
    print("first chirp after reset sees mean 0")
    fate = state.take(constant_chirp(0, 8, 100, -50), 0, profile, None)
    assert fate.stored
    assert np.all(fate.y_i == 100) and np.all(fate.y_q == -50)

    print("second chirp sees the first chirp's mean")
    fate = state.take(constant_chirp(1, 8, 130, 10), 1, profile, None)
    assert np.all(fate.y_i == 30) and np.all(fate.y_q == 60)

    print("a dropped chirp that reaches N valids still updates the mean")
    fate = state.take(constant_chirp(5, 8, 1000, 0), 2, profile, None)
    assert not fate.stored and fate.causes == {ingest.CAUSE_TX_SLOT}
    fate = state.take(constant_chirp(0, 8, 1000, 0), 3, profile, None)
    assert np.all(fate.y_i == 0)

    print("a short chirp leaves the mean alone")
    short = constant_chirp(1, 5, -7000, 0)
    fate = state.take(short, 4, profile, None)
    assert fate.causes == {ingest.CAUSE_SHORT}
    fate = state.take(constant_chirp(0, 8, 1000, 0), 5, profile, None)
    assert np.all(fate.y_i == 0)

    print("reset returns the mean to 0")
    state.reset()
    fate = state.take(constant_chirp(0, 8, 9, 0), 0, profile, None)
    assert np.all(fate.y_i == 9)


def test_dc_disabled_still_tracks():
    profile = plain_profile(dc_enable=False)
    state = ingest.IngestModel()
    state.take(constant_chirp(0, 8, 400), 0, profile, None)
    fate = state.take(constant_chirp(1, 8, 500), 1, profile, None)
    print("DC_ENABLE at 0 subtracts nothing")
    assert np.all(fate.y_i == 500)
    enabled = replace(profile, dc_enable=True)
    fate = state.take(constant_chirp(0, 8, 500), 2, enabled, None)
    print("the mean kept updating while DC removal was off")
    assert np.all(fate.y_i == 0)


def test_each_lane_keeps_its_own_mean():
    profile = plain_profile(lane_mask=0xFFFF)
    state = ingest.IngestModel()
    levels = np.arange(ingest.NUM_LANES) * 100 - 800
    rows = np.repeat(levels[:, None], 8, axis=1)
    state.take(make_chirp(0, rows, -rows), 0, profile, None)
    fate = state.take(make_chirp(1, rows + 3, -rows), 1, profile, None)
    print("every lane subtracts its own previous mean")
    assert np.all(fate.y_i == 3) and np.all(fate.y_q == 0)


def test_reduced_lane_count_ignores_high_mask_bits():
    profile = plain_profile(lane_mask=0x0C03)
    state = ingest.IngestModel(lanes=4)
    levels = np.arange(ingest.NUM_LANES) * 10
    rows = np.repeat(levels[:, None], 8, axis=1)
    fate = state.take(make_chirp(0, rows, rows), 0, profile, None)
    print("a 4-lane ingest stores lanes 0 and 1 of mask 0x0c03")
    assert ingest.lane_ranks(0x0C03, 4) == [0, 1]
    assert fate.y_i.shape[0] == 2
    assert np.all(fate.y_i[:, 0] == [0, 10])


def test_window_index_symmetry():
    print("window index is min(n, N - 1 - n)")
    assert list(ingest.window_index(8)) == [0, 1, 2, 3, 3, 2, 1, 0]
    for log_size in range(3, 13):
        points = 1 << log_size
        index = ingest.window_index(points)
        assert np.array_equal(index, index[::-1])
        assert index.max() == points // 2 - 1
        assert index.max() < ingest.WINDOW_ENTRIES


def test_window_and_saturation():
    profile = plain_profile(range_window_enable=True, dc_enable=False)
    table = [ingest.WINDOW_UNITY // 2, ingest.WINDOW_UNITY, 3 * ingest.WINDOW_UNITY // 2, (1 << 18) - 1] + [0] * 2044
    state = ingest.IngestModel()
    rows = np.full((ingest.NUM_LANES, 8), 30001)
    fate = state.take(make_chirp(0, rows, -rows), 0, profile, table)
    print("window scales with round-half-even and saturates to 16 bits")
    # 30001 / 2 = 15000.5 rounds to 15000; 1.5 and 2.0 overflow 16 bits
    assert list(fate.y_i[0]) == [15000, 30001, 32767, 32767, 32767, 32767, 30001, 15000]
    assert list(fate.y_q[0]) == [-15000, -30001, -32768, -32768, -32768, -32768, -30001, -15000]


def test_spacing_extra_and_short():
    profile = plain_profile()
    state = ingest.IngestModel()
    gaps = np.full(8, SPACING)
    gaps[4] = SPACING - 1
    chirp = constant_chirp(0, 8, 1)
    chirp.gaps = gaps
    print("valids closer than 8 cycles drop the chirp")
    assert state.take(chirp, 0, profile, None).causes == {ingest.CAUSE_SPACING}
    print("a chirp records every cause that applies to it")
    short = constant_chirp(3, 5, 1)
    short.gaps = np.array([0, SPACING, 2, SPACING, SPACING])
    fate = ingest.IngestModel().take(short, 0, profile, None, no_buffer=True)
    assert fate.causes == {ingest.CAUSE_NO_BUFFER, ingest.CAUSE_SHORT, ingest.CAUSE_TX_SLOT, ingest.CAUSE_SPACING}
    fate = ingest.IngestModel().take(constant_chirp(0, 5, 1), 0, profile, None, no_buffer=True)
    assert fate.causes == {ingest.CAUSE_NO_BUFFER, ingest.CAUSE_SHORT}
    fate = ingest.IngestModel().take(constant_chirp(2, 8, 1), 0, profile, None, no_buffer=True)
    assert fate.causes == {ingest.CAUSE_NO_BUFFER, ingest.CAUSE_TX_SLOT}
    print("valids beyond N are counted and the chirp is kept")
    fate = state.take(constant_chirp(1, 11, 1), 1, profile, None)
    assert fate.stored and fate.extra_samples == 3


def led_chirp(tx_slot, points, lead, first_gap=SPACING, valids=None):
    """Return a chirp whose chirp-start comes lead cycles after the valid before it."""
    chirp = constant_chirp(tx_slot, points if valids is None else valids, 1)
    chirp.gaps[0] = first_gap
    chirp.lead = lead
    return chirp


def test_spacing_from_the_valid_before():
    profile = plain_profile()
    spacing = {ingest.CAUSE_SPACING}
    print("a first valid 7 cycles after the valid before drops the chirp, with or without a chirp-start between")
    for lead, first_gap in ((7, 0), (6, 1), (3, 4), (1, 6)):
        fate = ingest.IngestModel().take(led_chirp(0, 8, lead, first_gap), 0, profile, None)
        assert fate.causes == spacing and not fate.stored, (lead, first_gap)

    print("8 and 9 cycles keep it")
    for total in (8, 9):
        for first_gap in (0, 1, total - 1):
            fate = ingest.IngestModel().take(led_chirp(0, 8, total - first_gap, first_gap), 0, profile, None)
            assert fate.stored and not fate.causes, (total, first_gap)

    print("without a lead only the chirp's own valids are spaced")
    fate = ingest.IngestModel().take(led_chirp(0, 8, None, 0), 0, profile, None)
    assert fate.stored

    print("valids beyond N do not count for the chirp, close or not")
    chirp = led_chirp(1, 8, 20, valids=11)
    chirp.gaps[9] = 1
    fate = ingest.IngestModel().take(chirp, 0, profile, None)
    assert fate.stored and fate.extra_samples == 3

    print("a close first valid of a short chirp adds SPACING to SHORT")
    fate = ingest.IngestModel().take(led_chirp(0, 8, 5, 2, valids=5), 0, profile, None)
    assert fate.causes == {ingest.CAUSE_SHORT, ingest.CAUSE_SPACING}
    assert list(ingest.valid_spacing(led_chirp(0, 8, 5, 2, valids=5), 8)) == [7, 8, 8, 8, 8]


def test_close_chirp_after_a_kept_chirp():
    profile = plain_profile(log_size=4, bin_count=16)
    points = profile.points
    model = RangePathModel()
    model.commit(profile)
    frame = model.frame_start()
    assert frame.profile == profile
    print("a stray valid before the first chirp-start counts as an extra sample")
    model.stray_valids(0)
    assert model.irq_status == 0
    model.stray_valids()
    assert model.counters["extra_samples"] == 1
    assert model.irq_status & range_path.IRQ_EXTRA_SAMPLES

    print("chirp 1 starts 7 cycles after the last valid of chirp 0: chirp 1 dropped, chirp 0 kept")
    model.chirp(led_chirp(0, points, 9, 0))
    model.chirp(led_chirp(1, points, 7, 0))
    model.chirp(led_chirp(0, points, 8, 0, valids=points + 2))
    model.chirp(led_chirp(1, points, 4, 3))
    model.chirp(led_chirp(0, points, 8, 1))
    assert [fate.stored for fate in frame.fates] == [True, False, True, False, True]
    assert model.counters["chirps_dropped"] == 2
    assert model.counters["drop_cause"] == 1 << ingest.CAUSE_SPACING
    assert model.counters["extra_samples"] == 3
    assert model.counters["chirps_stored"] == 3
    assert len(frame.tiles) == 3 * profile.lanes


def test_repeated_tx_slot_in_a_loop():
    profile = plain_profile(tx_slots=3)
    state = ingest.IngestModel()
    tx_slot = {ingest.CAUSE_TX_SLOT}

    def take(position, slot, points=8):
        return state.take(constant_chirp(slot, points, position), position, profile, None)

    print("a repeat in the middle and at the end of a loop is dropped as TX_SLOT, the first chirp kept")
    fates = [take(position, slot) for position, slot in enumerate((0, 0, 2, 1, 2, 2))]
    assert [fate.stored for fate in fates] == [True, False, True, True, True, False]
    assert fates[1].causes == tx_slot and fates[5].causes == tx_slot

    print("the next loop starts with no slot taken")
    fates = [take(position, slot) for position, slot in enumerate((2, 1, 0), start=6)]
    assert all(fate.stored for fate in fates)

    print("a dropped chirp still takes its slot, and a slot of T or above takes none")
    fates = [take(9, 1, points=5), take(10, 1), take(11, 0)]
    assert fates[0].causes == {ingest.CAUSE_SHORT} and fates[1].causes == tx_slot and fates[2].stored
    fates = [take(12, 4), take(13, 4), take(14, 0)]
    assert fates[0].causes == tx_slot and fates[1].causes == tx_slot and fates[2].stored

    print("a new frame starts at position 0 with no slot taken")
    take(15, 0)
    assert take(0, 0).stored


def test_repeated_tx_slot_keeps_the_first_tile():
    profile = plain_profile(lane_mask=0x0001, log_size=4, bin_count=16, tx_slots=2, log_loops=4, dc_enable=False)
    assert profile.violations() == []

    def play(slots):
        model = RangePathModel()
        model.commit(profile)
        frame = model.frame_start()
        for position, slot in enumerate(slots):
            model.chirp(constant_chirp(slot, profile.points, 100 * (position + 1)))
        model.end_frame()
        return model, frame

    def tile_words(frame, slot, loop):
        first = range_path.tile_address(profile, frame.base, 0, slot, loop)
        return [frame.words.get(first + 4 * kept) for kept in range(profile.bin_count)]

    print("T = 2, L = 16, one lane, position 2 carries TX slot 1, so position 3 repeats it")
    slots = [position % 2 for position in range(profile.positions)]
    slots[2] = 1
    model, frame = play(slots)
    assert [fate.position for fate in frame.fates if not fate.stored] == [3]
    assert model.counters["chirps_stored"] == 31
    assert model.counters["chirps_dropped"] == 1
    assert model.counters["drop_cause"] == 1 << ingest.CAUSE_TX_SLOT
    assert frame.dropped == 1
    assert len(frame.tiles) == len(set(frame.tiles)) == 31

    print("loop 1 keeps the tile of position 2, and its slot 0 stays unwritten")
    _, first_only = play(slots[:3])
    _, repeat_stored = play(slots[:2] + [0, 1])
    assert tile_words(frame, 1, 1) == tile_words(first_only, 1, 1)
    assert tile_words(frame, 1, 1) != tile_words(repeat_stored, 1, 1)
    assert tile_words(frame, 0, 1) == [None] * profile.bin_count


def test_frame_cube_and_counters():
    profile = plain_profile(range_window_enable=False, bin_start=2, bin_count=16, log_size=5)
    model = RangePathModel()
    model.commit(profile)
    rng = np.random.default_rng(5)
    frame = model.frame_start()
    print("frame of 32 positions, position 3 short, 30 and 31 missing")
    for position in range(30):
        points = 20 if position == 3 else 32
        shape = (ingest.NUM_LANES, points)
        chirp = make_chirp(position % 2, rng.integers(-3000, 3000, shape), rng.integers(-3000, 3000, shape))
        model.chirp(chirp)
    model.end_frame()

    assert frame.base == 0x1000
    assert len(frame.stored) == 29
    assert frame.missing == 2
    assert model.counters["chirps_stored"] == 29
    assert model.counters["chirps_dropped"] == 3
    assert model.counters["drop_cause"] == 1 << ingest.CAUSE_SHORT | 1 << ingest.CAUSE_MISSING
    assert model.counters["busy_cycles"] == 29 * 2 * 32
    assert model.irq_status & range_path.IRQ_CHIRP_DROP
    assert model.irq_status & range_path.IRQ_FRAME_DONE

    print("every stored chirp fills K words per channel, nothing else")
    assert len(frame.words) == 29 * 2 * 16
    assert len(frame.tiles) == 29 * 2
    assert all((address - frame.base) % range_path.TILE_BYTES == 0 for address in frame.tiles)
    assert max(frame.words) < frame.base + profile.cube_bytes()
    short_loop = 3 // profile.tx_slots
    for channel in (2, 3):
        assert range_path.tile_address(profile, frame.base, 0, channel, short_loop) not in frame.words

    print("the next frame takes the second cube base and a refused commit keeps the profile")
    model.commit(replace(profile, bin_start=20))
    second = model.frame_start()
    assert second.base == 0x2000
    assert second.profile == profile
    assert model.counters["config_errors"] == 1
    assert model.irq_status & range_path.IRQ_CONFIG_ERROR


def test_frame_without_slot():
    profile = plain_profile(range_window_enable=False, bin_start=2, bin_count=16, log_size=5)
    model = RangePathModel()
    model.commit(profile)
    rng = np.random.default_rng(6)
    shape = (ingest.NUM_LANES, 32)

    def chirp(position):
        return make_chirp(position % 2, rng.integers(-3000, 3000, shape), rng.integers(-3000, 3000, shape))

    model.frame_start()
    for position in range(profile.positions):
        model.chirp(chirp(position))
    stored = model.counters["chirps_stored"]

    print("a frame without a slot drops every chirp, beyond T x L too, and takes no pending commit")
    model.commit(replace(profile, bin_start=20))
    untaken = model.frame_start(taken=False)
    assert untaken.profile == profile
    for position in range(profile.positions + 5):
        fate = model.chirp(chirp(position))
        assert fate is not None and fate.causes == {ingest.CAUSE_NO_BUFFER}
    assert model.pending is not None

    print("a frame without a slot cut short counts no missing chirps and no FRAME_DONE")
    done = model.counters["frames_done"]
    model.end_frame()
    model.frame_start(taken=False)
    for position in range(3):
        model.chirp(chirp(position))
    model.end_frame()
    assert model.counters["chirps_stored"] == stored
    assert model.counters["chirps_dropped"] == profile.positions + 5 + 3
    assert model.counters["drop_cause"] == 1 << ingest.CAUSE_NO_BUFFER
    assert model.counters["extra_chirps"] == 0
    assert model.counters["frames_done"] == done

    print("a chirp-start after the end of such a frame is extra")
    assert model.chirp(chirp(0)) is None
    assert model.counters["extra_chirps"] == 1


def test_limit_check():
    print("reset profile passes the commit check")
    assert Profile().violations() == []
    assert range_path.largest_group(Profile()) == 16
    bad = {
        "bin window": Profile(bin_start=16),
        "group": Profile(group_chirps=12),
        "lane mask": Profile(lane_mask=0),
        "stage shift": Profile(range_schedule=(0, 0, 0, 3, 0, 0, 0)),
        "half": Profile(log_size=12, lane_mask=0x1F),
        "bin count": Profile(bin_count=36),
        "bin count below 8": Profile(bin_count=0),
    }
    for name, profile in bad.items():
        print(f"refused: {name}")
        assert profile.violations(), name
    print("K = 40, a multiple of 8, passes")
    assert Profile(bin_count=40).violations() == []


@pytest.mark.parametrize("log_size", [8, 12])
def test_tiles_cover_the_cube(log_size):
    """Every word of a full cube is written exactly once."""
    profile = Profile(log_size=log_size, bin_count=1 << log_size, lane_mask=0x3, tx_slots=1, log_loops=4)
    seen = set()
    for loop in range(profile.loops):
        for channel in range(profile.channels):
            for kept in range(profile.bin_count):
                seen.add(range_path.tile_address(profile, 0, kept, channel, loop))
    print(f"{len(seen)} distinct words for N = {profile.points}")
    assert len(seen) == profile.cube_bytes() // range_path.WORD_BYTES
    assert max(seen) == profile.cube_bytes() - range_path.WORD_BYTES
