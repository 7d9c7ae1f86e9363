"""Frame sequences with changing profiles"""

import numpy as np

import cocotb

from attribution import RANGE
from frame_env import DOPPLER_WINDOW_ENTRIES, doppler_window_address, random_targets, scene_chirps
from load_env import snapshot, start_snapshots
from mrs_model import detection as det
from mrs_model import frame as fm
from mrs_model import range_path as rp
from top_env import ChirpStart, FrameStart, apply_events, event_cycles, player_records, window_table

RANGE_WINDOW_BASE = 0x4000
RANGE_WINDOW_STRIDE = 0x2000
REG_FRAMES_ABORTED = 0x240
STATUS_ACTIVE_MASK = 0xF
ANGLE_RECORD_CYCLES = 400


def range_regions(profiles):
    return sorted({(base, base + profile.cube_bytes()) for profile in profiles for base in profile.range_cube_bases})


def doppler_regions(profiles):
    return sorted({(profile.doppler_cube_base, profile.doppler_cube_base + profile.doppler_cube_bytes())
                   for profile in profiles if profile.post_enable})


def inside(address, regions):
    return any(low <= address < high for low, high in regions)


def check_cubes(env, owners, profiles, numbers):
    """Check the range-Doppler cube of every frame against the writes given to it by address."""
    ranges, dopplers = range_regions(profiles), doppler_regions(profiles)
    if any(inside(low, ranges) or inside(high - 1, ranges) for low, high in dopplers):
        return ["stimulus: a range-Doppler cube overlaps a range cube"]
    errors = []
    for number in numbers:
        if env.model.frames[number].profile.post_enable:
            errors += env.check_cube(number, owners)
    tiles = sum(len(owners.bursts(number, RANGE)) for number in numbers)
    beats = sum(len(owners.doppler_beats(number)[0]) for number in numbers)
    env.progress(f"cubes: {tiles} range tiles and {beats} range-Doppler beats given to frames {numbers[0]} to "
                 f"{numbers[-1]}")
    return errors


def spaced_events(rng, profile, chirps, spacing, chirp_gap, frame_gap):
    """Return one frame of chirps, valids apart by the spacing pattern in turn, after frame_gap cycles."""
    events = [FrameStart(frame_gap)]
    steps = tuple(spacing) if isinstance(spacing, (tuple, list)) else (spacing,)
    pattern = np.array([steps[index % len(steps)] for index in range(profile.points - 1)], dtype=np.int64)
    for chirp in chirps:
        chirp.gaps = np.concatenate([[int(rng.integers(2, 6))], pattern])
        events.append(ChirpStart(chirp, int(rng.integers(*chirp_gap))))
    return events


def sequence_events(rng, profile, targets, spacing, chirp_gap, frame_gap, array_map=None):
    """Return one frame of scene chirps with the valid spacing of spaced_events."""
    return spaced_events(rng, profile, scene_chirps(rng, profile, targets, array_map=array_map), spacing, chirp_gap,
                         frame_gap)


def doppler_table(rng):
    return window_table(rng, 2 * DOPPLER_WINDOW_ENTRIES)[:DOPPLER_WINDOW_ENTRIES]


def angle_banks(profile, tables):
    """Return the angle tables of a frame as the model takes them, or None for a frame without the pass."""
    if not profile.angle_enable:
        return None
    if tables is None:
        raise ValueError("a frame with the angle pass needs its calibration and array-map words")
    if isinstance(tables, dict):
        return tables
    calibration, array_map = tables
    return {"calibration": {profile.calibration_bank: list(calibration)},
            "array_map": {profile.array_map_bank: list(array_map)}}


def model_sequence(env, profiles, frames, range_tables, doppler_tables, angle_tables):
    """Run the range model with each frame's profile committed before it, then its post-processing."""
    for number, (profile, events) in enumerate(zip(profiles, frames)):
        if profile.range_window_enable:
            env.tables[profile.range_window_bank] = range_tables[number]
        env.model.shadow_write()
        env.model.commit(profile)
        apply_events(env.model, events)
    for number, profile in enumerate(profiles):
        frame = env.model.frames[number]
        if profile.post_enable:
            tables = {profile.doppler_window_bank: doppler_tables[number]}
            banks = angle_banks(profile, angle_tables[number])
            env.results[number] = fm.post_process(frame, env.range_image(number), tables,
                                                  range_overflow=number in env.range_overflow, angle_tables=banks)
            if banks:
                for name in banks:
                    env.angle_tables[name].update(banks[name])


def table_writes(profile, range_table, doppler_table_values, angle_tables=None, loaded=None):
    """Return the APB writes that load a profile's window banks and its angle banks.

    loaded maps an angle bank to the words last written to it, and a bank that
    already holds the profile's words is not written again.
    """
    writes = []
    if profile.range_window_enable:
        base = RANGE_WINDOW_BASE + RANGE_WINDOW_STRIDE * profile.range_window_bank
        writes += [(base + 4 * index, range_table[index]) for index in range(profile.points // 2)]
    if profile.doppler_window_enable:
        writes += [(doppler_window_address(profile.doppler_window_bank, index), doppler_table_values[index])
                   for index in range(profile.loops // 2)]
    if profile.angle_enable and angle_tables is not None:
        loaded = {} if loaded is None else loaded
        calibration, array_map = angle_tables
        for table, bank, words, address in (("calibration", profile.calibration_bank, calibration,
                                             fm.calibration_address),
                                            ("array_map", profile.array_map_bank, array_map, fm.array_map_address)):
            if loaded.get((table, bank)) != list(words):
                writes += [(address(bank, channel), word) for channel, word in enumerate(words)]
                loaded[(table, bank)] = list(words)
    return writes


CELL_AVERAGING = det.CfarSettings()
ORDERED = det.CfarSettings(
    mode=det.MODE_ORDERED_STATISTIC,
    range_window=det.Window(train=6, guard=1, rank=9, offset=0x280),
    doppler_window=det.Window(train=4, guard=2, rank=5, offset=0x300),
)



async def wait_record(env, record, poll=64):
    while int(env.dut.player_index.value) < record and int(env.dut.player_busy.value):
        await env.clock_cycles(poll)


async def write_all(env, writes, label, errors):
    """Write registers or table entries, counting PSLVERR responses."""
    refused = 0
    for address, value in writes:
        _, slave_error = await env.access(address, value)
        refused += slave_error
    if refused:
        errors.append(f"{label}: {refused} of {len(writes)} writes returned PSLVERR")


async def host_changes(env, profiles, range_tables, doppler_tables, angle_tables, loaded, start_records, fraction,
                       errors):
    """During each frame, load the next frame's tables, write its shadow registers and commit."""
    while not int(env.dut.player_busy.value):
        await env.clock_cycles(1)
    for number in range(len(profiles) - 1):
        upcoming = profiles[number + 1]
        frame_start, next_start = start_records[number], start_records[number + 1]
        await wait_record(env, frame_start + int(fraction * (next_start - frame_start)))
        label = f"during frame {number}"
        writes = table_writes(upcoming, range_tables[number + 1], doppler_tables[number + 1], angle_tables[number + 1],
                              loaded)
        await write_all(env, writes, f"{label}, table banks", errors)
        await write_all(env, upcoming.registers(), f"{label}, shadow registers", errors)
        await write_all(env, [(rp.REG_COMMIT, 1)], f"{label}, COMMIT", errors)
        pending = await env.read(rp.REG_COMMIT)
        index = int(env.dut.player_index.value)
        env.progress(f"{label}: {len(writes)} table entries written, profile of frame {number + 1} committed at "
                     f"record {index}, next frame-start at record {next_start}")
        if pending != 1:
            errors.append(f"{label}: COMMIT {pending} after the commit")
        if index >= next_start:
            errors.append(f"{label}: the host finished after the next frame-start, the frame is too short")


async def run_sequence(env, label, profiles, spacing, chirp_gap=(16, 40), fraction=0.3, targets=3,
                       snr_db=(20.0, 28.0), frame_gaps=None, angle_tables=None, scenes=None):
    """Play frames back to back with the host committing each next profile during the frame before.

    targets is the number of point targets of every frame, or a list with one number per frame.
    frame_gaps gives the cycles before each frame-start, a short chirp gap when None. angle_tables gives each
    frame's (calibration, array map) words, which the host writes to the banks that the profile names unless
    they already hold them. scenes gives each frame's chirps, random point targets where it is None.

    Returns the errors, the monitor snapshots at every frame-start and at the end of the input, the snapshot
    once every frame was done, and the frame owners of every write by then.
    """
    # Build the frames, their tables and the model
    angle_tables = angle_tables or [None] * len(profiles)
    scenes = scenes or [None] * len(profiles)
    counts = list(targets) if isinstance(targets, (list, tuple)) else [targets] * len(profiles)
    frames, range_tables, doppler_tables = [], [], []
    for number, profile in enumerate(profiles):
        chosen = random_targets(env.rng, profile, counts[number], snr_db) if scenes[number] is None else None
        gap = int(env.rng.integers(*chirp_gap)) if frame_gaps is None else frame_gaps[number]
        if chosen is not None:
            array_map = angle_tables[number][1] if profile.angle_enable and angle_tables[number] else None
            frames.append(sequence_events(env.rng, profile, chosen, spacing, chirp_gap, gap, array_map))
            scene = "targets " + ", ".join(f"k {t.k} d {t.d}" for t in chosen)
        else:
            frames.append(spaced_events(env.rng, profile, scenes[number], spacing, chirp_gap, gap))
            scene = "chirps given"
        range_tables.append(window_table(env.rng, profile.points))
        doppler_tables.append(doppler_table(env.rng))
        env.progress(f"frame {number}: N {profile.points}, R {profile.lanes}, T {profile.tx_slots}, L "
                     f"{profile.loops}, K {profile.bin_count} from {profile.bin_start}, CFAR mode "
                     f"{profile.cfar.mode}, angle pass {'on' if profile.angle_enable else 'off'}, {scene}")
    model_sequence(env, profiles, frames, range_tables, doppler_tables, angle_tables)
    start_records, cycles = [0], [0]
    for events in frames:
        start_records.append(start_records[-1] + len(player_records(events)))
        cycles.append(cycles[-1] + event_cycles(events))

    # Load and commit the first profile
    errors = []
    loaded = {}
    await write_all(env, table_writes(profiles[0], range_tables[0], doppler_tables[0], angle_tables[0], loaded),
                    "first table banks", errors)
    await write_all(env, profiles[0].registers() + [(rp.REG_COMMIT, 1)], "first profile", errors)
    await env.write(rp.REG_IRQ_ENABLE, rp.IRQ_FRAME_DONE | rp.IRQ_FRAME_OVERRUN)
    await env.enable()

    # Play every frame while the host commits the next profile
    begin = env.cycles() + 2
    taken, snapshot_task = start_snapshots(env.dut, [begin + cycle for cycle in cycles])
    host_task = cocotb.start_soon(host_changes(env, profiles, range_tables, doppler_tables, angle_tables, loaded,
                                               start_records, fraction, errors))
    await env.play_segment([event for events in frames for event in events])
    await host_task
    await snapshot_task
    budget = sum(profile.bin_count * profile.channels * profile.loops for profile in profiles) + 100_000
    budget += sum(ANGLE_RECORD_CYCLES * len(env.result(number).records) for number, profile in enumerate(profiles)
                  if profile.angle_enable)
    await wait_done_or_idle(env, len(profiles), budget, label)
    return errors, taken, snapshot(env.dut), env.attribution()


async def wait_done_or_idle(env, count, cycles, label, poll=256):
    """Poll FRAMES_DONE until it reaches count, and give up early once STATUS shows no live frame."""
    start = env.cycles()
    idle_polls = 0
    while True:
        done = await env.read(rp.REG_FRAMES_DONE)
        if done >= count:
            env.progress(f"{label}: FRAMES_DONE {done} after {env.cycles() - start} cycles")
            return
        status = await env.read(rp.REG_STATUS)
        idle_polls = idle_polls + 1 if status & STATUS_ACTIVE_MASK == 0 else 0
        if idle_polls >= 4 or env.cycles() - start > cycles:
            await print_state(env)
            raise AssertionError(f"{label}: FRAMES_DONE {done}, expected {count}, STATUS {status:#x} after "
                                 f"{env.cycles() - start} cycles")
        await env.clock_cycles(poll)


async def print_state(env):
    """Print the frame counters, the drops and every list header written, to explain a stuck sequence."""
    names = {"CHIRPS_STORED": rp.REG_CHIRPS_STORED, "CHIRPS_DROPPED": rp.REG_CHIRPS_DROPPED,
             "DROP_CAUSE": rp.REG_DROP_CAUSE, "EXTRA_SAMPLES": rp.REG_EXTRA_SAMPLES, "EXTRA_CHIRPS": rp.REG_EXTRA_CHIRPS,
             "FRAMES_DONE": rp.REG_FRAMES_DONE, "FRAMES_ABORTED": REG_FRAMES_ABORTED,
             "CONFIG_ERRORS": rp.REG_CONFIG_ERRORS, "FRAME_NUMBER": rp.REG_FRAME_NUMBER,
             "IRQ_STATUS": rp.REG_IRQ_STATUS}
    values = {name: await env.read(address) for name, address in names.items()}
    env.progress("state: " + ", ".join(f"{name} {value:#x}" for name, value in values.items()))
    for base, header, _, _ in env.lists:
        env.progress(f"list header at {base:#x}: {fm.unpack_header(header)}")
    final = snapshot(env.dut)
    env.progress(f"monitor: {final.aborts} aborts, last at cycle {final.abort_cycle}, now cycle {final.cycle}")


async def check_sequence(env, profiles, owners, empty=()):
    """Check memory, cubes, reads, lists, headers and counters of a sequence with no abort.

    The frames numbered in empty may have a list without records.
    """
    numbers = list(range(len(profiles)))
    errors = env.check_memory()
    errors += check_cubes(env, owners, profiles, numbers)
    errors += env.check_reads(numbers)
    errors += env.check_list_order(0, 0)
    for number in numbers:
        errors += env.check_captured(number)
        if not env.result(number).records and number not in empty:
            errors.append(f"frame {number}: the stimulus gave no detection, so the list check is empty")
    results = [env.result(number) for number in numbers]
    extra = {
        "frames_done": len(profiles),
        "busy_cycles": env.model.counters["busy_cycles"]
        + sum(found.profile.bin_count * found.profile.channels * found.profile.loops + sum(found.angle_busy)
              for found in results),
        "fft_overflows": env.model.counters["fft_overflows"]
        + sum(int(found.overflow.sum()) + found.angle_overflows for found in results),
        "output_saturations": env.model.counters["output_saturations"]
        + sum(found.saturations + found.angle_saturations for found in results),
    }
    errors += await env.check_counters(extra)
    aborted = await env.read(REG_FRAMES_ABORTED)
    if aborted:
        errors.append(f"FRAMES_ABORTED {aborted}, no frame may be aborted")
    number = await env.read(rp.REG_FRAME_NUMBER)
    if number != len(profiles) - 1:
        errors.append(f"FRAME_NUMBER {number}, expected {len(profiles) - 1}")
    return errors
