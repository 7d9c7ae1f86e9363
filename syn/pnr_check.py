#!/usr/bin/env python3
"""Layout verdict of one block from its report log."""

import argparse
import re
import sys
import time

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def parse(lines):
    figures = {}
    patterns = {
        "routed": r"^pnr: routed nets (\d+)$",
        "unrouted": r"^pnr: unrouted nets (\d+)$",
        "router_routed": r"^pnr: router reports the design (routed)$",
        "drc": r"^pnr: DRC violations (\d+)$",
        "drc_metric": r"^pnr: router DRC metric (\d+)$",
        "check_setup": r"^pnr: check_setup lines (\d+)$",
        "cells": r"^pnr: cells (\d+), macros (\d+), physical-only cells (\d+)$",
        "area": r"^pnr: area ([0-9.]+) um2 in cells, ([0-9.]+) um2 in macros$",
        "die": r"^pnr: die ([0-9.]+) x ([0-9.]+) um$",
        "reference": r"^pnr: port delay reference (\S+), (\S+), (macro|standard cell)$",
        "virtual_reference": r"^pnr: port delay reference virtual clock (\S+)$",
        "sequential": r"^pnr: sequential cells (\d+)$",
        "utilization": r"^pnr: utilization ([0-9.]+) % of a ([0-9.]+) um2 core$",
    }
    for corner in CORNERS:
        for check in CHECKS:
            patterns[f"{corner} {check}"] = rf"^pnr: {corner} {check} slack (-?[0-9.]+) ps, "
    for line in lines:
        for key, pattern in patterns.items():
            match = re.match(pattern, line)
            if match:
                figures[key] = match.groups()
    return figures, list(patterns)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="output of pnr_report.tcl")
    parser.add_argument("--block", required=True)
    parser.add_argument("--start-file", required=True,
                        help="file holding the layout's start time in seconds since the epoch")
    arguments = parser.parse_args()

    try:
        with open(arguments.log, encoding="utf-8", errors="replace") as handle:
            lines = [line.rstrip("\n") for line in handle]
    except OSError as error:
        print(f"pnr: {arguments.block} report log unreadable: {error}")
        return 1

    figures, keys = parse(lines)
    failures = []

    # Read the wall time from the start of synthesis
    try:
        with open(arguments.start_file, encoding="utf-8") as handle:
            wall_time = int(time.time()) - int(handle.read().strip())
    except (OSError, ValueError) as error:
        wall_time = None
        failures.append(f"no start time: {error}")

    # Treat a missing figure as a failure, where a flop and a virtual clock
    # are the two forms of the delay reference
    for key in keys:
        if key in ("reference", "virtual_reference"):
            continue
        if key not in figures:
            failures.append(f"no '{key}' figure in the report")
    references = [key for key in ("reference", "virtual_reference") if key in figures]
    if len(references) != 1:
        failures.append(f"{len(references)} port delay references in the report, not one")

    # Judge the routing
    if "unrouted" in figures and int(figures["unrouted"][0]) != 0:
        failures.append(f"{figures['unrouted'][0]} unrouted nets")
    if "routed" in figures and int(figures["routed"][0]) == 0:
        failures.append("no routed net")
    if "drc" in figures and int(figures["drc"][0]) != 0:
        failures.append(f"{figures['drc'][0]} DRC violations")
    if "drc_metric" in figures and int(figures["drc_metric"][0]) != 0:
        failures.append(f"router metric gives {figures['drc_metric'][0]} DRC violations")
    if "check_setup" in figures and int(figures["check_setup"][0]) != 0:
        failures.append(f"check_setup reported {figures['check_setup'][0]} lines")

    # Accept only a standard-cell flop as the port delay reference, or a
    # virtual clock in a netlist with no flop, latch or macro at all
    if "reference" in figures:
        _, master, kind = figures["reference"]
        if kind != "standard cell" or not master.startswith("DFF"):
            failures.append(f"port delay reference is a {kind} ({master}), not a flop")
    if "virtual_reference" in figures:
        sequential = int(figures["sequential"][0]) if "sequential" in figures else None
        macros = int(figures["cells"][1]) if "cells" in figures else None
        if sequential != 0 or macros != 0:
            failures.append(f"port delay reference is the virtual clock {figures['virtual_reference'][0]} "
                            f"in a netlist with {sequential} sequential cells and {macros} macros")

    # Judge the slack at both corners
    for corner in CORNERS:
        for check in CHECKS:
            key = f"{corner} {check}"
            if key in figures and float(figures[key][0]) < 0.0:
                failures.append(f"{corner} {check} slack {figures[key][0]} ps")

    # Print the summary
    block = arguments.block
    if "routed" in figures and "unrouted" in figures:
        print(f"pnr: {block} routed nets {figures['routed'][0]}, unrouted {figures['unrouted'][0]}")
    if "drc" in figures:
        print(f"pnr: {block} DRC violations {figures['drc'][0]}")
    for corner in CORNERS:
        slacks = [f"{check} {figures[f'{corner} {check}'][0]} ps" for check in CHECKS
                  if f"{corner} {check}" in figures]
        if slacks:
            print(f"pnr: {block} {corner} worst " + ", ".join(slacks))
    if "cells" in figures and "area" in figures:
        cells, macros, _ = figures["cells"]
        cell_area, macro_area = figures["area"]
        print(f"pnr: {block} {cells} cells, {macros} macros, "
              f"{cell_area} um2 in cells, {macro_area} um2 in macros")
    if "reference" in figures:
        print(f"pnr: {block} port delay reference {figures['reference'][0]} ({figures['reference'][1]})")
    if "virtual_reference" in figures:
        print(f"pnr: {block} port delay reference virtual clock {figures['virtual_reference'][0]}")
    if "sequential" in figures:
        print(f"pnr: {block} {figures['sequential'][0]} sequential cells")
    if "die" in figures:
        print(f"pnr: {block} die {figures['die'][0]} x {figures['die'][1]} um")
    if "utilization" in figures:
        print(f"pnr: {block} utilization {figures['utilization'][0]} % of the core")
    if wall_time is not None:
        print(f"pnr: {block} wall time {wall_time} s from synthesis to report")

    # Give the verdict
    for failure in failures:
        print(f"pnr: {block} FAIL, {failure}")
    if failures:
        return 1
    print(f"pnr: {block} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
