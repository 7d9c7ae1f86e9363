#!/usr/bin/env python3
"""Mutation testing of the RTL with planted test bugs."""

import argparse
import fcntl
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2

# Folders never copied into a mutant's tree
COPY_IGNORE = shutil.ignore_patterns(
    "build", ".git", "__pycache__", ".pytest_cache", "sim_build", "results.xml"
)

# File lists compiled by check --build
BUILD_LISTS = [
    "rtl/mrs_common.f",
    "rtl/mrs_fft.f",
    "rtl/mrs_reorder.f",
    "rtl/mrs_ingest.f",
    "rtl/mrs_host.f",
    "rtl/mrs_cube_writer.f",
    "rtl/mrs_sequencer.f",
    "rtl/mrs_doppler_reader.f",
    "rtl/mrs_nci.f",
    "rtl/mrs_cfar.f",
    "rtl/mrs_peak.f",
    "rtl/mrs_angle.f",
    "rtl/mrs_top.f",
    "rtl/mrs_checkers.f",
]

# Identifier words that mark a line as control logic
CONTROL_WORDS = {
    "valid", "ready", "first", "last", "advance", "state", "count", "ptr",
    "pointer", "enable", "en", "full", "empty", "we", "wen", "ren", "push",
    "pop",
}

# Lines that declare rather than compute
DECLARATION = re.compile(
    r"^(localparam|parameter|logic|wire|reg|bit|int|integer|genvar|input|output|"
    r"inout|typedef|import|package|endpackage|module|endmodule|function|"
    r"endfunction|task|endtask|bind|assert|assume|cover|property|endproperty|"
    r"sequence|endsequence|`|\$error|\$fatal|\$display|\$info|\$warning)\b"
)
STATEMENT = re.compile(r"(<=|[^=!<>]=[^=]|^if\b|^end else if\b|^else if\b|\?)")

# Constant settings, enum items and generate conditions, fixed at elaboration
ELABORATION = re.compile(r"(^[A-Z]\w*\s*=|:\s*g_\w+|^for\b|\bgenvar\b)")


def log(message):
    print(message, flush=True)


# ---------------------------------------------------------------------------
# Table


def read_table(path=TABLE):
    """Return the header comment lines and the rows of the table."""
    header = []
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            line = raw.rstrip("\n")
            if line.startswith("#") or not line.strip():
                if not rows:
                    header.append(line)
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                if fields != COLUMNS:
                    sys.exit(f"mutants: {path}:{number}: columns are not {COLUMNS}")
                continue
            if len(fields) == len(COLUMNS) - 1:
                fields.append("")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: {path}:{number}: expected {len(COLUMNS)} fields")
            row = dict(zip(COLUMNS, fields))
            if not row["line"].isdigit() or row["kind"] not in ("control", "data"):
                sys.exit(f"mutants: {path}:{number}: bad line number or kind")
            row["line"] = int(row["line"])
            rows.append(row)
    return header, rows


def append_rows(rows, path=TABLE):
    with open(path, "a", encoding="utf-8") as handle:
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def line_state(row, root=ROOT):
    """Say whether the row's line still holds its old text."""
    path = root / row["file"]
    if not path.is_file():
        return "file gone"
    lines = path.read_text(encoding="utf-8").split("\n")
    if row["line"] > len(lines):
        return "line gone"
    if lines[row["line"] - 1].strip() != row["old"]:
        return "line changed"
    return "ok"


def apply_row(row, root):
    """Replace the row's line in the tree at root, keeping its indentation."""
    path = root / row["file"]
    lines = path.read_text(encoding="utf-8").split("\n")
    current = lines[row["line"] - 1]
    if current.strip() != row["old"]:
        raise RuntimeError(f"{row['id']}: line {row['line']} of {row['file']} changed")
    indent = current[: len(current) - len(current.lstrip())]
    lines[row["line"] - 1] = indent + row["new"]
    path.write_text("\n".join(lines), encoding="utf-8")


# ---------------------------------------------------------------------------
# Fault operators, each returns the mutated code or None


def split_comment(text):
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position].rstrip(), text[position:]


def bracket_depths(code):
    """Depth inside [] at every character."""
    depths = []
    depth = 0
    for char in code:
        if char == "]":
            depth -= 1
        depths.append(depth)
        if char == "[":
            depth += 1
    return depths


def operand_before(code, position):
    before = code[:position].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def op_swap_plus_minus(code):
    depths = bracket_depths(code)
    for position, char in enumerate(code):
        if char not in "+-" or depths[position] > 0:
            continue
        neighbours = code[position - 1 : position] + code[position + 1 : position + 2]
        if any(other in neighbours for other in "+-:>="):
            continue
        if not operand_before(code, position):
            continue
        swapped = "-" if char == "+" else "+"
        return code[:position] + swapped + code[position + 1 :]
    return None


def op_swap_eq_neq(code):
    match = re.search(r"(?<![=!<>])==(?!=)|!=(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(0) == "==" else "=="
    return code[: match.start()] + swapped + code[match.end() :]


def op_lt_to_le(code):
    match = re.search(r"(?<![<])<(?![<=])", code)
    if not match:
        return None
    return code[: match.start()] + "<=" + code[match.end() :]


def op_gt_to_ge(code):
    match = re.search(r"(?<![->=])>(?![>=])", code)
    if not match:
        return None
    return code[: match.start()] + ">=" + code[match.end() :]


def op_and_to_or(code):
    return code.replace("&&", "||", 1) if "&&" in code else None


def op_or_to_and(code):
    return code.replace("||", "&&", 1) if "||" in code else None


def op_delete_not(code):
    match = re.search(r"~(?![\^&|])|!(?!=)", code)
    if not match:
        return None
    return code[: match.start()] + code[match.end() :]


def op_invert_if(code):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for position in range(start, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                condition = code[start + 1 : position]
                return f"{code[:start]}(!({condition})){code[position + 1:]}"
    return None


def op_one_to_zero(code):
    return code.replace("1'b1", "1'b0", 1) if "1'b1" in code else None


def op_number_plus_one(code):
    depths = bracket_depths(code)
    pattern = re.compile(r"(\d+'[sS]?[dD])(\d+)\b|(?<!['\w.])(\d+)(?![\w'.])")
    for match in pattern.finditer(code):
        if depths[match.start()] > 0:
            continue
        if match.group(2) is not None:
            start, value = match.start(2), int(match.group(2))
            end = match.end(2)
        else:
            start, value = match.start(3), int(match.group(3))
            end = match.end(3)
        return code[:start] + str(value + 1) + code[end:]
    return None


def op_swap_mux_arms(code):
    question = code.find("?")
    if question < 0:
        return None
    depth = 0
    colon = None
    end = len(code)
    for position in range(question + 1, len(code)):
        char = code[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = position
                break
            depth -= 1
        elif char == "?" and depth == 0 and colon is None:
            return None
        elif char == ":" and depth == 0 and colon is None:
            colon = position
        elif char in ";," and depth == 0:
            end = position
            break
    if colon is None:
        return None
    true_arm = code[question + 1 : colon].strip()
    false_arm = code[colon + 1 : end].strip()
    if not true_arm or not false_arm or "?" in false_arm:
        return None
    return f"{code[:question + 1]} {false_arm} : {true_arm}{code[end:]}"


OPERATORS = {
    "swap-plus-minus": op_swap_plus_minus,
    "swap-eq-neq": op_swap_eq_neq,
    "lt-to-le": op_lt_to_le,
    "gt-to-ge": op_gt_to_ge,
    "and-to-or": op_and_to_or,
    "or-to-and": op_or_to_and,
    "delete-not": op_delete_not,
    "invert-if": op_invert_if,
    "one-to-zero": op_one_to_zero,
    "number-plus-one": op_number_plus_one,
    "swap-mux-arms": op_swap_mux_arms,
}


def op_zero_value(code):
    match = re.match(
        r"^((?:assign\s+)?[A-Za-z_]\w*(?:\[[^\]]*\])*(?:\.\w+(?:\[[^\]]*\])*)*\s*(?:<=|=)(?!=))\s*(.+);$",
        code,
    )
    if not match or match.group(2).strip() in ("'0", "0"):
        return None
    return f"{match.group(1)} '0;"


# Operators left out of a draw unless named with --extra-operators. A plain
# copy (a header field, a select) has no operator of the fixed list.
EXTRA_OPERATORS = {
    "zero-value": op_zero_value,
}


def mutations(text, extra=()):
    """Map every operator that applies to the line onto its new text."""
    code, comment = split_comment(text.strip())
    if not code or '"' in code or DECLARATION.match(code) or ELABORATION.search(code):
        return {}
    if not STATEMENT.search(code):
        return {}
    operators = dict(OPERATORS)
    operators.update({name: EXTRA_OPERATORS[name] for name in extra})
    result = {}
    for name, operator in operators.items():
        new_code = operator(code)
        if new_code is not None and new_code != code:
            result[name] = f"{new_code} {comment}".rstrip() if comment else new_code
    return result


def line_kind(text):
    code, _ = split_comment(text)
    for identifier in re.findall(r"[A-Za-z_]\w*", code):
        words = {word.lower() for word in identifier.split("_")}
        words |= {word.lower() for word in re.findall(r"[A-Z][a-z]+", identifier)}
        if words & CONTROL_WORDS:
            return "control"
    return "data"


# ---------------------------------------------------------------------------
# Draw


def random_source(seed, label, folder):
    """Write a reproducible byte stream for shuf --random-source."""
    path = Path(folder) / f"random-{hashlib.sha256(f'{seed}:{label}'.encode()).hexdigest()[:16]}"
    blocks = [
        hashlib.sha256(f"{seed}:{label}:{index}".encode()).digest() for index in range(2048)
    ]
    path.write_bytes(b"".join(blocks))
    return path


def shuf(items, count, source):
    """Pick count items with shuf and a fixed random source."""
    if count <= 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split("\n")[: min(count, len(items))]


def line_range(text):
    """Parse FIRST-LAST into a range of line numbers."""
    match = re.fullmatch(r"(\d+)-(\d+)", text or "")
    if not match or int(match.group(1)) > int(match.group(2)):
        sys.exit(f"mutants: --lines needs FIRST-LAST, got '{text}'")
    return range(int(match.group(1)), int(match.group(2)) + 1)


def command_draw(args):
    header, rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    lines = line_range(args.lines) if args.lines else None
    pools = {"control": [], "data": []}
    candidates = {}
    for name in args.files:
        path = ROOT / name
        if not path.is_file():
            sys.exit(f"mutants: {name} not found")
        relative = path.resolve().relative_to(ROOT).as_posix()
        for number, text in enumerate(path.read_text(encoding="utf-8").split("\n"), start=1):
            if (relative, number) in taken or (lines is not None and number not in lines):
                continue
            options = mutations(text, args.extra_operators)
            if not options:
                continue
            key = f"{relative}:{number}"
            candidates[key] = (relative, number, text.strip(), options)
            pools[line_kind(text)].append(key)
    log(f"draw: {len(pools['control'])} control and {len(pools['data'])} data candidate lines")

    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    numbers = [int(row["id"].rsplit("-", 1)[1]) for row in rows if row["unit"] == args.unit]
    next_number = max(numbers, default=0) + 1
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        for kind in ("control", "data"):
            picked = shuf(pools[kind], wanted[kind], random_source(args.seed, f"{args.unit}:{kind}", folder))
            if len(picked) < wanted[kind]:
                log(f"draw: only {len(picked)} {kind} lines for {wanted[kind]} wanted")
            for key in picked:
                relative, number, old, options = candidates[key]
                source = random_source(args.seed, key, folder)
                operator = shuf(sorted(options), 1, source)[0]
                new_rows.append({
                    "id": f"{args.unit}-{next_number:03d}",
                    "unit": args.unit,
                    "kind": kind,
                    "file": relative,
                    "line": number,
                    "old": old,
                    "new": options[operator],
                    "test": args.test,
                    "waiver": "",
                })
                log(f"draw: {args.unit}-{next_number:03d} {kind} {relative}:{number} {operator}")
                next_number += 1
    if args.dry_run:
        for row in new_rows:
            log("\t".join(str(row[column]) for column in COLUMNS))
    else:
        append_rows(new_rows, args.table)
        log(f"draw: added {len(new_rows)} rows to {args.table}")
    return 0


# ---------------------------------------------------------------------------
# Check


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=COPY_IGNORE, symlinks=True)


def builds(root):
    """Compile the whole design and its checkers with Verilator."""
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "--assert"]
    for name in BUILD_LISTS:
        command += ["-f", name]
    result = subprocess.run(command, cwd=root, capture_output=True, text=True)
    return result.returncode == 0, result.stderr


def command_check(args):
    _, rows = read_table(args.table)
    problems = 0
    for row in rows:
        state = line_state(row)
        if state != "ok":
            log(f"check: {row['id']} {row['file']}:{row['line']} {state}")
            problems += 1
    waivers = sum(1 for row in rows if row["waiver"])
    if waivers > MAX_WAIVERS:
        log(f"check: {waivers} waived rows, at most {MAX_WAIVERS} are allowed")
        problems += 1
    if args.build:
        folder = Path(args.work) / "check"
        for row in rows:
            if line_state(row) != "ok":
                continue
            copy_tree(folder)
            apply_row(row, folder)
            built, errors = builds(folder)
            if not built:
                first_error = next((line for line in errors.split("\n") if "%Error" in line), "")
                log(f"check: {row['id']} does not build: {first_error}")
                problems += 1
    log(f"check: {len(rows)} rows, {problems} problems")
    return 1 if problems else 0


# ---------------------------------------------------------------------------
# Run


def child_environment(work):
    # Drop the settings of a calling make, make ci-checks runs the rows beside coverage builds
    environment = {
        key: value
        for key, value in os.environ.items()
        if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "RTL_COVERAGE")
    }

    # Build with one thread, the rows already run one per core
    environment.setdefault("BUILD_THREADS", "1")

    # Share compiled objects between mutants, most of the C++ is unchanged
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", str(Path(work) / "ccache"))
    return environment


def read_results(folder):
    """Count the test cases and the failed ones in the JUnit files under folder."""
    total = 0
    failed = 0
    for path in sorted(folder.rglob("*.xml")):
        root = ElementTree.parse(path).getroot()
        if root.tag not in ("testsuites", "testsuite"):
            continue
        for case in root.iter("testcase"):
            total += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
    return total, failed


def run_test(root, test, timeout, work):
    """Run a row's test in the tree at root and classify the outcome."""
    build_dir = root / "build" / "tb"
    log_file = root / "build" / "test.log"
    build_dir.mkdir(parents=True, exist_ok=True)
    command = ["make", "--no-print-directory"] + shlex.split(test) + [f"BUILD_DIR={build_dir}"]
    start = time.monotonic()
    with open(log_file, "w", encoding="utf-8") as handle:
        # Start a session so that a time-out stops the simulator too
        process = subprocess.Popen(
            command,
            cwd=root,
            env=child_environment(work),
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no result after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    try:
        total, failed = read_results(build_dir)
    except ElementTree.ParseError as error:
        return "error", f"unreadable results: {error}", seconds
    if failed:
        return "failed", f"{failed} of {total} test cases failed", seconds
    if total and returncode == 0:
        return "passed", f"{total} test cases passed", seconds
    if total:
        return "error", f"make returned {returncode} with {total} passing test cases", seconds
    if any(build_dir.rglob("Vtop")):
        return "error", f"make returned {returncode} and the simulation wrote no results", seconds
    return "no-build", f"make returned {returncode} before a simulator was built", seconds


# Sources whose change makes an earlier make test result stale
SOURCE_PATHS = ["rtl", "dv", "include", "scripts", "syn/models", "Makefile"]


def newest_source_time(root=ROOT):
    newest = 0.0
    for name in SOURCE_PATHS:
        path = root / name
        if path.is_file():
            newest = max(newest, path.stat().st_mtime)
            continue
        for folder, subfolders, files in os.walk(path):
            subfolders[:] = [sub for sub in subfolders if sub not in ("build", "__pycache__", "sim_build")]
            for file in files:
                newest = max(newest, (Path(folder) / file).stat().st_mtime)
    return newest


def test_job(test):
    """Name the make test job that runs this row's test, and the group line its log must hold.

    A unit job runs every group of its testbench, so a named group counts
    only when the job's log shows that group started.
    """
    words = shlex.split(test)
    if len(words) != 3 or words[0] != "-C" or not words[1].startswith("dv/tb/"):
        return None, None
    bench = words[1][len("dv/tb/"):]
    group = words[2]
    if bench in ("top", "fft"):
        return f"{bench}-{group}", None
    if group == "all":
        return bench, None
    return bench, f"=== {bench} group {group}"


def job_seconds(test, folders):
    """Return the seconds make test spent on this row's test, 0 when unknown."""
    job, _ = test_job(test)
    for folder in folders:
        status_file = Path(folder) / f"{job}.status"
        if job and status_file.is_file():
            fields = status_file.read_text(encoding="utf-8").split()
            if len(fields) == 2 and fields[1].isdigit():
                return int(fields[1])
    return 0


def passed_in_make_test(test, folders):
    """Tell whether make test passed this row's test on the present sources, in any of the folders."""
    return any(passed_in_folder(test, folder) for folder in folders)


def passed_in_folder(test, results):
    job, group_line = test_job(test)
    if job is None:
        return False
    status_file = results / f"{job}.status"
    log_file = results / f"{job}.log"
    if not status_file.is_file() or not log_file.is_file():
        return False
    if status_file.read_text(encoding="utf-8").split()[:1] != ["0"]:
        return False
    text = log_file.read_text(encoding="utf-8", errors="replace")
    if not re.search(r"TESTS=\d+ PASS=\d+ FAIL=0\b", text) or re.search(r"FAIL=[1-9]", text):
        return False
    if group_line is not None and group_line not in text:
        return False
    return status_file.stat().st_mtime > newest_source_time()


@contextmanager
def copy_folder(work, name=None):
    """Lend a folder for one copy of the tree, a free slot unless a name is given.

    Every copy in a slot has the same paths. The paths end up in the
    simulator's C++ (assertion messages), so ccache can then serve the
    unchanged files of one row to the next.
    """
    if name is not None:
        yield Path(work) / name
        return
    slots = Path(work) / "slots"
    slots.mkdir(parents=True, exist_ok=True)
    index = 0
    while True:
        lock = open(slots / f"{index}.lock", "w")
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            lock.close()
            index += 1
            continue
        try:
            yield slots / str(index)
        finally:
            lock.close()
        return


def keep_log(folder, work, name):
    """Copy the test log of a copy to the work folder."""
    source = folder / "build" / "test.log"
    if source.is_file():
        logs = Path(work) / "logs"
        logs.mkdir(parents=True, exist_ok=True)
        shutil.copyfile(source, logs / f"{name}.log")


def select_rows(rows, units, ids=""):
    selected = [row for row in rows if row["unit"] in units]
    if ids:
        selected = [row for row in selected if row["id"] in ids.split()]
    return selected


def result_path(work, row):
    return Path(work) / "results" / f"{row['id']}.tsv"


def command_run(args):
    _, rows = read_table(args.table)
    units = set(args.units.split())
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    waivers = sum(1 for row in rows if row["waiver"])
    if waivers > MAX_WAIVERS:
        log(f"mutants: {waivers} waived rows, at most {MAX_WAIVERS} are allowed")
        return 1
    selected = select_rows(rows, units, args.ids)
    if not args.ids:
        for row in rows:
            if row["unit"] not in units:
                log(f"mutants: {row['id']} skipped, unit {row['unit']} is not enabled")
    if not selected:
        log(f"mutants: no rows for units {sorted(units)}, nothing was tested")
        return 1
    stale = [row for row in selected if line_state(row) != "ok"]
    for row in stale:
        log(f"mutants: {row['id']} {row['file']}:{row['line']} {line_state(row)}")
    if stale:
        log("mutants: the table no longer matches the RTL")
        return 1

    log(f"mutants: {len(selected)} rows, {args.jobs} jobs, compiler cache "
        + ("ccache" if shutil.which("ccache") else "not found"))
    for row in selected:
        result_path(work, row).unlink(missing_ok=True)

    # Start the rows of the longest tests first, top-level rows rebuild the whole block
    results = [Path(folder) for folder in args.passed_tests]
    selected.sort(key=lambda row: (not row["test"].startswith("-C dv/tb/top "), -job_seconds(row["test"], results)))

    # Run every test on an unchanged copy first, a failing test kills nothing
    tests = sorted({row["test"] for row in selected})

    def run_baseline(index, test):
        if passed_in_make_test(test, results):
            log(f"mutants: baseline {index} passed in make test on these sources: make {test}")
            return "passed"
        with copy_folder(work) as folder:
            copy_tree(folder)
            log(f"mutants: baseline {index} started: make {test}")
            outcome, detail, seconds = run_test(folder, test, args.timeout, work)
            keep_log(folder, work, f"baseline-{hashlib.sha256(test.encode()).hexdigest()[:8]}")
        log(f"mutants: baseline {index} {outcome} in {seconds:.0f} s ({detail})")
        return outcome

    def run_row(row, baseline):
        # Wait only for the baseline of this row's test, the others may still run
        if baseline.result() != "passed":
            status, detail = "error", f"baseline failed for make {row['test']}"
            log(f"mutants: {row['id']} {status} ({detail})")
        else:
            with copy_folder(work, row["id"] if args.keep else None) as folder:
                copy_tree(folder)
                apply_row(row, folder)
                log(f"mutants: {row['id']} started: {row['file']}:{row['line']}")
                outcome, detail, seconds = run_test(folder, row["test"], args.timeout, work)
                keep_log(folder, work, row["id"])
            status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
            if status == "survived" and row["waiver"]:
                status = "waived"
            log(f"mutants: {row['id']} {status} in {seconds:.0f} s ({detail})")
        path = result_path(work, row)
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(f"{row['id']}\t{status}\t{detail}\n", encoding="utf-8")

    # Queue the baselines ahead of the rows, so a row never waits on a baseline that has not started
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {test: pool.submit(run_baseline, index, test) for index, test in enumerate(tests)}
        finished = [pool.submit(run_row, row, baselines[row["test"]]) for row in selected]
        for future in finished:
            future.result()
    for test, baseline in baselines.items():
        if baseline.result() != "passed":
            log(f"mutants: baseline failed for make {test}")

    return summarize(selected, work, keep_table=not args.ids)


def summarize(selected, work, keep_table=True):
    """Print the outcome of every selected row, failing on a missing one."""
    outcomes = []
    for row in selected:
        path = result_path(work, row)
        status, detail = "missing", "no result"
        if path.is_file():
            fields = path.read_text(encoding="utf-8").rstrip("\n").split("\t")
            if len(fields) == 3 and fields[0] == row["id"]:
                status, detail = fields[1], fields[2]
        outcomes.append((row, status, detail))

    counts = {}
    for row, status, detail in outcomes:
        counts[status] = counts.get(status, 0) + 1

    # Keep the table of a whole run, rows run one by one side by side would overwrite it
    if keep_table:
        with open(Path(work) / "results.tsv", "w", encoding="utf-8") as handle:
            handle.write("id\tunit\tkind\tstatus\tdetail\n")
            for row, status, detail in outcomes:
                handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{status}\t{detail}\n")
    log("mutants: summary")
    for row, status, detail in outcomes:
        waiver = f" (waived: {row['waiver']})" if status == "waived" else ""
        log(f"  {row['id']:<14} {row['kind']:<8} {status:<9} {detail}{waiver}")
    killed = counts.get("killed", 0)
    log(
        f"mutants: {len(outcomes)} rows: "
        + ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    )
    bad = len(outcomes) - killed - counts.get("waived", 0)
    if bad:
        log(f"mutants: {bad} rows neither killed nor waived")
        return 1
    return 0


def command_summary(args):
    _, rows = read_table(args.table)
    selected = select_rows(rows, set(args.units.split()))
    if not selected:
        log(f"mutants: no rows for units {args.units}, nothing was tested")
        return 1
    return summarize(selected, Path(args.work))


def command_list(args):
    """Print each enabled row with the make test job that stands as its baseline."""
    _, rows = read_table(args.table)
    for row in select_rows(rows, set(args.units.split())):
        job, _ = test_job(row["test"])
        print(f"{row['id']}:{job or '-'}")
    return 0


# ---------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="add rows drawn at random from RTL lines")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--files", nargs="+", required=True)
    draw.add_argument("--test", required=True, help="make arguments, e.g. '-C dv/tb/fft GROUP TB_TESTS=NAME'")
    draw.add_argument("--seed", type=int, default=1)
    draw.add_argument("--lines", help="draw only from lines FIRST-LAST of the files, e.g. one block")
    draw.add_argument("--extra-operators", nargs="+", default=[], choices=sorted(EXTRA_OPERATORS),
                      help="operators added to the fixed list for this draw")
    draw.add_argument("--dry-run", action="store_true")

    check = commands.add_parser("check", help="report rows whose line is gone or that do not build")
    check.add_argument("--build", action="store_true")
    check.add_argument("--work", default=str(ROOT / "build" / "mutants"))

    run = commands.add_parser("run", help="apply every enabled row to a copy and run its test")
    run.add_argument("--units", default="fft reorder")
    run.add_argument("--ids", default="")
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--timeout", type=int, default=900)
    run.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    run.add_argument("--keep", action="store_true", help="keep every mutant's copy and build in a folder of its own")
    run.add_argument("--passed-tests", nargs="*", default=[],
                     help="make test results folders; a test that passed in one of them on the present sources is not "
                     "run again as a baseline")

    summary = commands.add_parser("summary", help="report the kept outcome of every enabled row")
    summary.add_argument("--units", default="fft reorder")
    summary.add_argument("--work", default=str(ROOT / "build" / "mutants"))

    listing = commands.add_parser("list", help="print every enabled row with its make test job")
    listing.add_argument("--units", default="fft reorder")

    args = parser.parse_args()
    handlers = {"draw": command_draw, "check": command_check, "run": command_run,
                "summary": command_summary, "list": command_list}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
