"""CFAR cells held by the peak grouping"""

import cocotb
from cocotb.triggers import FallingEdge

from frame_env import DOPPLER_CUBE_BASE, LIST_BASES, MAX_LATENCY_CYCLES, FrameEnv, frame_profile, post_budget
from mrs_model import detection as det
from sequence_env import check_sequence, run_sequence
from top_env import CUBE_BASES, report, seed_for

SPACING = (8,)

# Nearly every local maximum of the noise passes a range window of two cells with no offset
NOISE_PEAKS = det.CfarSettings(
    mode=det.MODE_CELL_AVERAGE,
    doppler_enable=False,
    range_window=det.Window(train=1, guard=0, rank=1, offset=0),
    doppler_window=det.Window(train=1, guard=0, rank=1, offset=0),
)

# A frame of 4,096 cells with about 450 peaks, then one of 256 cells
LARGE = dict(lane_mask=0x0001, log_size=7, log_loops=5, group_chirps=32, group_count=1, bin_start=0,
             bin_count=128, range_out_shift=3, doppler_out_shift=2)
SMALL = dict(lane_mask=0x0001, log_size=4, log_loops=4, group_chirps=16, group_count=1, bin_start=0,
             bin_count=16, range_out_shift=1, doppler_out_shift=1)

# B latency from the first CFAR cell of the large frame on, so its records leave at about one per 23 cycles
B_LATENCY = (3000, 3000)


def hold_profiles():
    profiles = []
    for number, fields in enumerate((LARGE, SMALL)):
        profiles.append(frame_profile(
            tx_slots=1,
            range_cube_bases=CUBE_BASES,
            doppler_cube_base=DOPPLER_CUBE_BASE + number * 0x8_0000,
            list_bases=LIST_BASES,
            cfar=NOISE_PEAKS,
            **fields,
        ))
    return profiles


class CellWatch:
    """Cells taken and held on the CFAR stream to the peak grouping, and the B latency switch."""

    def __init__(self, env, first_cells):
        self.env = env
        self.first_cells = first_cells
        self.taken = 0
        self.held = 0
        self.held_later = 0
        self.first_held_cell = None
        self.held_then_taken = 0
        self.events = []
        self.records = 0
        self.last_record = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        top = self.env.dut.u_top
        held_before = False
        while True:
            await FallingEdge(self.env.dut.clk)
            cycle = int(self.env.dut.cycle_count.value)
            for name in ("seq_dr_start", "dr_seq_done", "seq_cfar_start", "cfar_seq_done", "pk_seq_done"):
                if int(getattr(top, name).value):
                    self.events.append((cycle, name))
            if int(top.pk_ang_valid.value) and int(top.pk_ang_ready.value):
                self.records += 1
                self.last_record = cycle
            valid = int(top.cfar_pk_valid.value)
            ready = int(top.cfar_pk_ready.value)
            if valid and ready:
                if self.taken == 0:
                    self.env.memory.latency = B_LATENCY
                    self.env.progress(f"first CFAR cell taken, B latency now {B_LATENCY[0]} cycles")
                self.taken += 1
                self.held_then_taken += held_before
            held = bool(valid and not ready)
            if held:
                self.held += 1
                if self.first_held_cell is None:
                    self.first_held_cell = self.taken
                if self.taken >= self.first_cells:
                    self.held_later += 1
                    if self.env.memory.latency == B_LATENCY:
                        self.env.memory.latency = (0, MAX_LATENCY_CYCLES)
                        self.env.progress(f"small frame's cell {self.taken - self.first_cells} held, "
                                          "B latency back to at most 400 cycles")
            held_before = held


@cocotb.test()
async def test_cfar_hold(dut):
    """The peak grouping holds the next frame's CFAR cells while it still sends the list before, both lists exact."""
    label = "CFAR hold"
    profiles = hold_profiles()
    env = FrameEnv(dut, seed_for("cfar_hold"))
    await env.reset()
    env.start_watchdog(sum(post_budget(profile) for profile in profiles), label)
    large_cells = profiles[0].bin_count * profiles[0].loops
    watch = CellWatch(env, large_cells)

    # Play both frames back to back, noise only
    errors, _, _, beat_log = await run_sequence(env, label, profiles, SPACING, targets=0)
    watch.task.cancel()
    errors += await check_sequence(env, profiles, beat_log)

    # Check that the small frame's cells waited for the peak grouping
    cells = sum(profile.bin_count * profile.loops for profile in profiles)
    records = [len(env.result(number).records) for number in range(len(profiles))]
    env.progress(f"{watch.taken} CFAR cells taken ({cells} expected), {watch.held} cycles held, "
                 f"{watch.held_later} of them on the small frame's cells, first hold before cell "
                 f"{watch.first_held_cell}, {watch.held_then_taken} holds followed by a take, records {records}")
    env.progress("pass events: " + ", ".join(f"{name} at {cycle}" for cycle, name in watch.events)
                 + f", {watch.records} records left the peak grouping, the last at cycle {watch.last_record}")
    if watch.taken != cells:
        errors.append(f"{watch.taken} CFAR cells taken, expected {cells}")
    if not watch.held_later or not watch.held_then_taken:
        errors.append(f"stimulus: the peak grouping never held a cell of the small frame ({watch.held} cycles held "
                      f"in all)")
    env.stop_watchdog()
    report(errors, label)
