#!/usr/bin/env python3
"""Die and core of a macro block from its macro rows and its cells."""

import argparse
import math
import re
import sys

# Grid steps of macro_grid.tcl and the ASAP7 rows
X_STEP = 0.432
Y_STEP = 2.160
ROW_HEIGHT = 0.270
SITE_WIDTH = 0.054
CORE_MARGIN = 1.080


def snap_up(value, step):
    return math.ceil(value / step - 1e-9) * step


def read_stat(path):
    """Return the macro counts by name and the total area of the block."""
    macros = {}
    total_area = None
    with open(path) as stat:
        for line in stat:
            match = re.match(r"^\s*(\d+)\s+\S+\s+(fakeram\S+)\s*$", line)
            if match:
                macros[match.group(2)] = macros.get(match.group(2), 0) + int(match.group(1))
            match = re.match(r"^\s*Chip area for module .*: ([0-9.]+)", line)
            if match:
                total_area = float(match.group(1))
    if total_area is None:
        sys.exit(f"core_area: no chip area in {path}")
    return macros, total_area


def read_size(lef_dir, name):
    with open(f"{lef_dir}/{name}.lef") as lef:
        for line in lef:
            match = re.match(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)", line)
            if match:
                return float(match.group(1)), float(match.group(2))
    sys.exit(f"core_area: no SIZE in {lef_dir}/{name}.lef")


def macro_rows_height(macros, width, halo_x, halo_y, origin_x=0.0):
    """Height taken by the macro rows of macro_grid.tcl in a core of this width."""
    x_first = snap_up(origin_x + halo_x, X_STEP)
    x_end = origin_x + width
    x = x_first
    row_top = -halo_y
    row_bottom = row_top
    for macro_width, macro_height in macros:
        if x != x_first and x + macro_width + halo_x > x_end:
            x = x_first
            row_top = row_bottom - 2 * halo_y
            row_bottom = row_top
        if x + macro_width + halo_x > x_end:
            return None
        row_bottom = min(row_bottom, row_top - snap_up(macro_height, Y_STEP))
        x = snap_up(x + macro_width + 2 * halo_x, X_STEP)
    return -row_bottom + halo_y


def snap_down(value, step):
    return math.floor(value / step + 1e-9) * step


def grid_fits(macros, core, halo_x, halo_y):
    """Place the macros as macro_grid.tcl does in this core and tell whether they fit."""
    x_min, y_min, x_max, y_max = core
    x_first = snap_up(x_min + halo_x, X_STEP)
    x = x_first
    row_top = y_max - halo_y
    row_bottom = row_top
    for macro_width, macro_height in macros:
        if x != x_first and x + macro_width + halo_x > x_max + 1e-9:
            x = x_first
            row_top = row_bottom - 2 * halo_y
            row_bottom = row_top
        y = snap_down(row_top - macro_height, Y_STEP)
        if y - halo_y < y_min - 1e-9 or x + macro_width + halo_x > x_max + 1e-9:
            return False
        row_bottom = min(row_bottom, y)
        x = snap_up(x + macro_width + 2 * halo_x, X_STEP)
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, help="synth_stat.txt of the block")
    parser.add_argument("--lef-dir", required=True, help="folder of the macro LEF files")
    parser.add_argument("--halo", type=float, nargs=2, required=True, help="macro halo x and y in um")
    parser.add_argument("--utilization", type=float, required=True, help="cell use of the cell area in percent")
    parser.add_argument("--min-side", type=float, default=20.0, help="smallest core side in um")
    args = parser.parse_args()

    counts, total_area = read_stat(args.stat)
    if not counts:
        sys.exit(f"core_area: {args.stat} lists no macro")

    # Order the macros as macro_grid.tcl does, tallest first
    macros = []
    macro_area = 0.0
    for name in sorted(counts):
        size = read_size(args.lef_dir, name)
        macros += [size] * counts[name]
        macro_area += size[0] * size[1] * counts[name]
    macros.sort(key=lambda size: -size[1])
    cell_area = max(total_area - macro_area, 0.0)
    cell_room = cell_area * 100.0 / args.utilization
    halo_x, halo_y = args.halo

    # Try every core width on the macro grid and keep the smallest near-square core
    widest = max(width for width, _ in macros)
    width = snap_up(max(widest + 2 * halo_x + X_STEP, args.min_side), X_STEP)
    best = None
    while width < 4000.0:
        rows = macro_rows_height(macros, width, halo_x, halo_y, snap_up(CORE_MARGIN, SITE_WIDTH))
        if rows is not None:
            height = max(rows + cell_room / width, args.min_side)
            height = snap_up(height, Y_STEP)
            ratio = height / width
            if 0.5 <= ratio <= 2.0:
                area = width * height
                if best is None or area < best[0] - 1e-6:
                    best = (area, width, height)
        if best is not None and width * width > 4 * best[0]:
            break
        width = snap_up(width + X_STEP, X_STEP)
    if best is None:
        sys.exit("core_area: no core width fits the macros")

    _, width, height = best
    core_x = snap_up(CORE_MARGIN, SITE_WIDTH)
    core_y = snap_up(CORE_MARGIN, ROW_HEIGHT)

    # Grow the core by grid steps until the placement on the absolute grid fits,
    # because the core edge is not on the macro grid and each row can lose a step
    for _ in range(64):
        if grid_fits(macros, (core_x, core_y, core_x + width, core_y + height), halo_x, halo_y):
            break
        height = snap_up(height + Y_STEP, Y_STEP)
        if not grid_fits(macros, (core_x, core_y, core_x + width, core_y + height), halo_x, halo_y):
            width = snap_up(width + X_STEP, X_STEP)
    else:
        sys.exit("core_area: no core fits the macro grid")
    die_width = width + 2 * core_x
    die_height = height + 2 * core_y
    print(f"DIE_AREA=0 0 {die_width:.3f} {die_height:.3f}")
    print(f"CORE_AREA={core_x:.3f} {core_y:.3f} {core_x + width:.3f} {core_y + height:.3f}")
    print(f"core_area: {len(macros)} macros of {macro_area:.1f} um2, cells {cell_area:.1f} um2 at "
          f"{args.utilization:g} %, core {width:.3f} x {height:.3f} um", file=sys.stderr)


if __name__ == "__main__":
    main()
