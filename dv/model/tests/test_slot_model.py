"""Frame slot model checks"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import frame as fm  # noqa: E402
from mrs_model import ingest  # noqa: E402
from mrs_model import range_path as rp  # noqa: E402

LIST_PAIR = (0x40_0000, 0x48_0000)
CUBES = (0x10_0000, 0x20_0000, 0x30_0000)


def slots_after(events):
    """Run (kind, number) events through a fresh model and return it."""
    model = fm.FrameSlots()
    for kind, number in events:
        if kind == "start":
            model.frame_start(number)
        elif kind == "start range-only":
            model.frame_start(number, post_enable=False)
        elif kind == "range":
            model.range_end(number)
        elif kind == "doppler":
            model.doppler_start(number)
        elif kind == "post":
            model.post_end(number)
    return model


# Frames 0 in post-processing, 1 waiting and 2 in range processing
FULL = [("start", 0), ("range", 0), ("doppler", 0), ("start", 1), ("range", 1), ("start", 2)]


def test_frames_one_at_a_time_share_slot_0():
    print("a frame done before the next frame-start frees slot 0 for it, lists alternate")
    events = []
    for number in range(4):
        events += [("start", number), ("range", number), ("doppler", number), ("post", number)]
    model = slots_after(events)
    assert [model.decisions[number].slot for number in range(4)] == [0, 0, 0, 0]
    assert [model.frames[number].list_index for number in range(4)] == [0, 1, 0, 1]
    assert model.completed == [0, 1, 2, 3] and model.frames_done == 4
    assert model.aborted == [] and model.irq_status == rp.IRQ_FRAME_DONE


def test_lowest_free_slot():
    print("a frame-start takes the lowest free slot, not the next one in turn")
    model = slots_after([("start", 0), ("start", 1), ("range", 0), ("doppler", 0), ("post", 0), ("start", 2)])
    assert model.decisions[1].slot == 1
    assert model.decisions[2].slot == 0


def test_waiting_frame_gives_way():
    print("no free slot and frame 1 waiting: frame 1 aborted, frame 3 takes slot 1")
    model = slots_after(FULL + [("start", 3)])
    decision = model.decisions[3]
    assert decision == fm.SlotDecision(3, 1, 1)
    assert model.phase(1) == fm.ABORTED and model.aborted == [1]
    assert model.frames_aborted == 1 and model.aborted_frame == 1
    assert model.irq_status == rp.IRQ_FRAME_OVERRUN
    assert model.frames_done == 0 and model.frames[1].list_index is None
    print("the frame in post-processing and the newer waiting frame go on")
    model.post_end(0)
    model.range_end(2)
    assert model.doppler_start(2) == 1
    model.post_end(2)
    assert model.completed == [0, 2] and model.irq_status == rp.IRQ_FRAME_OVERRUN | rp.IRQ_FRAME_DONE


def test_older_of_two_waiting_frames_is_aborted():
    print("frames 1 and 2 both waiting: the older one, frame 1, is aborted")
    model = slots_after(FULL + [("range", 2)])
    assert model.waiting() == [1, 2]
    assert model.decide(3).victim == 1
    assert model.decide(3, started=(1,)).victim == 2


def test_refused_with_two_frames_in_range():
    print("frame 0 in post-processing, frames 1 and 2 in range processing: frame 3 not taken")
    model = slots_after([("start", 0), ("range", 0), ("doppler", 0), ("start", 1), ("start", 2), ("start", 3)])
    assert model.decisions[3] == fm.SlotDecision(3, None)
    assert model.refused == [3] and model.aborted == [] and model.irq_status == 0
    print("the refused frame starts nothing and the next frame-start finds a slot once one is free")
    model.range_end(1)
    assert model.decide(4).victim == 1
    model.post_end(0)
    assert model.decide(4) == fm.SlotDecision(4, 0)


def test_doppler_start_in_the_decision_cycle():
    print("a frame whose Doppler pass starts in the cycle of the frame-start is not waiting")
    model = slots_after([("start", 0), ("range", 0), ("doppler", 0), ("start", 1), ("range", 1), ("start", 2)])
    assert model.decide(3) == fm.SlotDecision(3, 1, 1)
    assert model.decide(3, started=(1,)) == fm.SlotDecision(3, None)


def test_done_in_the_decision_cycle_frees_the_slot():
    print("a frame done in the cycle of the frame-start leaves its slot free, nothing is aborted")
    model = slots_after(FULL + [("post", 0), ("start", 3)])
    assert model.decisions[3] == fm.SlotDecision(3, 0)
    assert model.aborted == [] and model.waiting() == [1]


def test_range_only_frames_never_wait():
    print("a range-only frame is done at its range end, frees its slot and counts as done")
    model = slots_after([("start range-only", 0), ("start range-only", 1), ("range", 0), ("start range-only", 2)])
    assert [model.decisions[number].slot for number in range(3)] == [0, 1, 0]
    assert model.waiting() == [] and model.completed == [0] and model.irq_status == rp.IRQ_FRAME_DONE
    assert model.frames[0].list_index is None


def test_aborted_frame_takes_no_list_base():
    print("list bases alternate per Doppler pass, so the frame after an aborted one takes the other base")
    model = slots_after(FULL + [("start", 3), ("post", 0), ("range", 2), ("doppler", 2)])
    assert model.aborted == [1]
    assert model.frames[0].list_index == 0 and model.frames[2].list_index == 1


def test_rule_errors():
    print("events the rule does not allow are refused by the model")
    model = slots_after(FULL + [("range", 2)])
    with pytest.raises(fm.SlotRuleError):
        model.doppler_start(2)
    with pytest.raises(fm.SlotRuleError):
        model.post_end(1)
    with pytest.raises(fm.SlotRuleError):
        model.range_end(1)
    with pytest.raises(fm.SlotRuleError):
        model.frame_start(3, decision=fm.SlotDecision(3, 0))


def small_frame(number_of_frames=1):
    """Return a range model after frames of random chirps on a small profile."""
    profile = fm.FrameProfile(lane_mask=0x0003, log_size=4, tx_slots=1, log_loops=4, bin_start=0, bin_count=16,
                              group_chirps=16, group_count=1, range_out_shift=2, range_window_enable=False,
                              doppler_window_enable=False, doppler_out_shift=2, range_cube_bases=CUBES,
                              doppler_cube_base=0x50_0000, list_bases=LIST_PAIR)
    rng = np.random.default_rng(5)
    model = rp.RangePathModel()
    model.commit(profile)
    for _ in range(number_of_frames):
        model.frame_start()
        for _ in range(profile.positions):
            shape = (ingest.NUM_LANES, profile.points)
            model.chirp(ingest.Chirp(0, rng.integers(-3000, 3000, shape), rng.integers(-3000, 3000, shape),
                                     np.full(profile.points, 8, dtype=np.int64)))
    return model


def test_place_range_cube():
    print("moving a frame to its slot's cube moves every tile and word by the same offset")
    model = small_frame(2)
    frame = model.frames[1]
    assert frame.base == CUBES[1]
    words, tiles = dict(frame.words), list(frame.tiles)
    fm.place_range_cube(frame, CUBES[0])
    assert frame.base == CUBES[0]
    assert frame.tiles == [address - CUBES[1] + CUBES[0] for address in tiles]
    assert frame.words == {address - CUBES[1] + CUBES[0]: word for address, word in words.items()}
    expected = {rp.tile_address(frame.profile, CUBES[0], 0, 1, 3), rp.tile_address(frame.profile, CUBES[0], 0, 0, 15)}
    assert expected <= set(frame.tiles)


def test_header_slot_and_list_base():
    print("header bits 57:56 give the slot, the list base follows the Doppler pass count")
    model = small_frame(2)
    frame = model.frames[1]
    fm.place_range_cube(frame, CUBES[2])
    image = np.zeros(CUBES[2] // 4 + frame.profile.cube_bytes() // 4, dtype=np.uint32)
    fm.overlay_range(image, frame)
    plain = fm.post_process(frame, image, {})
    placed = fm.post_process(frame, image, {}, list_index=0, slot=2)
    assert plain.list_base == LIST_PAIR[1] and placed.list_base == LIST_PAIR[0]
    assert min(placed.beats) == LIST_PAIR[0] and min(plain.beats) == LIST_PAIR[1]
    assert fm.unpack_header(plain.header)["slot"] == 0
    fields = fm.unpack_header(placed.header)
    assert fields["slot"] == 2 and fields["frame"] == 1
    assert placed.header == plain.header | 2 << 56
    assert placed.records == plain.records and placed.words == plain.words
