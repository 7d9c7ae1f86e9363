"""Range load with post-processing queued"""

from dataclasses import dataclass

import cocotb

from frame_env import FrameEnv, frame_profile, post_budget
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


@dataclass
class LoadCase:
    """One range load: lanes, the valid spacing pattern, the kept bins and those of the lead-in frame."""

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

    def profile(self, log_size=POINTS_LOG, bin_start=None, bin_count=None):
        return frame_profile(
            lane_mask=self.lane_mask,
            log_size=log_size,
            tx_slots=1,
            log_loops=4,
            bin_start=self.bin_start if bin_start is None else bin_start,
            bin_count=self.bin_count if bin_count is None else bin_count,
            group_chirps=1,
            group_count=16,
            range_out_shift=5,
        )

    def load(self, log_size, chirp_gap):
        points = 1 << log_size
        period = chirp_gap + sum(self.spacing[index % len(self.spacing)] for index in range(points))
        return self.lanes * points / 2 / period


# Post-processing of one frame fits in the spare capacity of the next in the first and last case only
CASES = {
    "r16_80": LoadCase("R = 16, valids 10 cycles apart", 0xFFFF, (10,), 64, 128, 128, True),
    "r16_84": LoadCase("R = 16, valids 9 and 10 cycles apart", 0xFFFF, (9, 10), 0, 256, 256, False),
    "r15_83": LoadCase("R = 15, valids 9 cycles apart", 0xF7FF, (9,), 32, 256, 256, False),
    "r13_81": LoadCase("R = 13, valids 8 cycles apart", 0x7DF7, (8,), 16, 112, 112, True),
}


def case_profiles(case, full):
    """Return the frames of a case.

    The full run has every frame at 1,024 points. The short run has a lead-in frame of 256 points, whose
    Doppler work is queued while one frame at 1,024 points arrives, and that frame keeps few bins.
    """
    if full:
        return [case.profile() for _ in range(FULL_FRAMES)]
    return [case.profile(LEAD_POINTS_LOG, 0, case.lead_bin_count), case.profile(bin_count=SHORT_BIN_COUNT)]


def header_cycle(env, number):
    """Return the AW cycle of a frame's list header, taking the headers of each base in frame order."""
    base = env.result(number).list_base
    headers = [cycle for cycle, address in env.bus.aw if address == base]
    index = number // 2
    return headers[index] if index < len(headers) else None


async def run_case(dut, key, full=False):
    case = CASES[key]
    profiles = case_profiles(case, full)
    label = f"range load {key}"
    env = FrameEnv(dut, seed_for(f"range_load_{key}"))
    await env.reset()
    env.memory.latency = MEMORY_LATENCY
    env.reader.latency = MEMORY_LATENCY
    env.start_watchdog(sum(post_budget(profile) for profile in profiles) + 200_000, label)
    for number, profile in enumerate(profiles):
        doppler = profile.bin_count * profile.channels * profile.loops
        env.progress(f"{case.name}, frame {number}: N {profile.points}, K {profile.bin_count} from bin "
                     f"{profile.bin_start}, {doppler} Doppler samples, range load "
                     f"{100 * case.load(profile.log_size, CHIRP_GAP[1]):.1f} to "
                     f"{100 * case.load(profile.log_size, CHIRP_GAP[0]):.1f} %")

    # Play the frames back to back and check every output against the model
    errors, taken, final, beat_log = await run_sequence(env, label, profiles, case.spacing, CHIRP_GAP,
                                                        fraction=0.05)
    errors += await check_sequence(env, profiles, beat_log)
    dropped = await env.read(rp.REG_CHIRPS_DROPPED)
    env.progress(f"CHIRPS_DROPPED {dropped}, monitor saw {final.aborts} aborts")
    if dropped:
        errors.append(f"{dropped} chirps dropped at up to {100 * case.load(POINTS_LOG, CHIRP_GAP[0]):.1f} % "
                      "range load")
    if final.aborts:
        errors.append(f"{final.aborts} frames aborted, none may be with {len(profiles)} frames in flight")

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
            errors.append(f"stimulus: frame {number}'s post-processing fitted, so Doppler work was not queued "
                          f"throughout frame {number + 1}")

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
