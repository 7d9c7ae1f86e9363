"""Range load with post-processing queued"""

from dataclasses import dataclass

import cocotb

from angle_env import (AngleBusMonitor, angle_profile, dense_chirps, grid_cfar, grid_targets, linear_array, log_angle,
                       random_calibration)
from frame_env import FrameEnv, post_budget
from load_env import check_kept_gaps, check_range_wait, check_window, keep_gaps, window
from mrs_model import range_path as rp
from sequence_env import check_sequence, run_sequence
from top_env import log, report, seed_for

POINTS_LOG = 10
LEAD_POINTS_LOG = 8
SHORT_BIN_COUNT = 64
CHIRP_GAP = (16, 48)
MEMORY_LATENCY = (20, 120)
FULL_FRAMES = 3

# Angle pass of every frame, a linear array in 64 azimuth bins
AZIMUTH_LOG_SIZE = 6
ELEVATION_LOG_SIZE = 3
AZIMUTH_OUT_SHIFT = 3
FIRST_ANGLE_BANK = 1
ANGLE_BANKS = 3

# Grid scenes: about 64 target columns in range, each target 2,000 in its range bin
GRID_COLUMNS = 64
GRID_LEVEL = 2000.0
GRID_NOISE = 150.0
GRID_FOUND = 0.9
ANGLE_RECORD_CYCLES = 400


@dataclass
class LoadCase:
    """One range load: lanes, the valid spacing pattern, the kept bins and those of the lead-in frame.

    Every frame runs the angle pass. A frame whose post-processing is queued
    during a later frame holds a grid of targets, so its Doppler and angle
    transforms both take the spare capacity.
    """

    name: str
    lane_mask: int
    spacing: tuple
    bin_start: int
    bin_count: int
    lead_bin_count: int
    fits: bool

    @property
    def lanes(self):
        return bin(self.lane_mask).count("1")

    def profile(self, number, grid, log_size=POINTS_LOG, bin_start=None, bin_count=None):
        bank = FIRST_ANGLE_BANK + number % ANGLE_BANKS
        fields = dict(
            lane_mask=self.lane_mask,
            log_size=log_size,
            tx_slots=1,
            log_loops=4,
            bin_start=self.bin_start if bin_start is None else bin_start,
            bin_count=self.bin_count if bin_count is None else bin_count,
            group_chirps=1,
            group_count=16,
            range_out_shift=5,
            azimuth_log_size=AZIMUTH_LOG_SIZE,
            elevation_log_size=ELEVATION_LOG_SIZE,
            azimuth_out_shift=AZIMUTH_OUT_SHIFT,
            elevation_out_shift=0,
            calibration_bank=bank,
            array_map_bank=bank,
        )
        if grid:
            fields["cfar"] = grid_cfar()
        return angle_profile(**fields)

    def load(self, log_size, chirp_gap):
        points = 1 << log_size
        period = chirp_gap + sum(self.spacing[index % len(self.spacing)] for index in range(points))
        return self.lanes * points / 2 / period


# Post-processing of one frame fits in the spare capacity of the next in the first and last case only. In the
# two others the Doppler pass ends inside the next frame and the angle pass runs past its end. Under range load
# the angle pass moves only 1.1 to 1.8 detections per microsecond in these cases (its printed rate), so the
# fitting cases keep fewer bins than their spare samples would allow.
CASES = {
    "r16_80": LoadCase("R = 16, valids 10 cycles apart", 0xFFFF, (10,), 64, 64, 64, True),
    "r16_84": LoadCase("R = 16, valids 9 and 10 cycles apart", 0xFFFF, (9, 10), 0, 256, 96, False),
    "r16_85": LoadCase("R = 16, valids 9, 9, 10, 9 and 10 cycles apart", 0xFFFF, (9, 9, 10, 9, 10), 0, 256, 96,
                       False),
    "r15_83": LoadCase("R = 15, valids 9 cycles apart", 0xF7FF, (9,), 32, 256, 96, False),
    "r13_81": LoadCase("R = 13, valids 8 cycles apart", 0x7DF7, (8,), 16, 48, 48, True),
}


def case_frames(case, full):
    """Return the profiles of a case and whether each frame holds a target grid.

    The full run has every frame at 1,024 points. The short run has a lead-in frame of 256 points, whose
    Doppler and angle work is queued while one frame at 1,024 points arrives, and that frame keeps few bins.
    Every frame but the last holds a grid.
    """
    if full:
        return [(case.profile(number, number < FULL_FRAMES - 1), number < FULL_FRAMES - 1)
                for number in range(FULL_FRAMES)]
    return [(case.profile(0, True, LEAD_POINTS_LOG, 0, case.lead_bin_count), True),
            (case.profile(1, False, bin_count=SHORT_BIN_COUNT), False)]


def grid_scene(rng, profile, array_map):
    """Return the grid targets of a frame and its chirps, every target at the same level in its range bin."""
    targets = grid_targets(rng, profile, max(2, profile.bin_count // GRID_COLUMNS))
    amplitude = GRID_LEVEL * (1 << profile.range_out_shift) / profile.points
    starts = dense_chirps(rng, profile, targets, amplitude, array_map, noise=GRID_NOISE)
    return targets, [start.chirp for start in starts]


def in_window(events, first, last):
    return sum(1 for cycle, _ in events if first <= cycle < last)


def header_cycle(env, number):
    """Return the AW cycle of a frame's list header, taking the headers of each base in frame order."""
    base = env.result(number).list_base
    headers = [cycle for cycle, address in env.bus.aw if address == base]
    index = number // 2
    return headers[index] if index < len(headers) else None


async def run_case(dut, key, full=False):
    case = CASES[key]
    frames = case_frames(case, full)
    profiles = [profile for profile, _ in frames]
    label = f"range load {key}"
    env = FrameEnv(dut, seed_for(f"range_load_{key}"))
    await env.reset()
    env.memory.latency = MEMORY_LATENCY
    env.reader.latency = MEMORY_LATENCY

    # Draw each frame's angle tables and the grid scenes
    tables, scenes, grids = [], [], {}
    for number, (profile, grid) in enumerate(frames):
        array_map = linear_array(profile.channels, 1 << profile.azimuth_log_size)
        tables.append((random_calibration(env.rng), array_map))
        scenes.append(None)
        if grid:
            targets, scenes[number] = grid_scene(env.rng, profile, array_map)
            grids[number] = len(targets)
    budget = sum(post_budget(profile) for profile in profiles) + ANGLE_RECORD_CYCLES * sum(grids.values())
    env.start_watchdog(budget + 200_000, label)
    angle_bus = AngleBusMonitor(dut, max(profile.cube_bytes() for profile in profiles))
    for number, profile in enumerate(profiles):
        doppler = profile.bin_count * profile.channels * profile.loops
        env.progress(f"{case.name}, frame {number}: N {profile.points}, K {profile.bin_count} from bin "
                     f"{profile.bin_start}, {doppler} Doppler samples, {grids.get(number, 'a few random')} targets, "
                     f"angle tables in bank {profile.calibration_bank}, range load "
                     f"{100 * case.load(profile.log_size, CHIRP_GAP[1]):.1f} to "
                     f"{100 * case.load(profile.log_size, CHIRP_GAP[0]):.1f} %")

    # Play the frames back to back and check every output against the model
    errors, taken, final, beat_log = await run_sequence(env, label, profiles, case.spacing, CHIRP_GAP,
                                                        fraction=0.05, angle_tables=tables, scenes=scenes)
    errors += await check_sequence(env, profiles, beat_log)

    # Print each frame's angle pass and check that every grid gave its detections
    for number in range(len(profiles)):
        log_angle(env, number)
        found = env.result(number)
        env.progress(f"frame {number}: the model lists {len(found.records)} records with angle fields, each checked "
                     f"against the captured list above, and {sum(found.angle_busy)} angle samples")
        if number in grids and len(found.records) < GRID_FOUND * grids[number]:
            errors.append(f"stimulus: frame {number} lists {len(found.records)} records for {grids[number]} grid "
                          f"targets, at least {100 * GRID_FOUND:.0f} % wanted")

    # Check the drops
    dropped = await env.read(rp.REG_CHIRPS_DROPPED)
    env.progress(f"CHIRPS_DROPPED {dropped}, monitor saw {final.aborts} aborts")
    if dropped:
        errors.append(f"{dropped} chirps dropped at up to {100 * case.load(POINTS_LOG, CHIRP_GAP[0]):.1f} % "
                      "range load")

    # Check the abort rule, which aborts a frame only when a new frame needs its cube or descriptor slot
    if final.aborts:
        errors.append(f"{final.aborts} frames aborted, none may be, because no frame-start of these "
                      f"{len(profiles)} frames needs a range cube or descriptor slot that an earlier frame holds")

    # Check where each frame's post-processing ended against the input of the next frame
    for number in range(len(profiles) - 1):
        cycle = header_cycle(env, number)
        next_end = taken[number + 2].cycle
        inside = cycle is not None and cycle < next_end
        log(f"frame {number}: header at cycle {cycle}, input of frame {number + 1} ends at cycle {next_end}, "
            f"post-processing {'fits inside' if inside else 'runs past'} the next frame")
        if case.fits and not inside:
            errors.append(f"frame {number}: post-processing did not fit in the spare capacity of frame {number + 1}")
        if not case.fits and inside:
            errors.append(f"stimulus: frame {number}'s post-processing fitted, so its work was not queued "
                          f"throughout frame {number + 1}")

    # Check that an earlier frame's angle pass ran during the input of the last frame
    for number in range(1, len(profiles)):
        first, last = taken[number].cycle, taken[number + 1].cycle
        log(f"input of frame {number}, cycles {first} to {last}: {in_window(angle_bus.gathers, first, last)} angle "
            f"gathers and {in_window(angle_bus.records, first, last)} record writes of earlier frames")
    if not in_window(angle_bus.records, taken[-2].cycle, taken[-1].cycle):
        errors.append(f"stimulus: no angle record was written during the input of frame {len(profiles) - 1}, so "
                      "no angle work was queued there")
    count = len(env.result(0).records)
    rate, span = angle_bus.throughput(taken[1].cycle, count)
    if rate is not None:
        log(f"frame 0: angle pass of {count} detections in {span} cycles from its first gather, {rate:.2f} "
            "detections per microsecond under range load (printed only)")
    angle_bus.stop()

    # Check the pipeline figures of every frame, print those of the drain, keep the idle gaps for their own test
    for number in range(len(profiles)):
        errors += check_window(window(f"{label} frame {number}", taken[number], taken[number + 1]))
    check_window(window(f"{label} after the input", taken[-1], final), checked=False)
    keep_gaps(final, label)
    errors += check_range_wait(final, label)
    log(f"{label}: input ended at cycle {taken[-1].cycle}, every frame done by cycle {final.cycle}")
    env.stop_watchdog()
    report(errors, label)


@cocotb.test()
async def test_range_load_r16_80(dut):
    """R = 16 at 1,024 points, valids 10 cycles apart, the lead-in frame's post-processing fits."""
    await run_case(dut, "r16_80")


@cocotb.test()
async def test_range_load_idle_gaps(dut):
    """At most 8 idle cycles with work queued between two transforms, in the case above."""
    report(check_kept_gaps(["range load r16_80"]), "range load idle gaps")
