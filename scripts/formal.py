#!/usr/bin/env python3
"""Run one SymbiYosys proof and report its result, engine and depth."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parent.parent


def read_sections(path):
    """Return the lines of every section of an .sby file."""
    sections = {}
    current = None
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            current = match.group(1)
            sections.setdefault(current, [])
        elif current is not None:
            sections[current].append(line)
    return sections


def task_lines(lines, task):
    """Keep the lines of one task, dropping the task prefixes."""
    kept = []
    for line in lines:
        match = re.match(r"([\w ]+):\s+(.*)", line)
        if match:
            if task in match.group(1).split():
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def describe(sections, task):
    """Return the engines and the depth claim of one task."""
    options = {}
    for line in task_lines(sections.get("options", []), task):
        parts = line.split(None, 1)
        if len(parts) == 2:
            options[parts[0]] = parts[1]
    engines = task_lines(sections.get("engines", []), task)
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        claim = f"bounded, depth {depth}"
    elif mode == "prove" and all(engine.startswith("abc pdr") for engine in engines):
        claim = "unbounded"
    elif mode == "prove":
        claim = f"unbounded, induction depth {depth}"
    else:
        claim = f"mode {mode or 'unset'}"
    return mode, engines, claim, int(depth)


def count_assertions(model):
    """Count the assertions of a prepared model, and those from the checkers."""
    total = 0
    checked = 0
    sources = []
    for raw in model.read_text().splitlines():
        line = raw.strip()
        if line.startswith("attribute "):
            match = re.match(r'attribute \\src "([^"]*)"', line)
            if match:
                sources.append(match.group(1))
            continue
        if line.startswith("cell $assert "):
            total += 1
            if any(source.startswith("rtl/checkers/") for source in sources):
                checked += 1
        sources = []
    return total, checked


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("sby", type=Path, help="proof file, dv/formal/NAME.sby")
    parser.add_argument("--work", type=Path, required=True, help="work folder of sby")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit in seconds")
    args = parser.parse_args()

    # Resolve the paths here, sby runs in the repository root
    args.sby = args.sby.resolve()
    args.work = args.work.resolve()

    name = args.sby.stem
    sections = read_sections(args.sby)
    tasks = task_lines(sections.get("tasks", []), "")
    if len(tasks) > 1:
        print(f"formal: {name} FAIL, {len(tasks)} tasks, a proof file holds one")
        return 1
    task = tasks[0].split()[0] if tasks else ""
    mode, engines, claim, depth = describe(sections, task)
    if mode not in ("bmc", "prove") or not engines:
        print(f"formal: {name} FAIL, mode '{mode}' with {len(engines)} engines")
        return 1

    print(f"formal: {name} started ({'; '.join(engines)}, {claim})", flush=True)
    log_path = args.work.parent / f"{name}.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    command = ["sby", "-f", "-d", str(args.work), str(args.sby)]
    try:
        with open(log_path, "w") as log:
            process = subprocess.Popen(
                command,
                cwd=REPO_ROOT,
                stdout=log,
                stderr=subprocess.STDOUT,
                start_new_session=True,
            )
            try:
                returncode = process.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                # Stop the solvers too, they run in the session of sby
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                returncode = None
    except FileNotFoundError:
        print(f"formal: {name} FAIL, sby is not on PATH")
        return 1
    seconds = time.monotonic() - start

    # Take the verdict from the last DONE line of the log
    text = log_path.read_text(errors="replace")
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "NO-RESULT"
    if returncode is None:
        status = "TIMEOUT"
    elif status == "PASS" and returncode != 0:
        status = f"PASS-RC{returncode}"
    returned = re.findall(r"summary: engine_\d+ \(([^)]*)\) returned (\w+)", text)
    engine_text = "; ".join(f"{engine} {verdict}" for engine, verdict in returned) or "no engine result"
    failed = re.findall(r"summary:\s+failed assertion (\S+)", text)

    # abc bmc3 reports a pass for any number of frames, so check that it reached the depth
    frames = [int(count) for count in re.findall(r"No output asserted in (\d+) frames", text)]
    if status == "PASS" and mode == "bmc" and frames and min(frames) < depth:
        status = f"SHORT-{min(frames)}"

    # A proof with no assertion left cannot fail, so it does not pass. The
    # harness helpers are assertions too, so the checker's own must remain.
    model = args.work / "model" / "design_prep.il"
    assertions, checked = count_assertions(model) if model.exists() else (0, 0)
    if status == "PASS" and assertions == 0:
        status = "NO-ASSERTION"
    elif status == "PASS" and checked == 0:
        status = "NO-CHECKER-ASSERTION"

    print(
        f"formal: {name} {status} in {seconds:.0f} s ({engine_text}, {claim}, "
        f"{assertions} assertions, {checked} from checkers), log {log_path}"
    )
    for assertion in failed:
        print(f"formal: {name} failed {assertion}")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
