"""DDM frame of 65,536 folded cells"""

import cocotb

from ddm_env import bands, ddm_profile, describe_setting, folded_bins, log_records, rotation_errors
from frame_env import FrameEnv, check_frames, expected_irq, post_budget, random_targets, scene_events
from mrs_model import range_path as rp
from top_env import report, seed_for

# K = 4,096 and L = 32 at M = 2: K x L / M = 65,536, where a TDM frame of K x L = 131,072 is refused
PROFILE = ddm_profile(bands(1, 1, (1,)), lane_mask=0x0001, log_size=12, log_loops=5, bin_start=0, bin_count=4096,
                      range_out_shift=4)
TARGETS = 8
SNR_DB = (20.0, 28.0)
POST_CYCLES = 600_000


@cocotb.test()
async def test_ddm_cells(dut):
    """65,536 folded cells: range cube, range-Doppler cube, list and header bit-exact."""
    env = FrameEnv(dut, seed_for("ddm_cells"))
    await env.reset()
    env.start_watchdog(post_budget(PROFILE) + POST_CYCLES, "DDM cells")
    cells = PROFILE.bin_count * folded_bins(PROFILE)
    tdm = PROFILE.bin_count * PROFILE.loops
    errors = []
    if PROFILE.violations():
        errors.append(f"the model refuses the profile: {PROFILE.violations()}")
    env.progress(f"{describe_setting(PROFILE)}, K {PROFILE.bin_count}, {cells} folded cells, K x L {tdm}")
    await env.start_frames(PROFILE)
    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    env.progress("targets " + ", ".join(f"k {t.k} d {t.d}" for t in targets))
    await env.run(scene_events(env.rng, PROFILE, targets))
    await env.wait_frames_done(1, POST_CYCLES, "frame 0")
    log_records(env, 0)
    errors += await check_frames(env, [0], 0)
    errors += rotation_errors(env, 0)
    status = await env.read(rp.REG_IRQ_STATUS)
    if status != expected_irq(env, [0]):
        errors.append(f"IRQ_STATUS {status:#x}, expected {expected_irq(env, [0]):#x}")
    env.stop_watchdog()
    report(errors, "DDM cells")
