#!/usr/bin/env python3
"""Line, branch and cover property figures of the RTL."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
CHECKERS = RTL / "checkers"

# Cover properties of the test plan's corner cases carry this prefix and must be hit
REQUIRED_PREFIX = "c_"


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def run(command):
    print("coverage: " + " ".join(str(part) for part in command[:4]) + (" ..." if len(command) > 4 else ""))
    result = subprocess.run([str(part) for part in command], capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stdout + result.stderr)
        fail(f"{command[0]} exited with status {result.returncode}")
    return result.stdout


def find_data(tb_root):
    """Pair every results file of a test run with its coverage data file."""
    results = sorted(tb_root.rglob("results*.xml"))
    if not results:
        fail(f"no test results under {tb_root}, run make coverage first")
    data = []
    missing = []
    for result in results:
        name = result.name.replace("results", "coverage", 1).replace(".xml", ".dat")
        path = result.with_name(name)
        if path.is_file():
            data.append(path)
        else:
            missing.append(path)
    return data, missing


def parse_info(path):
    """Read the line counts per source file from an lcov file."""
    lines = defaultdict(dict)
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = Path(text[3:]).resolve()
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
        elif text in ("end_of_record", "TN:verilator_coverage") or text.startswith(("BRDA:", "BRF:", "BRH:", "LF:", "LH:")):
            pass
        else:
            fail(f"{path}:{number}: unparsed line '{text}'")
    return lines


POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    """Read the branch arms and cover properties of a merged data file.

    The lcov file repeats a branch on every line of its arm and once per
    instance, so arms are counted here, summed over the instances of a module.
    """
    branches = defaultdict(dict)
    covers = defaultdict(int)
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        source = Path(fields["f"]).resolve()
        count = int(match.group(2))
        if fields.get("t") == "branch":
            key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""), fields.get("S", ""))
            branches[source][key] = branches[source].get(key, 0) + count
        elif fields.get("t") == "user":
            covers[(source, int(fields["l"]))] += count
    return branches, covers


LABEL = re.compile(r"^\s*(\w+)\s*:\s*(cover\b.*)?$")


def cover_name(source, line):
    """Name a cover property by its label on the line above, as the checkers write it."""
    text = source.read_text().splitlines()
    for number in (line, line - 1):
        match = LABEL.match(text[number - 1]) if number >= 1 else None
        if match:
            return match.group(1)
    return "unnamed"


ANCHOR = re.compile(r"^(first|last|line):\s*(.*)$")


def parse_exclusions(path):
    """List the coverage_off lines of the exclusion file with their reason and the text they name.

    The reason is the comment above a group of exclusions. Each exclusion
    names the text of its first and last line, or of its only line, in
    comments of the form "first: TEXT", "last: TEXT" or "line: TEXT".
    """
    exclusions = []
    comment = []
    anchors = {}
    after_exclusion = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if text.startswith("//"):
            body = text[2:].strip()
            anchor = ANCHOR.match(body)
            if anchor:
                if anchor.group(1) in anchors:
                    fail(f"{path}:{number}: second '{anchor.group(1)}:' for one exclusion")
                anchors[anchor.group(1)] = anchor.group(2).strip()
                continue
            if anchors:
                fail(f"{path}:{number}: comment between an exclusion's text and its coverage_off line")
            if after_exclusion:
                comment = []
            comment.append(body)
            after_exclusion = False
        elif text.startswith("coverage_off"):
            match = re.match(r'coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?$', text)
            if not match:
                fail(f"{path}:{number}: a coverage_off line needs -file and -lines")
            reason = " ".join(comment).strip()
            if not reason:
                fail(f"{path}:{number}: exclusion without a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first:
                fail(f"{path}:{number}: line range {first}-{last} runs backwards")
            if first == last:
                if set(anchors) != {"line"}:
                    fail(f"{path}:{number}: a one-line exclusion needs a 'line:' comment with the text of its line")
                named = {first: anchors["line"]}
            else:
                if set(anchors) != {"first", "last"}:
                    fail(f"{path}:{number}: an exclusion of lines {first}-{last} needs 'first:' and 'last:' "
                         "comments with the text of those lines")
                named = {first: anchors["first"], last: anchors["last"]}
            exclusions.append((match.group(1), first, last, reason, named))
            anchors = {}
            after_exclusion = True
        elif not text:
            if anchors:
                fail(f"{path}:{number}: text named for no exclusion")
            comment = []
            after_exclusion = False
        elif text != "`verilator_config":
            fail(f"{path}:{number}: unexpected line '{text}'")
    if anchors:
        fail(f"{path}: text named for no exclusion at the end of the file")
    return exclusions


def exclusion_errors(exclusions):
    """Check that each exclusion's file exists once and still holds the named text at its lines."""
    sources = [path for path in RTL.rglob("*.sv")]
    errors = []
    for pattern, first, last, _, named in exclusions:
        matches = [path for path in sources if fnmatch.fnmatchcase(path.as_posix(), pattern)]
        if len(matches) != 1:
            errors.append(f"exclusion {pattern} matches {len(matches)} files of rtl/, not one")
            continue
        text = matches[0].read_text().splitlines()
        if last > len(text):
            errors.append(f"exclusion {pattern} lines {first}-{last}: the file has {len(text)} lines")
            continue
        for line, expected in sorted(named.items()):
            seen = text[line - 1].strip()
            if seen != expected:
                errors.append(f"exclusion {pattern} line {line} holds '{seen}', the exclusion names '{expected}'")
    return errors


def unit_of(source):
    return source.relative_to(RTL).parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True, help="coverage build folder")
    parser.add_argument("--threshold", type=float, required=True, help="least line and branch percentage")
    parser.add_argument("--exclusions", type=Path, required=True, help="Verilator configuration file of exclusions")
    parser.add_argument("--exclusions-only", action="store_true",
                        help="check only that every exclusion still names its text, without coverage data")
    args = parser.parse_args()

    out = args.dir.resolve()
    tb_root = out / "tb"
    exclusions = parse_exclusions(args.exclusions)
    stale = exclusion_errors(exclusions)
    if args.exclusions_only:
        for error in stale:
            print(f"coverage: FAIL {error}")
        if stale:
            sys.exit(1)
        print(f"coverage: {len(exclusions)} exclusions in {args.exclusions} name their text")
        return

    # Merge the data files and annotate the sources
    data, missing = find_data(tb_root)
    print(f"coverage: {len(data)} data files under {tb_root}")
    if not data:
        fail("no coverage data file was written")
    merged = out / "merged.dat"
    info = out / "merged.info"
    annotated = out / "annotated"
    run(["verilator_coverage", "--write", merged] + data)
    run(["verilator_coverage", "--write-info", info, merged])
    run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged])

    lines = parse_info(info)
    branches, points = parse_points(merged)

    # Count the RTL only, without checkers, testbenches and macro models
    sources = sorted(source for source in set(lines) | set(branches)
                     if source.is_relative_to(RTL) and not source.is_relative_to(CHECKERS))
    listed = {(RTL.parent / entry).resolve()
              for list_file in RTL.glob("*.f") if list_file.name != "mrs_checkers.f"
              for entry in list_file.read_text().split() if entry.endswith(".sv")}
    unseen = sorted(listed - set(sources))

    units = defaultdict(lambda: [0, 0, 0, 0])
    report = []
    for source in sources:
        line_hits = lines.get(source, {})
        branch_hits = branches.get(source, {})
        counts = units[unit_of(source)]
        counts[0] += sum(1 for count in line_hits.values() if count)
        counts[1] += len(line_hits)
        counts[2] += sum(1 for count in branch_hits.values() if count)
        counts[3] += len(branch_hits)
        cold_lines = sorted(line for line, count in line_hits.items() if not count)
        cold_branches = sorted(key for key, count in branch_hits.items() if not count)
        if cold_lines or cold_branches:
            text = source.read_text().splitlines()
            report.append(f"{source.relative_to(ROOT)}: {len(cold_lines)} lines, {len(cold_branches)} branches")
            for line in cold_lines:
                report.append(f"  line   {line:5d}  {text[line - 1].strip()}")
            for line, _, arm, _ in cold_branches:
                report.append(f"  branch {line:5d}  {arm:5s}  {text[line - 1].strip()}")
    (out / "uncovered.txt").write_text("\n".join(report) + "\n")

    # Print the figures per unit and in total
    total = [sum(counts[index] for counts in units.values()) for index in range(4)]
    print()
    print(f"  {'unit':16s} {'lines':>15s} {'':>7s} {'branches':>15s}")
    for unit in sorted(units):
        hit_lines, all_lines, hit_branches, all_branches = units[unit]
        print(f"  {unit:16s} {hit_lines:6d} / {all_lines:6d} {percent(hit_lines, all_lines):6.1f} %"
              f" {hit_branches:6d} / {all_branches:6d} {percent(hit_branches, all_branches):6.1f} %")
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"  {'total':16s} {total[0]:6d} / {total[1]:6d} {line_figure:6.1f} %"
          f" {total[2]:6d} / {total[3]:6d} {branch_figure:6.1f} %")
    print()
    print(f"coverage: uncovered lines and branches in {out / 'uncovered.txt'}")
    print(f"coverage: annotated sources in {annotated}")

    # Name the listed files without a single point, which hold no procedural code
    print(f"coverage: {len(unseen)} listed files have no line or branch point")
    for source in unseen:
        print(f"  {source.relative_to(ROOT)}")

    # List the exclusions
    print(f"coverage: {len(exclusions)} exclusions in {args.exclusions}")
    for pattern, first, last, reason, _ in exclusions:
        print(f"  {pattern} lines {first}-{last}: {reason}")

    # List the cover points of the checkers
    covers = sorted((key + (cover_name(*key),), count) for key, count in points.items()
                    if key[0].is_relative_to(CHECKERS))
    required = [(key, count) for key, count in covers if key[2].startswith(REQUIRED_PREFIX)]
    cold_covers = [(key, count) for key, count in required if not count]
    print(f"coverage: {len(covers)} cover properties, {sum(1 for _, count in covers if count)} hit, "
          f"{len(required)} of them named {REQUIRED_PREFIX}* and required")
    for (source, line, name), count in covers:
        state = "HIT " if count else ("MISS" if name.startswith(REQUIRED_PREFIX) else "miss")
        print(f"  {state} {count:9d}  {source.name}:{line}  {name}")

    # Check the figures
    errors = []
    for path in missing:
        errors.append(f"data file {path} is missing")
    errors.extend(stale)
    if not required:
        errors.append(f"no cover property named {REQUIRED_PREFIX}* found in the checkers")
    for (source, line, name), _ in cold_covers:
        errors.append(f"cover property {name} at {source.name}:{line} was never hit")
    if line_figure < args.threshold:
        errors.append(f"line coverage {line_figure:.1f} % is below {args.threshold:g} %")
    if branch_figure < args.threshold:
        errors.append(f"branch coverage {branch_figure:.1f} % is below {args.threshold:g} %")
    for error in errors:
        print(f"coverage: FAIL {error}")
    if errors:
        sys.exit(1)
    print(f"coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, every required cover property hit")


if __name__ == "__main__":
    main()
