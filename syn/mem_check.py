#!/usr/bin/env python3
"""Memory check of a synthesized block"""

import argparse
import json
import sys


def is_constant(bits):
    return all(isinstance(bit, str) for bit in bits)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mem_json")
    parser.add_argument("--max-bits", type=int, required=True)
    args = parser.parse_args()

    with open(args.mem_json, encoding="utf-8") as handle:
        design = json.load(handle)

    failures = 0
    count = 0
    for module in design["modules"].values():
        for name, cell in module["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            count += 1
            size = int(cell["parameters"]["SIZE"], 2)
            width = int(cell["parameters"]["WIDTH"], 2)
            bits = size * width
            connections = cell["connections"]
            source = cell["attributes"].get("src", "").split("/")[-1]

            # Classify the array, only a variable address makes a RAM
            if not connections.get("WR_ADDR") and not connections.get("WR_DATA"):
                kind = "constant table"
            elif is_constant(connections.get("WR_ADDR", [])) and is_constant(
                connections.get("RD_ADDR", [])
            ):
                kind = "registers"
            else:
                kind = "ram"

            verdict = "ok"
            if kind == "ram" and bits > args.max_bits:
                verdict = "FAIL, RAM over the flop limit"
                failures += 1
            print(f"mem_check: {size} x {width} = {bits} bits, {kind}, {verdict}: {source} {name}")

    print(f"mem_check: {count} arrays, {failures} RAMs over {args.max_bits} bits")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
