"""Doppler-division MIMO frames"""

from dataclasses import replace

import numpy as np

from angle_env import angle_profile, linear_array
from frame_env import frame_profile, virtual_channels
from mrs_model import ddm
from mrs_model import frame as fm
from mrs_model import range_path as rp

# Record field of the rotation
ROTATION_SHIFT = 195
ROTATION_MASK = (1 << ddm.ROTATION_WIDTH) - 1
GATHER_BOUNDARY = 512


def bands(tx_count, log_bands, table, enable=True) -> ddm.DdmProfile:
    """Return the DDM fields of T transmitters in the bands of table, M = 2^log_bands."""
    return ddm.DdmProfile(log_bands=log_bands, tx_count=tx_count, bands=tuple(table), enable=enable)


def with_ddm(profile, setting=ddm.TDM, **changes):
    """Return a frame profile with the given DDM fields and changes."""
    return replace(profile, ddm=setting, **changes)


def ddm_profile(setting, angle=False, **fields):
    """Return the small full-frame profile with the DDM fields of setting.

    Without group fields the group is the largest one that fits a half, so
    G x GROUP_COUNT = L.
    """
    fields.setdefault("tx_slots", 1)
    profile = (angle_profile if angle else frame_profile)(ddm=setting, **fields)
    if "group_chirps" not in fields:
        profile.group_chirps = rp.largest_group(profile.descriptor())
        profile.group_count = profile.loops // profile.group_chirps
    return profile


def folded_bins(profile) -> int:
    """Return Ld in a DDM frame and L in a TDM frame."""
    return profile.ddm.folded_bins(profile.loops) if profile.ddm_enabled else profile.loops


def virtual_array(profile) -> list:
    """Place the virtual channels on a line of azimuth positions."""
    return linear_array(virtual_channels(profile), 1 << profile.azimuth_log_size)


def describe_setting(profile) -> str:
    if not profile.ddm_enabled:
        return f"TDM, T {profile.tx_slots}, L {profile.loops}"
    setting = profile.ddm
    return (f"DDM, M {setting.bands_count}, T {setting.tx_count}, bands {list(setting.bands[:setting.tx_count])}, "
            f"L {profile.loops}, Ld {folded_bins(profile)}")


# ---------------------------------------------------------------------------
# Records


def rotation_of(record: int) -> int:
    return record >> ROTATION_SHIFT & ROTATION_MASK


def record_cell(record: int) -> tuple[int, int, int]:
    """Return (range bin, resolved Doppler bin, rotation) of a record."""
    return record & 0xFFFF, record >> 16 & 0xFFFF, rotation_of(record)


def log_records(env, number, limit=12):
    found = env.result(number)
    cells = [record_cell(record) for record in found.records]
    env.progress(f"frame {number}: {len(cells)} records (range bin, resolved bin, rotation) {cells[:limit]}"
                 + (" ..." if len(cells) > limit else ""))


def rotation_errors(env, number):
    """Ask for a record with a rotation other than 0, or the ROTATION field is not exercised."""
    found = env.result(number)
    if not any(rotation_of(record) for record in found.records):
        return [f"frame {number}: every record has rotation 0, so the ROTATION field is not exercised"]
    return []


def beyond_fold(profile, targets) -> int:
    """Return the targets whose signed resolved bin lies beyond L / (2M)."""
    half = folded_bins(profile) // 2
    return sum(min(target.d, profile.loops - target.d) > half for target in targets)


# ---------------------------------------------------------------------------
# Gathers


def split_gathers(found) -> list:
    """Return the gather bursts that end on a 512-byte boundary before the R beats of one transmitter."""
    beats = found.profile.lanes
    return [(address, length) for address, length in found.gather_bursts
            if length < beats and (address + length * fm.BEAT_BYTES) % GATHER_BOUNDARY == 0]


def crossing_bins(profile, k) -> list:
    """Return the Doppler bins at kept bin k whose R beats cross a 512-byte boundary of the range-Doppler cube."""
    span = profile.lanes * fm.BEAT_BYTES
    bins = np.arange(profile.loops)
    starts = (k * profile.loops // fm.DOPPLER_GROUP + bins // fm.DOPPLER_GROUP) * span
    return [int(d) for d in bins[starts // GATHER_BOUNDARY != (starts + span - 1) // GATHER_BOUNDARY]]
