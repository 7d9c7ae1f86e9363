"""Range tile model checks"""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mrs_model import frame as fm  # noqa: E402
from mrs_model import ingest  # noqa: E402
from mrs_model import range_path as rp  # noqa: E402
from mrs_model.reorder import JOB_RANGE, Descriptor, transform_output  # noqa: E402

BASES = (0x10_0000, 0x20_0000, 0x30_0000)
DOPPLER_BASE = 0x40_0000
LISTS = (0x50_0000, 0x58_0000)


def eight_point_profile(**fields):
    """N = 8 with its only window, two lanes, three TX slots and 16 loops."""
    base = fm.FrameProfile(lane_mask=0x0201, log_size=3, tx_slots=3, log_loops=4, bin_start=0, bin_count=8,
                           group_chirps=48, group_count=1, range_out_shift=0, range_window_enable=False,
                           doppler_window_enable=False, doppler_out_shift=1, range_cube_bases=BASES,
                           doppler_cube_base=DOPPLER_BASE, list_bases=LISTS)
    return replace(base, **fields)


def random_chirp(rng, tx_slot, points):
    shape = (ingest.NUM_LANES, points)
    return ingest.Chirp(tx_slot, rng.integers(-6000, 6000, shape), rng.integers(-6000, 6000, shape),
                        np.full(points, 8, dtype=np.int64))


def play_frame(profile, seed, skip=()):
    """Run one frame of random chirps through the range model, leaving out the positions in skip."""
    rng = np.random.default_rng(seed)
    model = rp.RangePathModel()
    model.commit(profile)
    frame = model.frame_start()
    chirps = []
    for position in range(profile.positions):
        chirp = random_chirp(rng, position % profile.tx_slots, profile.points)
        if position in skip:
            chirp = ingest.Chirp(chirp.tx_slot, chirp.i[:, :3], chirp.q[:, :3], chirp.gaps[:3])
        chirps.append(chirp)
        model.chirp(chirp)
    model.end_frame()
    return model, frame, chirps


def memory_image(frame, garbage_seed=None):
    """Return a word image that holds the frame's range cube, random elsewhere when a seed is given."""
    size = (frame.base + frame.profile.cube_bytes()) // rp.WORD_BYTES + 64
    if garbage_seed is None:
        image = np.zeros(size, dtype=np.uint32)
    else:
        image = np.random.default_rng(garbage_seed).integers(0, 1 << 32, size, dtype=np.uint64).astype(np.uint32)
    fm.overlay_range(image, frame)
    return image


def test_bin_count_limits():
    print("K is a multiple of 8 from 8 to 4,096, and N = 8 takes only BIN_START 0 and K 8")
    accepted = {
        "N 8, K 8": eight_point_profile(),
        "N 16, K 8 at BIN_START 8": eight_point_profile(log_size=4, bin_start=8),
        "N 64, K 24": eight_point_profile(log_size=6, bin_start=40, bin_count=24),
        "N 4,096, K 4,088": eight_point_profile(log_size=12, lane_mask=0x1, tx_slots=1, bin_start=8,
                                                bin_count=4088, group_chirps=4, group_count=4),
    }
    refused = {
        "N 8, K 16": eight_point_profile(bin_count=16),
        "N 8, BIN_START 1": eight_point_profile(bin_start=1),
        "N 8, K 0": eight_point_profile(bin_count=0),
        "N 8, K 4": eight_point_profile(bin_count=4),
        "N 64, K 12": eight_point_profile(log_size=6, bin_count=12),
        "N 64, K 20": eight_point_profile(log_size=6, bin_count=20),
        "N 4,096, K 4,104": eight_point_profile(log_size=12, lane_mask=0x1, tx_slots=1, bin_count=4104,
                                                group_chirps=4, group_count=4),
    }
    for label, profile in accepted.items():
        print(f"accepted: {label}")
        assert profile.violations() == [], label
    for label, profile in refused.items():
        print(f"refused: {label}")
        assert profile.violations(), label


def test_eight_point_commit_is_taken():
    print("a commit of N = 8 is taken at the frame-start with no configuration error")
    model = rp.RangePathModel()
    model.commit(eight_point_profile())
    frame = model.frame_start()
    assert frame.profile.points == 8 and frame.profile.bin_count == 8
    assert model.counters["config_errors"] == 0 and model.irq_status == 0


def test_partial_tile_addresses_by_hand():
    print("N = 8, V = 6, L = 16: one partial tile per transform in a range cube of 16-bin tiles")
    profile = eight_point_profile()
    assert profile.channels == 6 and profile.tiles == 1 and profile.partial_tile
    # tile (3 / 16) x V + 4 = 4, times L plus 5 = 69, times 64, plus 3 x 4
    assert rp.tile_address(profile, 0x1000, 3, 4, 5) == 0x1000 + 69 * 64 + 12
    assert profile.cube_bytes() == 16 * 6 * 16 * 4
    assert profile.doppler_cube_bytes() == 8 * 6 * 16 * 4

    print("K = 24: a full tile, then a partial one")
    wide = eight_point_profile(log_size=5, bin_start=4, bin_count=24)
    assert wide.tiles == 2 and wide.partial_tile
    assert rp.tile_address(wide, 0, 16, 0, 0) == 6 * 16 * 64
    assert wide.cube_bytes() == 32 * 6 * 16 * 4
    assert not eight_point_profile(log_size=5, bin_count=32).partial_tile


@pytest.mark.parametrize("log_size, bin_start, bin_count", [(3, 0, 8), (4, 8, 8), (5, 4, 24)])
def test_partial_tile_words(log_size, bin_start, bin_count):
    """Every element as the reorder model gives it, and zeros after the last bin of a partial tile."""
    profile = eight_point_profile(log_size=log_size, bin_start=bin_start, bin_count=bin_count)
    model, frame, chirps = play_frame(profile, 17 + log_size)
    print(f"N {profile.points}, K {bin_count}: {len(frame.tiles)} tiles, {len(frame.words)} words written")
    assert model.counters["chirps_stored"] == profile.positions
    assert len(frame.tiles) == profile.positions * profile.lanes * profile.tiles
    assert len(frame.words) == profile.cube_bytes() // rp.WORD_BYTES
    assert min(frame.words) == frame.base and max(frame.words) == frame.base + profile.cube_bytes() - rp.WORD_BYTES

    # Compare one chirp's transform with the reorder model
    position = 7
    fate = frame.fates[position]
    desc = Descriptor(job=JOB_RANGE, frame=0, out_shift=profile.range_out_shift, bin_start=bin_start,
                      bin_count=bin_count)
    for rank in range(profile.lanes):
        channel = fate.tx_slot * profile.lanes + rank
        samples, _ = transform_output(fate.y_i[rank], fate.y_q[rank], list(profile.range_schedule), desc)
        for kept, sample in enumerate(samples):
            address = rp.tile_address(profile, frame.base, kept, channel, fate.loop)
            assert frame.words[address] == rp.pack_word(sample.i, sample.q)
        last = rp.tile_address(profile, frame.base, bin_count - 1, channel, fate.loop)
        print(f"channel {channel}: words after bin {bin_count - 1} of the partial tile are zero")
        for offset in range(1, rp.TILE_BINS - rp.PARTIAL_TILE_BINS + 1):
            assert frame.words[last + offset * rp.WORD_BYTES] == 0
        assert (last + rp.WORD_BYTES - frame.base) % rp.TILE_BYTES == fm.BEAT_BYTES


def test_dropped_chirp_leaves_its_partial_tiles():
    profile = eight_point_profile()
    _, frame, _ = play_frame(profile, 23, skip={4})
    loop, slot = divmod(4, profile.tx_slots)
    print(f"a short chirp at position 4 writes neither half of its tiles (loop {loop}, slot {slot})")
    for rank in range(profile.lanes):
        tile = rp.tile_address(profile, frame.base, 0, slot * profile.lanes + rank, loop)
        assert tile not in frame.tiles
        assert all(tile + offset * rp.WORD_BYTES not in frame.words for offset in range(rp.TILE_BINS))
    assert len(frame.tiles) == (profile.positions - 1) * profile.lanes


@pytest.mark.parametrize("log_size, bin_start, bin_count, log_loops", [(3, 0, 8, 4), (5, 4, 24, 5), (4, 0, 16, 4)])
def test_doppler_reads_whole_tiles(log_size, bin_start, bin_count, log_loops):
    """The pass reads K16 x V x L / 128 bursts in address order from the base."""
    profile = eight_point_profile(log_size=log_size, bin_start=bin_start, bin_count=bin_count, log_loops=log_loops,
                                  group_chirps=3 << log_loops)
    bursts = fm.read_bursts(profile, BASES[1])
    sixteens = 16 * -(-bin_count // 16)
    print(f"N {profile.points}, K {bin_count}, L {profile.loops}: {len(bursts)} bursts")
    assert len(bursts) == sixteens * profile.channels * profile.loops // 128
    assert bursts == [BASES[1] + 512 * index for index in range(len(bursts))]
    assert len(bursts) * fm.READ_BURST_BEATS * fm.BEAT_BYTES == profile.cube_bytes()


def test_doppler_pass_ignores_the_unused_half():
    print("the second beat of a partial tile is read but makes no Doppler input")
    profile = eight_point_profile()
    _, frame, _ = play_frame(profile, 29)
    zeros = fm.post_process(frame, memory_image(frame), {})
    image = memory_image(frame)
    for address in frame.tiles:
        start = (address + fm.BEAT_BYTES) // rp.WORD_BYTES
        image[start:start + fm.BEAT_ELEMENTS] = 0xA5A5_5A5A
    changed = fm.post_process(frame, image, {})
    assert changed.words == zeros.words and changed.records == zeros.records
    assert changed.header == zeros.header
    print(f"{len(zeros.words)} range-Doppler words, K x V x L = {profile.doppler_cube_bytes() // 4}")
    assert len(zeros.words) == profile.doppler_cube_bytes() // rp.WORD_BYTES
    assert zeros.doppler_i.shape == (profile.bin_count, profile.channels, profile.loops)


def test_read_error_on_the_unused_half():
    profile = eight_point_profile()
    _, frame, _ = play_frame(profile, 31)
    image = memory_image(frame, garbage_seed=3)
    clean = fm.post_process(frame, image, {})
    unused = frame.tiles[5] + fm.BEAT_BYTES
    used = frame.tiles[9]

    print("SLVERR on beat 1 of a partial tile: data unchanged, header bit 51 set")
    result = fm.post_process(frame, image, {}, error_beats={unused})
    assert fm.pass_read_errors(profile, frame.base, {unused}) == 1
    assert result.words == clean.words and bool(result.read_ok.all())
    assert fm.unpack_header(result.header)["read_error"] == 1
    assert fm.unpack_header(clean.header)["read_error"] == 0
    assert result.header == clean.header | 1 << 51

    print("SLVERR on beat 0: its 8 elements read as zero")
    result = fm.post_process(frame, image, {}, error_beats={used})
    assert int((~result.read_ok).sum()) == fm.BEAT_ELEMENTS
    assert result.words != clean.words
    assert fm.unpack_header(result.header)["read_error"] == 1

    print("a beat outside the cube or the pass is not counted")
    outside = frame.base + profile.cube_bytes()
    assert fm.pass_read_errors(profile, frame.base, {outside, frame.base - fm.BEAT_BYTES}) == 0
