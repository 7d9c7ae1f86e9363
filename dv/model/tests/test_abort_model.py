"""Slot, list-base and aborted-header model checks"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import abort  # noqa: E402
from mrs_model import detection as det  # noqa: E402
from mrs_model import range_path as rp  # noqa: E402

MARGIN = 16


def releases(table):
    return lambda number, slot: table.get(number)


def test_lowest_free_slot():
    # Frame 0 done long before frame 1 starts, so frame 1 takes slot 0 again
    assert abort.choose_slot(1, 5000, {0: 0}, releases({0: 1000}), MARGIN).slot == 0
    # Frame 0 live, frame 1 takes slot 1, frame 2 slot 2
    assert abort.choose_slot(1, 5000, {0: 0}, releases({}), MARGIN).slot == 1
    assert abort.choose_slot(2, 6000, {0: 0, 1: 1}, releases({}), MARGIN).slot == 2
    # Slot 0 released before slot 1's holder, both before the start
    assert abort.choose_slot(3, 9000, {0: 0, 1: 1, 2: 2}, releases({1: 100, 0: 200}), MARGIN).slot == 0


def test_release_near_start_is_ambiguous():
    choice = abort.choose_slot(2, 5000, {0: 0, 1: 1}, releases({0: 5004}), MARGIN)
    assert choice.ambiguous and choice.candidates == (0, 2)
    choice = abort.choose_slot(3, 5000, {0: 0, 1: 1, 2: 2}, releases({1: 4990}), MARGIN)
    assert choice.candidates == (1,)


def test_no_slot():
    choice = abort.choose_slot(3, 5000, {0: 0, 1: 1, 2: 2}, releases({}), MARGIN)
    assert choice.slot is None and choice.held == (0, 1, 2)


def frames(post, taken=None):
    taken = taken or [True] * len(post)
    result = []
    for number, enable in enumerate(post):
        frame = rp.FrameResult(number=number, profile=rp.Profile(post_enable=enable), base=0, taken=taken[number])
        result.append(frame)
    return result


def test_list_order_follows_doppler_starts():
    assert abort.list_order(frames([True] * 4)) == {0: 0, 1: 1, 2: 0, 3: 1}
    # A range-only frame, a frame not taken and a frame aborted while waiting start no Doppler pass
    order = abort.list_order(frames([True, False, True, True, True], [True, True, False, True, True]), skipped={3})
    assert order == {0: 0, 4: 1}


def test_header_slot_and_abort_bit():
    frame = rp.FrameResult(number=7, profile=rp.Profile(), base=0, missing=2)
    header = abort.aborted_header(frame, 2, fft_overflow=True)
    assert header & abort.ABORTED_BIT
    assert abort.header_slot(header) == 2
    assert header >> 32 & 0x1FFF == 0
    assert header & 0xFFFF_FFFF == 7
    assert abort.with_slot(abort.with_slot(det.header(7, 3, 0), 1), 2) == abort.with_slot(det.header(7, 3, 0), 2)


def test_rebase_moves_tiles():
    frame = rp.FrameResult(number=0, profile=rp.Profile(), base=0x1000, words={0x1000: 5, 0x1004: 6},
                           tiles=[0x1000])
    assert abort.rebase(frame, 0x9000)
    assert frame.words == {0x9000: 5, 0x9004: 6} and frame.tiles == [0x9000] and frame.base == 0x9000
    assert not abort.rebase(frame, 0x9000)
