"""Descriptor slots, list bases and aborted frames"""

from dataclasses import dataclass

from . import detection as det
from . import range_path as rp

SLOTS = 3
LIST_BASES = 2
BEAT_BYTES = 32
SLOT_SHIFT = 56
SLOT_MASK = 0x3 << SLOT_SHIFT
ABORTED_BIT = 1 << 49


@dataclass
class SlotChoice:
    """Slot taken by one frame-start, and the slots that the observed timing leaves open."""

    number: int
    slot: int | None
    candidates: tuple = ()
    held: tuple = ()

    @property
    def ambiguous(self) -> bool:
        return len(self.candidates) > 1


def with_slot(header: int, slot: int) -> int:
    """Put the descriptor slot into bits 57:56 of a list header."""
    if not 0 <= slot < SLOTS:
        raise ValueError(f"descriptor slot {slot} out of range")
    return header & ~SLOT_MASK | slot << SLOT_SHIFT


def header_slot(header: int) -> int:
    return header >> SLOT_SHIFT & 0x3


def aborted_header(frame: rp.FrameResult, slot: int, fft_overflow: bool = False, read_error: bool = False,
                   write_error: bool = False) -> int:
    """Return the header of a frame aborted in post-processing: bit 49, count 0 and the frame's own flags."""
    flags = det.HeaderFlags(aborted=True, write_error=write_error, read_error=read_error,
                            dropped_chirps=frame.dropped, fft_overflow=fft_overflow, blanked=frame.blanked)
    return with_slot(det.header(frame.number, 0, 0, flags), slot)


def choose_slot(number, start, holders, release, margin):
    """Apply the slot rule to a frame-start seen at cycle start.

    holders maps a slot to the number of the frame last placed in it, and
    release(number, slot) gives the cycle at which that frame was seen done,
    or None while it is live. A release within margin cycles of the
    frame-start may fall on either side of the decision, so every slot that
    the rule could pick is returned as a candidate, lowest first.
    """
    free, maybe, held = [], [], []
    for slot in range(SLOTS):
        holder = holders.get(slot)
        if holder is None:
            free.append(slot)
            continue
        done = release(holder, slot)
        if done is None or done > start + margin:
            held.append(slot)
        elif done < start - margin:
            free.append(slot)
        else:
            maybe.append(slot)
    if not free and not maybe:
        return SlotChoice(number, None, (), tuple(held))
    lowest = min(free) if free else SLOTS
    candidates = tuple(sorted(slot for slot in maybe if slot < lowest)) + ((lowest,) if free else ())
    if not free:
        candidates = tuple(sorted(maybe))
    return SlotChoice(number, candidates[0], candidates, tuple(held))


def list_order(frames, skipped=()):
    """Return the list-base index of each frame that starts its Doppler pass, by frame number.

    Doppler passes start in frame order, one per taken frame with
    post-processing that was not aborted while waiting (skipped), and the
    bases alternate from LIST_BASE_0 after reset.
    """
    order = {}
    index = 0
    for frame in sorted(frames, key=lambda frame: frame.number):
        if frame.taken and frame.profile.post_enable and frame.number not in skipped:
            order[frame.number] = index
            index ^= 1
    return order


def rebase(frame: rp.FrameResult, base: int) -> bool:
    """Move a frame's modelled range tiles to another cube base; return True when it moved."""
    shift = base - frame.base
    if shift == 0:
        return False
    frame.words = {address + shift: word for address, word in frame.words.items()}
    frame.tiles = [address + shift for address in frame.tiles]
    frame.base = base
    return True


def place_result(result, slot: int, base: int):
    """Give a frame's post-processing result its slot in the header and its list at base."""
    result.header = with_slot(result.header, slot)
    beats = {base: result.header}
    for index, record in enumerate(result.records):
        beats[base + BEAT_BYTES * (1 + index)] = record
    result.beats = beats
    return result
