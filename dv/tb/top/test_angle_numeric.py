"""Angle pass with clamping transforms and with interference blanking"""

import numpy as np

import cocotb

from angle_env import (READ_LATENCY_CYCLES, UNITY, AngleBusMonitor, angle_profile, linear_array, log_angle,
                       random_calibration)
from frame_env import (LIST_BASES, FrameEnv, Target, check_frames, expected_irq, match_targets, post_budget,
                       random_targets, scene_chirps, scene_events, target_amplitude)
from mrs_model import angle as angle_model
from mrs_model import frame as fm
from mrs_model import ingest
from mrs_model import range_path as rp
from test_blanking import add_burst, check_blanked
from top_env import ChirpStart, FrameStart, apply_events, report, seed_for

NOISE = 300.0
AMPLITUDE = 1000.0
SATURATED = 32767
ANGLE_CYCLES = 40_000
CHIRP_GAP = (12, 24)

# 16 lanes in 12 TX slots give V = 192, the most channels a row of 256 positions can hold. Only the
# 256-point azimuth transform can clamp at 24 bits. Its 192 saturated inputs, placed where the kernel
# of bin 1 is nearest the diagonals, sum to just above 2**23 in one part.
WIDE = angle_profile(lane_mask=0xFFFF, log_size=4, tx_slots=12, log_loops=4, bin_start=0, bin_count=16,
                     group_chirps=64, group_count=3, range_out_shift=0, doppler_out_shift=3, azimuth_log_size=8,
                     elevation_log_size=3, azimuth_out_shift=8, elevation_out_shift=0)
WIDE_BIN = 1
WIDE_TARGET = (5, 3)

# 4 rows of 4 columns with no output shift, so both the azimuth and the elevation outputs clamp to 16 bits
PLANAR = angle_profile(lane_mask=0x0F0F, log_size=4, tx_slots=2, bin_start=0, bin_count=16, group_chirps=32,
                       range_out_shift=0, doppler_out_shift=3, azimuth_log_size=3, elevation_log_size=3,
                       azimuth_out_shift=0, elevation_out_shift=0, calibration_bank=2, array_map_bank=2)
PLANAR_COLUMNS = 4
PLANAR_TARGET = (12, 10)

# A weaker target in each frame, whose record need not clamp
SECOND_TARGETS = ((10, 12), (4, 5))
SECOND_SNR_DB = 22.0

# Blanking with the angle pass, both windows on and 1 us reads
BLANK = angle_profile(log_size=5, bin_start=4, bin_count=16, range_window_enable=True, doppler_window_enable=True,
                      blank_enable=True, blank_threshold=8000)
BLANK_TARGETS = 5
BLANK_SNR_DB = (22.0, 28.0)
BURST_SHARE = 1 / 3

# Frame 0's post-processing takes about 22,000 cycles, so frame 1's chirps come 400 to 600 cycles apart
# to keep them arriving during frame 0's angle pass
BLANK_CHIRP_GAPS = ((20, 60), (400, 600))


def snr_for(profile, amplitude, noise=NOISE):
    """Return the post-integration SNR of a bin-centred target of the given amplitude, without windows."""
    return 10 * np.log10(amplitude**2 * profile.points * profile.loops / (2 * noise**2))


def wide_array():
    """Place the 192 channels on row 0 where the kernel of bin WIDE_BIN has the largest |re| + |im|."""
    size = 1 << WIDE.azimuth_log_size
    theta = 2 * np.pi * WIDE_BIN * np.arange(size) / size
    score = np.abs(np.cos(theta)) + np.abs(np.sin(theta))
    positions = sorted(range(size), key=lambda position: (-score[position], position))[:WIDE.channels]
    words = [0] * angle_model.MAX_CHANNELS
    quadrants = []
    for channel, position in enumerate(positions):
        words[channel] = angle_model.array_map_word(True, position, 0)
        quadrants.append((np.sign(np.cos(theta[position])), np.sign(np.sin(theta[position]))))
    return words, quadrants


def planar_array():
    """Place the 16 channels on 4 rows of 4 columns, all aimed at the diagonal."""
    words = [0] * angle_model.MAX_CHANNELS
    for channel in range(PLANAR.channels):
        row, column = divmod(channel, PLANAR_COLUMNS)
        words[channel] = angle_model.array_map_word(True, column, row)
    return words, [(1.0, 1.0)] * PLANAR.channels


def strong_frame(rng, profile, cell, second):
    """Return a frame with one bin-centred target strong enough to fill the range-Doppler output, and a weak one."""
    targets = [Target(cell[0], cell[1], float(snr_for(profile, AMPLITUDE))),
               Target(second[0], second[1], SECOND_SNR_DB)]
    amplitude = target_amplitude(profile, targets[0].snr_db, NOISE, targets[0])
    return scene_events(rng, profile, targets, noise=NOISE, chirp_gap=CHIRP_GAP), amplitude


def forecast(env, plan):
    """Run a plan of (profile, events) through a scratch range model and return each frame's Doppler output.

    The plan must start at reset and match the commits and frames that the test
    then plays, so the lane means and cube bases agree with the real model.
    """
    scratch = rp.RangePathModel(env.tables)
    for profile, events in plan:
        scratch.shadow_write()
        scratch.commit(profile)
        apply_events(scratch, events)
    image = env.fill.copy()
    for frame in scratch.frames:
        fm.overlay_range(image, frame)
    outputs = []
    for frame in scratch.frames:
        profile = frame.profile
        placeholder = {"calibration": {profile.calibration_bank: [angle_model.calibration_word(UNITY, 0)] * 192},
                       "array_map": {profile.array_map_bank: [0] * 192}}
        found = fm.post_process(frame, image, env.doppler_tables, angle_tables=placeholder)
        outputs.append((found.doppler_i, found.doppler_q, found.records))
    return outputs


def saturating_calibration(profile, array_map, output, cell, quadrants):
    """Return calibration words that drive every channel of a cell into the corner of its quadrant.

    The gain of 2 on a range-Doppler value near full scale puts both parts of
    z beyond 16 bits, so z lands on (+-32767, +-32767) with the signs given.
    """
    doppler_i, doppler_q, records = output
    cells = [(record & 0xFFFF, record >> 16 & 0xFFFF) for record in records]
    wanted = (profile.bin_start + cell[0], cell[1])
    if wanted not in cells:
        raise AssertionError(f"stimulus: no record at range bin {wanted[0]}, Doppler bin {wanted[1]}; "
                             f"the model lists {cells}")
    record = records[cells.index(wanted)]
    unity = [angle_model.calibration_word(UNITY, 0)] * angle_model.MAX_CHANNELS
    setup = profile.angle_setup(unity, array_map)
    y_i, y_q, _ = setup.compensate(wanted[1], setup.gather_from_cube(record, doppler_i, doppler_q))
    words = list(unity)
    for channel, (sign_i, sign_q) in enumerate(quadrants):
        turn = np.arctan2(sign_q, sign_i) - np.arctan2(y_q[channel], y_i[channel])
        words[channel] = angle_model.calibration_word(int(round(SATURATED * np.cos(turn))),
                                                      int(round(SATURATED * np.sin(turn))))
    return words, record, int(np.min(np.hypot(y_i, y_q)))


def clamp_summary(found, record):
    """Return (azimuth clamps, elevation clamps, azimuth saturations, elevation saturations) of one record."""
    cells = [word & 0xFFFF_FFFF for word in found.records]
    detection = found.angle[cells.index(record & 0xFFFF_FFFF)]
    return (sum(transform.overflow for transform in detection.azimuth),
            sum(transform.overflow for transform in detection.elevation),
            sum(transform.saturations for transform in detection.azimuth),
            sum(transform.saturations for transform in detection.elevation))


async def check_clamp_frame(env, number, since):
    """Check a frame bit-exact, then its interrupt status, and clear it."""
    await env.wait_frames_done(number + 1, post_budget(env.result(number).profile) + ANGLE_CYCLES,
                               f"frame {number}")
    errors = await check_frames(env, [number], since)
    log_angle(env, number)
    status = await env.read(rp.REG_IRQ_STATUS)
    expected = expected_irq(env, [number])
    env.progress(f"frame {number}: IRQ_STATUS {status:#x}, expected {expected:#x}")
    if status != expected:
        errors.append(f"frame {number}: IRQ_STATUS {status:#x}, expected {expected:#x}")
    await env.write(rp.REG_IRQ_STATUS, status)
    env.model.irq_status = 0
    return errors


@cocotb.test()
async def test_angle_clamp(dut):
    """Azimuth transform clamping at 24 bits, then azimuth and elevation outputs clamping to 16 bits."""
    env = FrameEnv(dut, seed_for("angle_clamp"))
    await env.reset()
    env.start_watchdog(post_budget(WIDE) + post_budget(PLANAR) + 2 * ANGLE_CYCLES, "angle clamp")
    wide_map, wide_quadrants = wide_array()
    planar_map, planar_quadrants = planar_array()
    wide_events, wide_amplitude = strong_frame(env.rng, WIDE, WIDE_TARGET, SECOND_TARGETS[0])
    planar_events, planar_amplitude = strong_frame(env.rng, PLANAR, PLANAR_TARGET, SECOND_TARGETS[1])

    # Pick each channel's calibration from the range-Doppler values that the frames will produce
    outputs = forecast(env, [(WIDE, wide_events), (PLANAR, planar_events)])
    wide_cal, wide_record, wide_low = saturating_calibration(WIDE, wide_map, outputs[0], WIDE_TARGET, wide_quadrants)
    planar_cal, planar_record, planar_low = saturating_calibration(PLANAR, planar_map, outputs[1], PLANAR_TARGET,
                                                                   planar_quadrants)
    env.progress(f"frame 0: V {WIDE.channels} on {len(wide_quadrants)} of 256 positions, target amplitude "
                 f"{wide_amplitude:.0f} at {WIDE_TARGET}, smallest compensated channel {wide_low}")
    env.progress(f"frame 1: V {PLANAR.channels} on 4 rows of 4, target amplitude {planar_amplitude:.0f} at "
                 f"{PLANAR_TARGET}, smallest compensated channel {planar_low}")

    # Frame 0: the 256-point azimuth transform of the target's record clamps
    await env.start_frames(WIDE, calibration=wide_cal, array_map=wide_map)
    await env.run(wide_events)
    errors = []
    found = env.result(0)
    clamps = clamp_summary(found, wide_record)
    env.progress(f"frame 0: the model's target record clamps in {clamps[0]} azimuth and {clamps[1]} elevation "
                 f"transforms, {clamps[2]} and {clamps[3]} outputs saturate; {found.angle_overflows} angle "
                 f"transforms clamp in all, header bit 54 {fm.unpack_header(found.header)['fft_overflow']}")
    if clamps[0] == 0:
        errors.append("stimulus: the target's azimuth transform does not clamp in the model")
    if found.overflow.any() or 0 in env.range_overflow:
        errors.append("stimulus: a range or Doppler transform clamps, so header bit 54 is not the angle pass's")
    errors += await check_clamp_frame(env, 0, 0)
    report(errors, "24-bit clamp")

    # Frame 1: azimuth and elevation outputs clamp to 16 bits, no transform clamps
    await env.load_angle_tables(PLANAR.calibration_bank, planar_cal, planar_map)
    await env.set_profile(PLANAR)
    since = env.cycles()
    await env.run(planar_events)
    found = env.result(1)
    clamps = clamp_summary(found, planar_record)
    env.progress(f"frame 1: the model's target record saturates {clamps[2]} azimuth and {clamps[3]} elevation "
                 f"outputs, {found.angle_saturations} angle outputs in all, {found.angle_overflows} transforms "
                 f"clamp")
    if clamps[2] == 0 or clamps[3] == 0:
        errors.append("stimulus: the target's azimuth or elevation outputs do not saturate in the model")
    if found.angle_overflows or fm.unpack_header(found.header)["fft_overflow"]:
        errors.append("stimulus: frame 1 has a 24-bit clamp, so header bit 54 is not checked clear")
    errors += await check_clamp_frame(env, 1, since)
    env.stop_watchdog()
    report(errors, "16-bit output clamp")


def burst_chirps(rng, profile, chirps, share=BURST_SHARE):
    """Add bursts to a share of the chirps, on one lane, several lanes or all of them, and return the count."""
    ranks = ingest.lane_ranks(profile.lane_mask)
    count = 0
    for chirp in chirps:
        if rng.random() >= share:
            continue
        chosen = [int(lane) for lane in rng.choice(ranks, int(rng.integers(1, len(ranks) + 1)), replace=False)]
        add_burst(chirp, chosen, int(rng.integers(0, profile.points - 4)), int(rng.integers(1, 8)), part="both",
                  level=int(rng.integers(12000, 26000)), sign=int(rng.choice([-1, 1])))
        count += 1
    return count


@cocotb.test()
async def test_angle_blanking(dut):
    """Bursts on some lanes with blanking on, two frames back to back with the angle pass, all exact."""
    env = FrameEnv(dut, seed_for("angle_blanking"))
    await env.reset()
    env.start_watchdog(post_budget(BLANK, 2) + 2 * ANGLE_CYCLES, "angle blanking")
    env.reader.latency = (READ_LATENCY_CYCLES, READ_LATENCY_CYCLES)
    array_map = linear_array(BLANK.channels, 1 << BLANK.azimuth_log_size)
    await env.start_frames(BLANK, calibration=random_calibration(env.rng), array_map=array_map)
    range_table = env.tables[BLANK.range_window_bank]
    doppler_table = env.doppler_tables[BLANK.doppler_window_bank]

    # Build both frames, frame 1's chirps arriving during frame 0's angle pass
    events, targets = [], []
    for number in range(2):
        chosen = random_targets(env.rng, BLANK, BLANK_TARGETS, BLANK_SNR_DB)
        chirps = scene_chirps(env.rng, BLANK, chosen, array_map=array_map, range_table=range_table,
                              doppler_table=doppler_table)
        bursts = burst_chirps(env.rng, BLANK, chirps)
        env.progress(f"frame {number}: bursts on {bursts} of {len(chirps)} chirps, threshold "
                     f"{BLANK.blank_threshold}, targets " + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}"
                                                                      for t in chosen))
        events += [FrameStart(64 if number == 0 else 40)]
        events += [ChirpStart(chirp, int(env.rng.integers(*BLANK_CHIRP_GAPS[number]))) for chirp in chirps]
        targets.append(chosen)
    angle_bus = AngleBusMonitor(dut, BLANK.cube_bytes())
    await env.run(events)
    chirps_end = env.cycles()
    await env.wait_frames_done(2, 2 * (post_budget(BLANK) + ANGLE_CYCLES), "frames 0 and 1")
    angle_bus.stop()

    # Compare everything, then the blanking counts and the targets
    errors = await check_frames(env, [0, 1], 0, irq_numbers=[0])
    for number in range(2):
        log_angle(env, number)
        header = fm.unpack_header(env.result(number).header)
        env.progress(f"frame {number}: header blanked bit {header['blanked']}, count {header['blanked_count']}")
        if not header["blanked"]:
            errors.append(f"stimulus: frame {number} has no blanked sample in the model")
        hits, missed, _ = match_targets(BLANK, targets[number], env.captured_records(number) or [])
        env.progress(f"frame {number}: {len(hits)} of {len(targets[number])} targets found in range, Doppler and "
                     f"azimuth")
    await check_blanked(env, errors, "frames 0 and 1")

    # Frame 0's records must be written while frame 1's chirps are still blanked
    list_end = LIST_BASES[0] + (len(env.result(0).records) + 1) * fm.BEAT_BYTES
    early = [cycle for cycle, address in angle_bus.records if LIST_BASES[0] < address < list_end and cycle < chirps_end]
    env.progress(f"{len(early)} of frame 0's {len(env.result(0).records)} records written before frame 1's last "
                 f"chirp at cycle {chirps_end}")
    if not early:
        errors.append("stimulus: frame 0's angle pass did not overlap frame 1's chirps")
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0, 1]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0, 1]):#x}")
    env.stop_watchdog()
    report(errors, "angle blanking")
