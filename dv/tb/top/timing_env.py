"""Cycle-exact host accesses and frame events"""

import heapq
import math
import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from frame_env import LIST_BASES
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import (CHIRP_START_BIT, CLOCK_PERIOD_PS, CUBE_BASES, DELAY_SHIFT, FRAME_START_BIT, VALID_BIT,
                     player_records)

APB_WAIT_LIMIT = 16

# Delays of the STATUS table and of FRAME_DONE, from the handshake or frame-start that causes them
STATUS_SET = 5
RANGE_CLEAR = 6
POST_CLEAR = 6
POST_START = 7
DONE_DELAY = 7

STATUS_RANGE_ACTIVE = 1 << 0
STATUS_POST_ACTIVE = 1 << 1
STATUS_LIVE_SHIFT = 2


class MissedCycle(Exception):
    """An access asked for a cycle that has already passed."""


# ---------------------------------------------------------------------------
# Host port, pin by pin


@dataclass
class Access:
    cycle: int
    address: int
    write: bool
    value: int
    error: int
    waits: int


class PinHost:
    """APB accesses whose access cycle is chosen, sampled at the falling edge of each cycle.

    The access cycle is the first cycle with PENABLE high. Only one access runs
    at a time, and the APB master of the environment must be idle meanwhile.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.log = []
        self.edge = None

    async def falling(self, cycle):
        """Return at the falling edge inside the given cycle."""
        dut = self.dut

        # Stay on the falling edge that ended the last access, so accesses can run back to back
        if self.edge == (get_sim_time(), cycle):
            return
        await FallingEdge(dut.clk)
        now = int(dut.cycle_count.value)
        if now > cycle:
            raise MissedCycle(f"cycle {cycle} asked for at cycle {now}")
        if cycle - now > 2:
            await Timer((cycle - now - 1) * CLOCK_PERIOD_PS + CLOCK_PERIOD_PS // 4, unit="ps")
            await FallingEdge(dut.clk)
        while int(dut.cycle_count.value) < cycle:
            await FallingEdge(dut.clk)
        if int(dut.cycle_count.value) != cycle:
            raise MissedCycle(f"cycle {cycle} passed while waiting")

    async def access(self, address, value=None, cycle=None):
        """Run one access with its access phase in cycle, or as soon as possible; return the Access."""
        dut = self.dut
        if cycle is None:
            await FallingEdge(dut.clk)
        else:
            await self.falling(cycle - 1)

        # Setup phase, then the access phase from the next falling edge
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(value is not None)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = 0 if value is None else value
        await FallingEdge(dut.clk)
        dut.apb_penable.value = 1
        await ReadOnly()
        waits = 0
        while not int(dut.apb_pready.value):
            if waits >= APB_WAIT_LIMIT:
                raise AssertionError(f"access to {address:#06x} still waiting after {waits} cycles")
            await RisingEdge(dut.clk)
            await ReadOnly()
            waits += 1
        done = Access(int(dut.cycle_count.value), address, value is not None,
                      int(dut.apb_prdata.value) if value is None else value, int(dut.apb_pslverr.value), waits)
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        self.edge = (get_sim_time(), int(dut.cycle_count.value))
        self.log.append(done)
        return done

    async def read(self, address, cycle=None):
        return await self.access(address, None, cycle)

    async def write(self, address, value, cycle=None):
        return await self.access(address, value, cycle)


# ---------------------------------------------------------------------------
# Player timing


async def load_player(env, events=None, records=None):
    """Start the player on events or on ready records and return the cycle of the load pulse."""
    dut = env.dut
    records = player_records(events) if records is None else records
    os.makedirs(os.path.dirname(env.player_file) or ".", exist_ok=True)
    np.savetxt(env.player_file, records, fmt="%08x", delimiter="")
    dut.player_length.value = len(records)
    dut.player_load.value = 1
    await RisingEdge(dut.clk)
    dut.player_load.value = 0
    return int(dut.cycle_count.value)


async def record_cycle(env, index):
    """Return the cycle in which the player drives record index, seen at least two cycles ahead."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        if int(dut.player_busy.value) and int(dut.player_index.value) == index:
            wait = int(dut.player_wait.value)
            if wait < 2:
                raise MissedCycle(f"record {index} comes {wait} cycles from now")
            return int(dut.cycle_count.value) + wait

        # Fail when the record has already been played
        if int(dut.player_busy.value) and int(dut.player_index.value) > index:
            raise MissedCycle(f"record {index} already played")


async def player_idle(env, limit):
    start = env.cycles()
    while int(env.dut.player_busy.value) or int(env.dut.player_load.value):
        if env.cycles() - start > limit:
            raise AssertionError(f"player still busy after {limit} cycles")
        await env.clock_cycles(16)


# ---------------------------------------------------------------------------
# Frame events at the ports


@dataclass
class FrameTimes:
    """Cycles of one frame's events at the ports."""

    number: int
    post: bool
    tiles: int
    start: int
    taken: bool = True
    slot: int | None = None
    range_end: int | None = None
    post_start: int | None = None
    header: int | None = None
    aborted_at: int | None = None
    at_once: bool | None = None
    next_post: object = None
    range_issued: int = 0
    range_answered: int = 0


class FrameWatch:
    """Follows frame-starts and AW and B handshakes at the falling edge of every cycle.

    A range tile belongs to the frame that holds the slot of its cube base, and
    a header (a write to a list base itself) to the frame in post-processing.
    The slot rule of the model gives the slot at each frame-start, and a phase
    that ends in a cycle is seen by frame-starts from the next cycle on.
    """

    def __init__(self, env, cube_bytes, list_bases=LIST_BASES, cube_bases=CUBE_BASES):
        self.env = env
        self.dut = env.dut
        self.cube_bytes = cube_bytes
        self.list_bases = set(list_bases)
        self.cube_bases = cube_bases
        self.slots = fm.FrameSlots()
        self.frames = []
        self.plan = []
        self.aw = []
        self.b = []
        self.listeners = []
        self.notes = []
        self.changed = Event()
        self._owner = []
        self.task = cocotb.start_soon(self._run())

    def expect(self, post, tiles):
        """Give the post-processing flag and tile count of the next frame-start."""
        self.plan.append((post, tiles))

    def stop(self):
        self.task.cancel()

    def _emit(self, kind, frame, cycle):
        for listener in self.listeners:
            listener(kind, frame, cycle)
        self.changed.set()

    def _start_waiting(self, cycle, at_once):
        number = self.slots.can_start()
        if number is None:
            return None
        self.slots.doppler_start(number)
        frame = self.frames[number]
        frame.post_start = cycle + POST_START
        frame.at_once = at_once
        return frame

    def _region_frame(self, address):
        for slot, base in enumerate(self.cube_bases):
            if base <= address < base + self.cube_bytes:
                holder = self.slots.slots[slot]
                return None if holder is None else holder.number
        return None

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            cycle = int(dut.cycle_count.value)

            # A frame-start sees the phase ends of earlier cycles only
            if int(dut.fe_frame_start.value):
                self._frame_start(cycle)
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self._address(cycle, int(dut.axi_awaddr.value))
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                self._response(cycle, int(dut.axi_bresp.value))

    def _frame_start(self, cycle):
        number = len(self.frames)
        if number >= len(self.plan):
            self.notes.append(f"frame-start at cycle {cycle} beyond the planned frames")
            self.plan.append((False, 0))
        post, tiles = self.plan[number]
        decision = self.slots.frame_start(number, post)
        frame = FrameTimes(number, post, tiles, cycle, decision.taken, decision.slot)
        self.frames.append(frame)
        if decision.victim is not None:
            self.frames[decision.victim].aborted_at = cycle
        self._emit("start", frame, cycle)
        if decision.victim is not None:
            self._emit("abort", self.frames[decision.victim], cycle)

    def _address(self, cycle, address):
        owner = None
        if address in self.list_bases:
            post = self.slots.in_phase(fm.POST)
            owner = ("header", post[0]) if post else None
        else:
            number = self._region_frame(address)
            if number is not None and self.slots.phase(number) == fm.RANGE:
                owner = ("range", number)
                self.frames[number].range_issued += 1
        self.aw.append((cycle, address))
        self._owner.append(owner)

    def _response(self, cycle, resp):
        index = len(self.b)
        self.b.append((cycle, resp))
        if index >= len(self._owner):
            self.notes.append(f"B handshake at cycle {cycle} without an AW")
            return
        owner = self._owner[index]
        if owner is None:
            return
        kind, number = owner
        frame = self.frames[number]
        if kind == "range":
            frame.range_answered += 1
            if frame.range_answered == frame.tiles:
                frame.range_end = cycle
                self.slots.range_end(number)
                self._start_waiting(cycle, True)
                self._emit("range_end", frame, cycle)
        else:
            frame.header = cycle
            self.slots.post_end(number)
            frame.next_post = self._start_waiting(cycle, False)
            self._emit("header", frame, cycle)

    async def wait(self, condition, cycles, label):
        start = self.env.cycles()
        while not condition():
            if self.env.cycles() - start > cycles:
                raise AssertionError(f"{label}: not seen within {cycles} cycles")
            self.changed.clear()
            await self.env.clock_cycles(8)
        return self.env.cycles()


# ---------------------------------------------------------------------------
# Expected STATUS and FRAME_DONE


def _inside(cycle, low, high):
    return low is not None and low <= cycle < (math.inf if high is None else high)


def expected_status(frames, cycle):
    """Return STATUS at an access cycle from the frame events, as the STATUS timing table gives it."""
    range_active = post_active = False
    live = 0
    for frame in frames:
        if not frame.taken:
            continue
        begin = frame.start + STATUS_SET
        range_until = None if frame.range_end is None else frame.range_end + RANGE_CLEAR
        if frame.aborted_at is not None:
            live_until = frame.aborted_at + STATUS_SET
        elif frame.post:
            live_until = None if frame.header is None else frame.header + POST_CLEAR
        else:
            live_until = range_until
        range_active |= _inside(cycle, begin, range_until)
        live += _inside(cycle, begin, live_until)
        if frame.post_start is not None:
            post_active |= _inside(cycle, frame.post_start,
                                   None if frame.header is None else frame.header + POST_CLEAR)
    return int(range_active) * STATUS_RANGE_ACTIVE | int(post_active) * STATUS_POST_ACTIVE | live << STATUS_LIVE_SHIFT


def done_cycles(frames):
    """Return the cycles from which FRAME_DONE reads 1 for each frame that is done."""
    cycles = []
    for frame in frames:
        if not frame.taken or frame.aborted_at is not None:
            continue
        end = frame.header if frame.post else frame.range_end
        if end is not None:
            cycles.append(end + DONE_DELAY)
    return cycles


def expected_frame_done(frames, clears, cycle):
    """Return FRAME_DONE at an access cycle, given the access cycles of its W1C writes.

    A W1C write acts from the cycle after its access cycle, and an event that
    sets the bit in that cycle wins.
    """
    before = [clear for clear in clears if clear < cycle]
    last = max(before) if before else -1
    return int(any(last < done <= cycle for done in done_cycles(frames)))


def describe_status(value):
    return (f"RANGE_ACTIVE {value & 1}, POST_ACTIVE {value >> 1 & 1}, FRAMES_LIVE {value >> STATUS_LIVE_SHIFT & 3}")


# ---------------------------------------------------------------------------
# Reads around frame events


class EdgeProbe:
    """Reads STATUS and IRQ_STATUS at chosen offsets from frame events, one plan per occurrence.

    plans maps a category to a list of plans, each a list of (offset, register)
    with offsets at least two apart. The n-th event of a category uses plan
    n modulo the number of plans, so repeated events sample both sides of every
    edge. A W1C write of FRAME_DONE can be planned as register "clear".
    """

    def __init__(self, env, watch, categorize, plans):
        self.env = env
        self.watch = watch
        self.host = PinHost(env)
        self.categorize = categorize
        self.plans = plans
        self.counts = {}
        self.queue = []
        self.samples = []
        self.clears = []
        self.skipped = []
        self.wanted = set()
        self.busy = False
        self._ready = Event()
        self._sequence = 0
        watch.listeners.append(self._on_event)
        self.task = cocotb.start_soon(self._drive())

    def _on_event(self, kind, frame, cycle):
        category = self.categorize(kind, frame)
        if category is None or category not in self.plans:
            return
        index = self.counts.get(category, 0)
        self.counts[category] = index + 1
        plans = self.plans[category]
        for offset, register in plans[index % len(plans)]:
            self._sequence += 1
            label = (category, offset, register)
            heapq.heappush(self.queue, (cycle + offset, self._sequence, register, label, frame.number))
        self._ready.set()

    async def _drive(self):
        while True:
            if not self.queue:
                self._ready.clear()
                await self._ready.wait()
                continue
            access_cycle, _, register, label, number = heapq.heappop(self.queue)
            self.busy = True
            now = self.env.cycles()
            if access_cycle - 1 < now:
                self.skipped.append((access_cycle, label, number))
                self.busy = False
                continue
            try:
                if register == "clear":
                    done = await self.host.write(rp.REG_IRQ_STATUS, rp.IRQ_FRAME_DONE, access_cycle)
                    self.clears.append(done.cycle)
                else:
                    address = rp.REG_STATUS if register == "STATUS" else rp.REG_IRQ_STATUS
                    done = await self.host.read(address, access_cycle)
                    self.samples.append((done.cycle, register, done.value, label, number, done.waits))
            except MissedCycle:
                self.skipped.append((access_cycle, label, number))
            self.busy = False

    async def clear_done(self):
        """Clear FRAME_DONE now, with the access cycle noted."""
        done = await self.host.write(rp.REG_IRQ_STATUS, rp.IRQ_FRAME_DONE)
        self.clears.append(done.cycle)

    async def idle(self):
        while self.queue or self.busy:
            await self.env.clock_cycles(8)
        await self.env.clock_cycles(4)

    def stop(self):
        self.task.cancel()

    def check(self, required=(), excluded=()):
        """Compare every sample with the expectation; list the required labels never sampled.

        excluded holds (first, last) cycle spans in which POST_ACTIVE is not
        checked, because the order of two events there is not decided by the
        ports.
        """
        errors = []
        frames = self.watch.frames
        for cycle, register, value, label, number, waits in self.samples:
            if waits:
                errors.append(f"{register} read at cycle {cycle} took {waits} wait states")
            if register == "STATUS":
                expected = expected_status(frames, cycle)
                mask = 0xF
                if any(first <= cycle <= last for first, last in excluded):
                    mask &= ~STATUS_POST_ACTIVE
                if (value ^ expected) & mask or value & ~0xF:
                    errors.append(f"frame {number} {label[0]} {label[1]:+d}: STATUS at cycle {cycle} "
                                  f"{describe_status(value)}, expected {describe_status(expected)}")
            else:
                expected = expected_frame_done(frames, self.clears, cycle)
                if value & rp.IRQ_FRAME_DONE != expected:
                    errors.append(f"frame {number} {label[0]} {label[1]:+d}: FRAME_DONE at cycle {cycle} reads "
                                  f"{value & 1}, expected {expected}")
        seen = {label for _, _, _, label, _, _ in self.samples}
        for label in required:
            if label not in seen:
                errors.append(f"stimulus: no read at {label[0]} {label[1]:+d} of {label[2]}")
        self.env.progress(f"{len(self.samples)} timed reads, {len(self.clears)} FRAME_DONE clears, "
                          f"{len(self.skipped)} reads skipped for a busy host port")
        return errors


def every_label(plans):
    return {(category, offset, register) for category, rows in plans.items() for plan in rows
            for offset, register in plan if register != "clear"}


class LevelTrace:
    """Level of one signal in every cycle, kept as the cycles where it changes."""

    def __init__(self, env, signal):
        self.env = env
        self.signal = signal
        self.changes = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            level = int(self.signal.value)
            if not self.changes or self.changes[-1][1] != level:
                self.changes.append((int(dut.cycle_count.value), level))

    def at(self, cycle):
        value = None
        for seen, level in self.changes:
            if seen > cycle:
                break
            value = level
        return value

    def rises(self, since=0):
        return [cycle for cycle, level in self.changes if level and cycle >= since]

    def stop(self):
        self.task.cancel()


def valid_record(delay, frame_start=False, chirp_start=False, valid=True):
    """Return one player row of a lone front-end input after delay cycles."""
    row = np.zeros((1, 17), dtype=np.uint64)
    flags = (FRAME_START_BIT if frame_start else 0) | (CHIRP_START_BIT if chirp_start else 0)
    flags |= VALID_BIT if valid else 0
    row[0, 0] = delay << DELAY_SHIFT | flags
    return row
