"""Aborts, read errors and reset in DDM frames"""

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from ddm_env import bands, ddm_profile, describe_setting, log_records
from frame_env import FrameEnv, check_frames, post_budget, random_targets, scene_events, virtual_channels
from mrs_model import ddm
from mrs_model import frame as fm
from mrs_model import range_path as rp
from test_abort_command import NOISE_PEAKS, run_abort_angle, run_abort_cfar_peak, run_abort_doppler
from test_angle_read_error import run_angle_read_error
from test_range_reset import RESET_LOW_CYCLES, first_cycle_read, forget_frames, quiet_outputs
from top_env import player_records, report, seed_for

SETTING = bands(3, 2, (1, 3, 0))

# R = 4, 64 points, L = 32 and Ld = 8
PROFILE = ddm_profile(SETTING, lane_mask=0x0C03, log_size=6, log_loops=5, bin_start=4, bin_count=32)

# One lane of 64 points and 64 chirps, 1,024 folded cells with most noise peaks listed
PEAKS = ddm_profile(SETTING, lane_mask=0x0001, log_size=6, log_loops=6, bin_start=0, bin_count=64,
                    range_out_shift=2, doppler_out_shift=2, cfar=NOISE_PEAKS)

# The angle pass over V = 12 on 16 azimuth points, with the usual CFAR and with the noise-peak one
ANGLE = ddm_profile(SETTING, angle=True, lane_mask=0x0C03, log_size=6, log_loops=5, azimuth_log_size=4)
ANGLE_PEAKS = replace(ANGLE, cfar=NOISE_PEAKS)

TARGETS = 3
SNR_DB = (20.0, 28.0)


@cocotb.test()
async def test_ddm_abort_doppler(dut):
    """ABORT_POST in a DDM frame's Doppler pass while the next DDM frame waits: aborted, the next one exact."""
    await run_abort_doppler(dut, "DDM abort in the Doppler pass", "ddm_abort_doppler", PROFILE)


@cocotb.test()
async def test_ddm_abort_cfar_peak(dut):
    """ABORT_POST while a DDM frame's records leave: a prefix of its list, then the aborted header."""
    await run_abort_cfar_peak(dut, "DDM abort in the CFAR and peak pass", "ddm_abort_cfar", PEAKS)


@cocotb.test()
async def test_ddm_abort_angle(dut):
    """ABORT_POST while a DDM frame's angle pass gathers T x R beats a record: aborted after its drain."""
    await run_abort_angle(dut, "DDM abort in the angle pass", "ddm_abort_angle", ANGLE_PEAKS, ANGLE)


def transmitter_beat(env, profile, array_map, found, index):
    """Return the beat of virtual channel R + 1, transmitter 1, in record index's gathers, in the chapter's order."""
    channels = virtual_channels(profile)
    beats = [address + beat * fm.BEAT_BYTES for address, length in found.gather_bursts for beat in range(length)]
    if len(beats) != channels * len(found.records):
        raise AssertionError(f"the model gathers {len(beats)} beats for {len(found.records)} records of "
                             f"{channels} channels")
    return beats[index * channels + profile.lanes + 1]


@cocotb.test()
async def test_ddm_read_error(dut):
    """SLVERR on a beat of transmitter 1 in a DDM record's gathers: READ_ERROR, header bit 51, the rest exact."""
    await run_angle_read_error(dut, "DDM angle read error", "ddm_read_error", ANGLE, transmitter_beat)


@cocotb.test()
async def test_ddm_reset(dut):
    """Reset while a DDM frame's chirps arrive and the one before is in post-processing, then an exact DDM frame."""
    env = FrameEnv(dut, seed_for("ddm_reset"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE, 3), "DDM reset")
    env.memory.latency = (0, 200)
    env.reader.latency = (600, 800)
    await env.start_frames(PROFILE, irq_enable=0x7FF)

    # Play two frames back to back and reset halfway through the second one's chirps
    events = []
    for _ in range(2):
        events += scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS, SNR_DB))
    half = len(player_records(events)) * 3 // 4
    env.progress(f"{describe_setting(PROFILE)}: two frames of {len(player_records(events))} records, reset at record "
                 f"{half}")
    player = cocotb.start_soon(env.play_segment(events))
    while int(dut.player_index.value) < half:
        await env.clock_cycles(64)
    in_flight = env.bus.ar - env.bus.r_last
    status = await env.read(rp.REG_STATUS)
    env.progress(f"reset asserted at cycle {env.cycles()}, STATUS {status:#x}, {in_flight} read bursts outstanding")
    errors = []
    if not env.bus.ar:
        errors.append("stimulus: frame 0's Doppler pass had not started at the reset")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    player.cancel()
    for _ in range(RESET_LOW_CYCLES):
        await FallingEdge(dut.clk)
        if quiet_outputs(dut):
            errors.append(f"during reset: {quiet_outputs(dut)} high")

    # Read DDM_CTRL in the first cycle, then the other DDM fields
    value, more = await first_cycle_read(env, ddm.REG_DDM_CTRL)
    errors += more
    if value != ddm.CTRL_RESET:
        errors.append(f"first-cycle read of DDM_CTRL returned {value}, expected {ddm.CTRL_RESET:#x}")
    for address in (ddm.REG_DDM_BANDS_LO, ddm.REG_DDM_BANDS_HI, rp.REG_CTRL, fm.REG_FRAMES_DONE, rp.REG_STATUS):
        seen = await env.read(address)
        if seen != 0:
            errors.append(f"{address:#05x} reads {seen:#x} after the reset, expected 0")
    report(errors, "DDM reset")

    # Run a DDM frame after the reset
    forget_frames(env)
    await env.set_profile(PROFILE)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE)
    await env.enable()
    await env.run(scene_events(env.rng, PROFILE, random_targets(env.rng, PROFILE, TARGETS, SNR_DB)))
    await env.wait_frames_done(1, 60_000, "frame after the reset")
    log_records(env, 0)
    errors = await check_frames(env, [0], 0)
    if await env.read(rp.REG_FRAME_NUMBER) != 0:
        errors.append("FRAME_NUMBER is not 0 for the first frame after the reset")
    env.stop_watchdog()
    report(errors, "DDM frame after the reset")
