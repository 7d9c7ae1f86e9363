"""Frame slot model checks"""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import detection as det  # noqa: E402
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
    print("frame 0 done, frame 3 in range: frame 2 gives way when frame 1 starts in the decision cycle")
    model = slots_after(FULL + [("range", 2), ("post", 0), ("start", 3)])
    assert model.decisions[3] == fm.SlotDecision(3, 0)
    assert model.decide(4).victim == 1
    assert model.decide(4, started=(1,)).victim == 2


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
    model = slots_after([("start", 0), ("start", 1), ("start", 2), ("range", 0)])
    assert model.decide(3) == fm.SlotDecision(3, 0, 0)
    assert model.decide(3, started=(0,)) == fm.SlotDecision(3, None)
    assert model.in_phase(fm.RANGE) == [1, 2]


def test_doppler_pass_waits_for_the_header():
    print("frame 1 waits while frame 0 is in post-processing, and may start once its header has its response")
    model = slots_after(FULL)
    assert model.can_start() is None
    with pytest.raises(fm.SlotRuleError):
        model.doppler_start(1)
    with pytest.raises(fm.SlotRuleError):
        model.decide(3, started=(1,))
    model.post_end(0)
    assert model.can_start() == 1
    assert model.doppler_start(1) == 1
    assert model.in_phase(fm.POST) == [1]


def legal_events(model, next_number):
    events = [("start", next_number)]
    events += [("range", number) for number in model.in_phase(fm.RANGE)]
    events += [("post", number) for number in model.in_phase(fm.POST)]
    if model.can_start() is not None:
        events.append(("doppler", model.can_start()))
    return events


def test_refused_only_with_two_frames_in_range():
    print("random walks over the legal events: one frame at most in post-processing, and every refused frame-start, "
          "with or without a Doppler start in its cycle, finds two or three frames in range processing")
    rng = np.random.default_rng(11)
    refusals = 0
    for _ in range(200):
        model = fm.FrameSlots()
        number = 0
        for _ in range(60):
            choices = legal_events(model, number)
            kind, frame = choices[rng.integers(len(choices))]
            if kind == "start":
                startable = model.can_start()
                for started in ((), (startable,)) if startable is not None else ((),):
                    if not model.decide(number, started).taken:
                        refusals += 1
                        assert len(model.in_phase(fm.RANGE)) >= 2, (model.slots, started)
                model.frame_start(number)
                number += 1
            else:
                apply = {"range": model.range_end, "doppler": model.doppler_start, "post": model.post_end}
                apply[kind](frame)
            assert len(model.in_phase(fm.POST)) <= 1
    print(f"{refusals} refused frame-starts, each with two or more frames in range processing")
    assert refusals > 0


def test_decision_from_slots_seen():
    print("slots seen from outside: frame 5 in post-processing, 6 and 7 waiting, so frame 8 aborts frame 6")
    live = [fm.SlotFrame(5, 2, True, fm.POST), fm.SlotFrame(6, 0, True, fm.WAITING), fm.SlotFrame(7, 1, True, fm.WAITING)]
    assert fm.FrameSlots.holding(live).decide(8) == fm.SlotDecision(8, 0, 6)
    print("the same with frame 5 done and frame 6 granted its Doppler pass in the decision cycle")
    assert fm.FrameSlots.holding(live[1:]).decide(8, (6,)) == fm.SlotDecision(8, 2)
    with pytest.raises(fm.SlotRuleError):
        fm.FrameSlots.holding(live).decide(8, (6,))
    with pytest.raises(fm.SlotRuleError):
        fm.FrameSlots.holding(live + [fm.SlotFrame(9, 0, True)])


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
        model.doppler_start(1)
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
    assert fm.place_range_cube(frame, CUBES[0])
    assert not fm.place_range_cube(frame, CUBES[0])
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


def test_aborted_header_and_slot_field():
    print("an aborted header has bit 49, count 0, the frame's own flags and the slot in bits 57:56")
    frame = rp.FrameResult(number=7, profile=rp.Profile(), base=0, missing=2)
    header = fm.aborted_header(frame, 2, fft_overflow=True)
    fields = fm.unpack_header(header)
    assert header & fm.HEADER_ABORTED and fields["aborted"] == 1
    assert fields["slot"] == 2 and fields["count"] == 0 and fields["frame"] == 7
    assert fields["fft_overflow"] == 1 and fields["dropped"] == 1 and fields["dropped_count"] == 2
    assert fm.with_slot(fm.with_slot(det.header(7, 3, 0), 1), 2) == fm.with_slot(det.header(7, 3, 0), 2)
    with pytest.raises(ValueError):
        fm.with_slot(0, 3)


# ---------------------------------------------------------------------------
# The slot model run on releases seen at the bus

MARGIN = 16


def replay_of(done):
    """Return a replay whose frames are seen done at the cycles in done, and live otherwise."""
    return fm.SlotReplay(lambda number: done.get(number), MARGIN)


def test_replay_lowest_free_slot():
    print("frame 0 seen done long before frame 1 starts, so frame 1 takes slot 0 again")
    replay = replay_of({0: 1000})
    assert replay.frame_start(0, 0).slot == 0
    assert replay.frame_start(1, 5000).slot == 0
    print("frames 0 and 1 live, so frame 2 takes slot 2")
    replay = replay_of({})
    assert [replay.frame_start(number, 1000 * number).slot for number in range(3)] == [0, 1, 2]
    print("slot 1 released before slot 0, both well before frame 3: frame 3 takes slot 0")
    replay = replay_of({1: 3000, 0: 4000})
    for number in range(3):
        replay.frame_start(number, 10 * number)
    assert replay.frame_start(3, 9000).slot == 0
    assert replay.slots.completed == [1, 0] and replay.errors == []


def test_replay_release_near_start_is_ambiguous():
    print("frame 0 seen done 4 cycles after frame 2 starts: slot 0 or slot 2, the first write decides")
    replay = replay_of({0: 5004})
    replay.frame_start(0, 0)
    replay.frame_start(1, 100)
    choice = replay.frame_start(2, 5000, pick=lambda candidates: 2)
    assert choice.ambiguous and choice.candidates == (0, 2) and choice.slot == 2
    assert replay.slots.decisions[2] == fm.SlotDecision(2, 2)
    print("with no write to decide, the lowest candidate is taken")
    replay = replay_of({0: 5004})
    replay.frame_start(0, 0)
    replay.frame_start(1, 100)
    assert replay.frame_start(2, 5000).slot == 0 and replay.slots.completed == [0]
    print("every slot held and frame 1 seen done 10 cycles before frame 3: slot 1 is the only candidate")
    replay = replay_of({1: 4990})
    for number in range(3):
        replay.frame_start(number, 10 * number)
    choice = replay.frame_start(3, 5000)
    assert choice.candidates == (1,) and choice.slot == 1


def test_replay_releases_keep_their_order():
    print("frames 0 and 1 seen done near frame 3's start, frame 0 first: frame 1's slot only with frame 0's")
    replay = replay_of({0: 4995, 1: 5005})
    for number in range(3):
        replay.frame_start(number, 10 * number)
    choice = replay.frame_start(3, 5000)
    assert choice.candidates == (0,)
    assert replay.slots.completed == [0] and [replay.slots.frames[0].list_index] == [0]


def test_replay_no_slot():
    print("every slot held by a live frame: frame 3 is not taken")
    replay = replay_of({})
    for number in range(3):
        replay.frame_start(number, 10 * number)
    choice = replay.frame_start(3, 5000)
    assert choice.slot is None and choice.held == (0, 1, 2) and choice.candidates == ()
    assert replay.slots.refused == [3]


def test_replay_waiting_frame_aborted():
    print("frame 3 waiting and named as aborted by frame 4: frame 4 takes its slot, by the rule or as seen")
    for given in (None, 2):
        replay = replay_of({})
        for number in range(4):
            replay.frame_start(number, 10 * number)
        choice = replay.frame_start(4, 5000, slot=given, victim=2)
        assert choice.slot == 2 and replay.slots.aborted == [2] and replay.errors == []


def test_replay_given_slot_held():
    print("a slot seen taken while its frame is still live is a rule error")
    replay = replay_of({})
    replay.frame_start(0, 0)
    replay.frame_start(1, 100, slot=0)
    assert replay.errors and "held by frame 0" in replay.errors[0]


def test_replay_list_bases_follow_doppler_starts():
    print("four frames one at a time: list bases alternate")
    replay = replay_of({number: 1000 * number + 900 for number in range(4)})
    for number in range(4):
        replay.frame_start(number, 1000 * number)
    replay.drain()
    assert [replay.slots.frames[number].list_index for number in range(4)] == [0, 1, 0, 1]
    print("a range-only frame and a frame aborted while waiting start no Doppler pass, a live frame takes its turn")
    replay = replay_of({1: 1500})
    replay.frame_start(0, 0)
    replay.frame_start(1, 100, post_enable=False)
    replay.frame_start(3, 1000)
    replay.frame_start(4, 2000, slot=1)
    replay.frame_start(5, 3000, slot=2, victim=3)
    replay.drain()
    indices = {number: frame.list_index for number, frame in replay.slots.frames.items()}
    assert indices == {0: 0, 1: None, 3: None, 4: 1, 5: 0}
    assert replay.slots.aborted == [3] and replay.errors == []
