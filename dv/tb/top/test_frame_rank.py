"""Ordered statistic at RANK 2 x TRAIN in full frames"""

from dataclasses import replace

import cocotb

from frame_env import FrameEnv, Target, frame_profile, post_budget, run_refusals, scene_events
from mrs_model import detection as det
from top_env import report, seed_for

TRAIN = det.MAX_TRAIN
GUARD = 1
RANK = 2 * TRAIN
WIDEST = frame_profile(
    lane_mask=0x0003,
    tx_slots=1,
    log_size=7,
    log_loops=6,
    bin_start=8,
    bin_count=96,
    group_chirps=32,
    group_count=2,
    cfar=det.CfarSettings(
        mode=det.MODE_ORDERED_STATISTIC,
        range_window=det.Window(train=TRAIN, guard=GUARD, rank=RANK, offset=0x300),
        doppler_window=det.Window(train=TRAIN, guard=GUARD, rank=RANK, offset=0x300),
    ),
)

# Sets that break the RANK rule and must be refused at their frame-start
REFUSED = [
    ("range RANK 65 at TRAIN 32", replace(WIDEST, cfar=replace(
        WIDEST.cfar, range_window=replace(WIDEST.cfar.range_window, rank=RANK + 1)))),
    ("Doppler RANK 0", replace(WIDEST, cfar=replace(
        WIDEST.cfar, doppler_window=replace(WIDEST.cfar.doppler_window, rank=0)))),
]
SNR_DB = 30.0


def rank_targets(profile):
    """One target with the full 64-cell range window, the others where the range window is cut or Doppler wraps."""
    last_bin, last_loop = profile.bin_count - 1, profile.loops - 1
    middle = profile.bin_count // 2
    return [Target(middle, 20, SNR_DB), Target(0, 5, SNR_DB), Target(last_bin, 40, SNR_DB),
            Target(20, 30, SNR_DB), Target(70, 0, SNR_DB), Target(80, last_loop, SNR_DB)]


def training_cells(profile, k):
    """Range bins of the training cells of bin k, cut at the cube edges."""
    offsets = range(GUARD + 1, GUARD + TRAIN + 1)
    cells = [k - offset for offset in offsets] + [k + offset for offset in offsets]
    return [cell for cell in cells if 0 <= cell < profile.bin_count]


def check_statistics(env, number, profile):
    """Every target must be reported, with the largest of its range training cells as its statistic.

    The records are compared bit-exact with the DUT by check_frames, so this
    ties the DUT to the RANK rule without the model's own ordering.
    """
    found = env.result(number)
    records = {(fields["range_bin"], fields["doppler_bin"]): fields
               for fields in (det.unpack_record(word) for word in found.records)}
    errors = []
    full = 0
    for target in rank_targets(profile):
        cell = (profile.bin_start + target.k, target.d)
        if cell not in records:
            errors.append(f"frame {number}: stimulus gave no record at {cell}, records {sorted(records)}")
            continue
        cells = training_cells(profile, target.k)
        full += len(cells) == RANK
        largest = int(found.value[cells, target.d].max())
        if records[cell]["statistic"] != largest:
            errors.append(f"frame {number}: statistic {records[cell]['statistic']:#x} at {cell} with "
                          f"{len(cells)} training cells, the largest is {largest:#x}")
        env.progress(f"frame {number}: record at {cell}, {len(cells)} training cells, statistic "
                     f"{records[cell]['statistic']:#x}")
    if full == 0:
        errors.append(f"frame {number}: no target has all {RANK} training cells")
    return errors


@cocotb.test()
async def test_frame_rank(dut):
    """RANK 64 at TRAIN 32 in both directions, mid-cube and at the range edges, then two sets refused."""
    env = FrameEnv(dut, seed_for("frame_rank"))
    await env.reset()
    env.start_watchdog(post_budget(WIDEST, 1 + len(REFUSED)), "frame rank")
    await env.start_frames(WIDEST)

    def play(number):
        env.progress(f"frame {number}: targets mid-cube, at the range edges and at the Doppler wrap")
        return scene_events(env.rng, WIDEST, rank_targets(WIDEST))

    failures = await run_refusals(env, WIDEST, REFUSED, play, lambda number: check_statistics(env, number, WIDEST),
                                  first_label="RANK 2 x TRAIN")
    env.stop_watchdog()
    report(failures, "frame rank")
