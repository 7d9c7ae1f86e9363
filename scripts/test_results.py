#!/usr/bin/env python3
"""Check cocotb results files against the tests a job must run."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_results(paths):
    """Return {test name: verdict} from cocotb JUnit files."""
    verdicts = {}
    for path in paths:
        try:
            root = ElementTree.parse(path).getroot()
        except (OSError, ElementTree.ParseError) as error:
            print(f"results: cannot read {path}: {error}")
            continue
        for case in root.iter("testcase"):
            name = case.get("name", "")
            if case.find("failure") is not None or case.find("error") is not None:
                verdict = "FAIL"
            elif case.find("skipped") is not None:
                verdict = "SKIPPED"
            else:
                verdict = "PASS"
            if name in verdicts:
                verdict = "FAIL (ran twice)"
            verdicts[name] = verdict
    return verdicts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--job", required=True)
    parser.add_argument("--tests", required=True, help="names of the tests the job must run, space-separated")
    parser.add_argument("--status", type=Path, required=True, help="file with the make exit status and seconds")
    parser.add_argument("results", nargs="*", type=Path)
    args = parser.parse_args()

    wanted = args.tests.split()
    verdicts = read_results([path for path in args.results if path.exists()])
    missing_files = [path for path in args.results if not path.exists()]
    try:
        status, seconds = args.status.read_text().split()
    except (OSError, ValueError):
        status, seconds = "missing", "0"

    failed = 0
    passed = 0
    for name in wanted:
        verdict = verdicts.pop(name, "NOT RUN")
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
        print(f"  {verdict:<8} {args.job:<16} {name}")

    # A test outside the list means the filter let it through
    for name, verdict in sorted(verdicts.items()):
        failed += 1
        print(f"  EXTRA    {args.job:<16} {name} ({verdict})")
    for path in missing_files:
        failed += 1
        print(f"  MISSING  {args.job:<16} {path}")
    if status != "0":
        failed += 1
        print(f"  FAIL     {args.job:<16} make exited with status {status}")
    print(f"results: {args.job}: {passed} of {len(wanted)} tests passed "
          f"in {seconds} s" + ("" if not failed else f", {failed} problems"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
