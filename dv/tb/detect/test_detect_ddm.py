"""CFAR and peak grouping on the folded map of DDM frames against the model"""

import numpy as np

import cocotb

from mrs_model import ddm as ddm_model
from mrs_model import detection as det
from test_detect import (CA, NUM_SLOTS, OS, DetectEnv, Profile, Scene, clip16, noise_scene, run_short_columns,
                         settings_of, short_column_cases)


# The CFAR reads the NCI map of the Doppler outputs, or the model's map loaded into the testbench
MAP_SOURCES = ["nci", "loaded"]


def band_table(log_bands, bands):
    """DDM fields with transmitter t in band bands[t]."""
    return ddm_model.DdmProfile(log_bands=log_bands, tx_count=len(bands), bands=tuple(bands))


def ddm_scene(rng, label, profile, slot, targets=(), noise=(1.0, 2.0), spread=True):
    """Noise with point targets of a DDM frame, transmitter t of a target at d0 shifted to d0 + b[t] x Ld."""
    bins, channels, loops = profile.bins, profile.channels, profile.loops
    folded = profile.folded_loops
    level = 10 ** rng.uniform(noise[0], noise[1], (bins, 1, loops))
    doppler_i = clip16(rng.normal(0, 1, (bins, channels, loops)) * level)
    doppler_q = clip16(rng.normal(0, 1, (bins, channels, loops)) * level)

    # each target spreads into its range and Doppler neighbours, in every transmitter's band
    steps = ((0, 0, 1.0), (1, 0, 0.4), (-1, 0, 0.4), (0, 1, 0.3), (0, -1, 0.3)) if spread else ((0, 0, 1.0),)
    for k, d0, amplitude in targets:
        for step_k, step_d, gain in steps:
            near_k = k + step_k
            if not 0 <= near_k < bins:
                continue
            for band in profile.ddm.bands[:profile.ddm.tx_count]:
                near_d = (d0 + step_d + band * folded) % loops
                phase = rng.uniform(0, 2 * np.pi, channels)
                doppler_i[near_k, :, near_d] = clip16(amplitude * gain * np.cos(phase))
                doppler_q[near_k, :, near_d] = clip16(amplitude * gain * np.sin(phase))
    return Scene(label, profile, slot, doppler_i, doppler_q)


def place(scene_arrays, profile, k, d0, sample):
    """Put one exact sample on every channel of every transmitter copy of (k, d0)."""
    doppler_i, doppler_q = scene_arrays
    for band in profile.ddm.bands[:profile.ddm.tx_count]:
        d = (d0 + band * profile.folded_loops) % profile.loops
        doppler_i[k, :, d] = sample[0]
        doppler_q[k, :, d] = sample[1]


def reported(scene):
    """Return the (k, resolved bin, rotation) of every expected record."""
    out = []
    for word in scene.records:
        fields = det.unpack_record(word)
        out.append((fields["range_bin"] - scene.profile.bin_start, fields["doppler_bin"], fields["rotation"]))
    return out


@cocotb.test()
@cocotb.parametrize(map_source=MAP_SOURCES)
async def test_ddm_short_maps(dut, map_source):
    """TRAIN 32 on maps of Ld = 8 and 16 bins: TDM at L = 16, DDM at Ld = 8 and 16, range GUARD 8 and the largest Doppler GUARD."""
    rng = np.random.default_rng(301)
    env = DetectEnv(dut, rng)
    await env.reset()

    # The Doppler GUARD must stay below floor((Ld - 1) / 2), so GUARD 8 goes to the range window only
    cases = [
        ("TDM L 16", 16, None, 6),
        ("TDM L 16 GUARD 0", 16, None, 0),
        ("DDM L 32 M 4", 32, band_table(2, bands=(0, 1, 2)), 2),
        ("DDM L 64 M 8", 64, band_table(3, bands=(0, 1, 3)), 0),
        ("DDM L 32 M 2", 32, band_table(1, bands=(1,)), 6),
        ("DDM L 128 M 8", 128, band_table(3, bands=(2, 0, 1, 4)), 6),
    ]
    for number, (label, loops, ddm, guard) in enumerate(cases):
        for mode in (CA, OS):
            profile = Profile(32, loops, 2, 1, 11, settings_of(mode, True, (32, 8, 40, 0x080), (32, guard, 9, 0x080)),
                              ddm=ddm)
            folded = profile.folded_loops
            targets = [(4, 3, 9000), (20, loops - 1, 8000), (31, loops // 2 + 1, 7000)]
            name = f"{label} Ld {folded} {'CA' if mode == CA else 'OS'}"
            if ddm:
                scene = ddm_scene(rng, name, profile, number % NUM_SLOTS, targets)
            else:
                scene = noise_scene(rng, name, profile, number % NUM_SLOTS, targets=targets)
            per_side = min(guard + 32, (folded - 1) // 2) - guard
            dut._log.info("%s: %d Doppler training cells per side, %d records expected", name, per_side,
                          len(scene.records))
            await env.run(scene, record_ready=0.8, inject=map_source == "loaded")


@cocotb.test()
@cocotb.parametrize(map_source=MAP_SOURCES)
async def test_ddm_neighbouring_folded_cells(dut, map_source):
    """L = 128, M = 4, T = 3, b = (0, 1, 2): targets 33 bins apart in neighbouring folded cells are both reported."""
    rng = np.random.default_rng(302)
    env = DetectEnv(dut, rng)
    await env.reset()
    ddm = band_table(2, bands=(0, 1, 2))
    profile = Profile(128, 128, 2, 1, 0, settings_of(CA, True, (8, 2, 8, 0x180), (8, 2, 8, 0x180)), ddm=ddm)
    strong = 9000
    weak = int(strong / np.sqrt(2))

    # (100, 10) and (100, 43) fold to j = 10 and 11, (60, 20) and (61, 84) share j = 20 on neighbouring
    # rows, and (30, 31) and (30, 32) are neighbours across the fold at resolved bins 31 and 32
    targets = [(100, 10, strong), (100, 43, weak), (60, 20, strong), (61, 84, weak), (30, 31, strong), (30, 32, weak)]
    scene = ddm_scene(rng, "neighbouring folded cells", profile, 1, targets, noise=(0.5, 1.0), spread=False)
    seen = reported(scene)
    for k, d0, _ in targets[:4]:
        assert any(r[0] == k and r[1] == d0 for r in seen), f"the model does not report ({k}, {d0}): {seen}"
    assert not any(r[0] == 30 and r[1] == 32 for r in seen), f"the model reports (30, 32) beside (30, 31): {seen}"
    dut._log.info("model reports (100, 10), (100, 43), (60, 20) and (61, 84), and drops (30, 32) beside (30, 31)")
    await env.run(scene, record_ready=0.7, input_rate=0.9, inject=map_source == "loaded")


@cocotb.test()
@cocotb.parametrize(map_source=MAP_SOURCES)
async def test_ddm_random_maps(dut, map_source):
    """Random DDM maps at M = 2, 4 and 16 with a target in every band, so every rotation is reported."""
    rng = np.random.default_rng(303)
    env = DetectEnv(dut, rng)
    await env.reset()
    cases = [
        ("M 2", 32, 64, band_table(1, bands=(1,)), CA, (6, 1, 1, 0x140), (6, 1, 1, 0x140)),
        ("M 4", 48, 64, band_table(2, bands=(2, 0, 1)), OS, (8, 2, 12, 0x140), (4, 1, 6, 0x140)),
        ("M 16 Ld 8", 24, 128, band_table(4, bands=(0, 1, 2, 4, 7)), CA, (6, 1, 1, 0x140), (2, 0, 1, 0x140)),
        ("M 16 Ld 16", 32, 256, band_table(4, bands=(3, 0, 5, 6, 9, 12, 13)), OS, (4, 1, 6, 0x140),
         (5, 1, 8, 0x140)),
    ]
    for number, (label, bins, loops, ddm, mode, range_window, doppler_window) in enumerate(cases):
        profile = Profile(bins, loops, 1 + number % 3, 1, 5 * number, settings_of(mode, True, range_window,
                                                                                  doppler_window), ddm=ddm)
        folded = profile.folded_loops
        bands = ddm.bands_count

        # one target in every band on its own row away from the cube edges, and a few anywhere
        rows = rng.permutation(np.arange(2, bins - 2))
        targets = [(int(rows[s]), s * folded + int(rng.integers(0, folded)), int(rng.uniform(6000, 12000)))
                   for s in range(bands)]
        targets += [(int(rng.integers(0, bins)), int(rng.integers(0, loops)), int(rng.uniform(4000, 9000)))
                    for _ in range(4)]
        scene = ddm_scene(rng, f"random DDM {label}", profile, number % NUM_SLOTS, targets)
        rotations = sorted({r[2] for r in reported(scene)})
        assert rotations == list(range(bands)), f"{scene.label}: rotations {rotations} reported, not all of {bands}"
        dut._log.info("%s: records with every rotation 0 to %d expected", scene.label, bands - 1)
        await env.run(scene, record_ready=0.8, input_rate=0.9, inject=map_source == "loaded")


@cocotb.test()
@cocotb.parametrize(map_source=MAP_SOURCES)
async def test_ddm_plateaus_across_rotations(dut, map_source):
    """Equal map values in neighbouring folded cells: ties inside one rotation give one peak, across rotations two."""
    rng = np.random.default_rng(304)
    env = DetectEnv(dut, rng)
    await env.reset()
    ddm = band_table(2, bands=(0, 1))
    profile = Profile(16, 64, 1, 1, 2, settings_of(OS, True, (4, 1, 4, 0x100), (4, 1, 4, 0x100)), ddm=ddm)
    folded = profile.folded_loops
    bins, channels, loops = profile.bins, profile.channels, profile.loops
    doppler_i = np.full((bins, channels, loops), 3, dtype=np.int64)
    doppler_q = np.full((bins, channels, loops), -2, dtype=np.int64)
    arrays = (doppler_i, doppler_q)
    sample = (7000, 2500)

    # (5, j 6, s 0) beside (5, j 7, s 2)
    place(arrays, profile, 5, 6, sample)
    place(arrays, profile, 5, 7 + 2 * folded, sample)

    # a 2 x 2 block, j 3 at s 1 and j 4 at s 3 on rows 10 and 11
    for k in (10, 11):
        place(arrays, profile, k, 3 + folded, sample)
        place(arrays, profile, k, 4 + 3 * folded, sample)

    # one rotation across j 9 and 10, and resolved bins 15 and 16 across the fold
    place(arrays, profile, 13, 9 + folded, sample)
    place(arrays, profile, 13, 10 + folded, sample)
    place(arrays, profile, 2, folded - 1, sample)
    place(arrays, profile, 2, folded, sample)
    scene = Scene("plateaus across rotations", profile, 0, doppler_i, doppler_q)

    seen = {(r[0], r[1]) for r in reported(scene)}
    wanted = {(5, 6), (5, 7 + 2 * folded), (10, 3 + folded), (10, 4 + 3 * folded), (13, 9 + folded), (2, folded)}
    assert seen == wanted, f"the model reports {sorted(seen)}, the scene is built for {sorted(wanted)}"
    dut._log.info("model reports the plateau peaks %s", sorted(wanted))
    await env.run(scene, record_ready=0.6, inject=map_source == "loaded")

    # the same map with the peak grouping stalled and in another slot
    scene = Scene("plateaus across rotations, slot 2", profile, 2, doppler_i, doppler_q)
    await env.run(scene, record_ready=0.3, input_rate=0.7, inject=map_source == "loaded")


@cocotb.test()
@cocotb.parametrize(map_source=MAP_SOURCES)
async def test_ddm_range_window_over_short_columns(dut, map_source):
    """K = 8 with range TRAIN 32 and GUARD 1 to 8 on DDM maps of Ld = 8 and 16, both modes, Doppler pass on and off."""
    rng = np.random.default_rng(305)
    env = DetectEnv(dut, rng)
    await env.reset()
    maps = [
        ("K 8 DDM L 32 M 4 Ld 8", 32, band_table(2, bands=(0, 1, 2)), (32, 2, 9, 0x080)),
        ("K 8 DDM L 64 M 4 Ld 16", 64, band_table(2, bands=(2, 0, 3)), (32, 6, 20, 0x080)),
    ]
    for label, loops, ddm, doppler_window in maps:
        await run_short_columns(env, rng, label, short_column_cases(32), loops, doppler_window, ddm_scene, ddm=ddm,
                                inject=map_source == "loaded")
