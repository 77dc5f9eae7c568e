#!/usr/bin/env python3
"""Check cocotb results."""

import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

PASSED = 0
FAILED = 1
NO_RESULTS = 2
TIMED_OUT = 3

# Exit status of timeout(1) when the limit is reached
TIMEOUT_STATUS = 124

# Failing test cases stand in the section "Failing tests" of the known-issues
# list, each as ``module.case`` followed by its reason
KNOWN_ISSUES = Path(__file__).resolve().parent.parent / "doc" / "known_issues.rst"


def read_known_failures():
    """Return the test cases that the known-issues list names as failing."""
    if not KNOWN_ISSUES.is_file():
        return set()
    text = KNOWN_ISSUES.read_text()
    match = re.search(r"^Failing tests\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text, re.M | re.S)
    if not match:
        return set()
    return set(re.findall(r"``(test_\w+\.\w+)``", match.group(1)))


KNOWN_FAILURES = read_known_failures()


def read_run(run_dir):
    """Return (verdict, passed, failed, known, notes) for one run folder.

    known lists the cases that failed and stand in the known-issues list.
    """
    run_dir = Path(run_dir)
    status_file = run_dir / "status"
    results_file = run_dir / "results.xml"
    if not status_file.is_file():
        return NO_RESULTS, 0, 1, [], ["never ran"]
    status = int(status_file.read_text().strip() or -1)
    if status == TIMEOUT_STATUS:
        return TIMED_OUT, 0, 1, [], ["timed out"]
    if not results_file.is_file() or results_file.stat().st_size == 0:
        return NO_RESULTS, 0, 1, [], [f"no results, simulator exit {status}"]
    try:
        cases = ET.parse(results_file).getroot().iter("testcase")
    except ET.ParseError as error:
        return NO_RESULTS, 0, 1, [], [f"unreadable results: {error}"]

    # Count cases, treating skipped ones as failures and failures of the
    # known-issues list apart
    passed = 0
    known = []
    notes = []
    for case in cases:
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = [child.tag for child in case if child.tag in ("failure", "error", "skipped")]
        if bad and bad[0] != "skipped" and name in KNOWN_FAILURES:
            known.append(f"{name}: {bad[0]}")
        elif bad:
            notes.append(f"{name}: {bad[0]}")
        else:
            passed += 1
    failed = len(notes)
    if passed + failed + len(known) == 0:
        return NO_RESULTS, 0, 1, [], ["results hold no test case"]

    # Count a nonzero exit as one more failure, because the simulator exits
    # nonzero when an assertion of the design fails, and that cannot be told
    # apart from a known failing case
    if status != 0:
        notes.append(f"simulator exit {status}, see sim.log")
        failed += 1
    return (FAILED if failed else PASSED), passed, failed, known, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="*", help="run folders holding status and results.xml")
    parser.add_argument("--summary", action="store_true", help="print the totals of all runs last")
    args = parser.parse_args()

    verdict = PASSED
    total_passed = 0
    total_failed = 0
    total_known = 0
    for run in args.runs:
        run_verdict, passed, failed, known, notes = read_run(run)
        verdict = max(verdict, run_verdict)
        total_passed += passed
        total_failed += failed
        total_known += len(known)

        # Call a run with only known failing cases besides passed ones a known failure
        if run_verdict != PASSED:
            state = "FAIL"
        elif known:
            state = "KNOWN FAIL"
        else:
            state = "PASS"
        line = f"{state} {run}: {passed} passed, {failed} failed"
        if known:
            line += f", {len(known)} known failing"
        print(line)
        for note in notes:
            print(f"    {note}")
        for case in known:
            print(f"    {case}, a known issue")

    if not args.runs:
        print("no runs given")
        verdict = NO_RESULTS
    elif args.summary and total_passed + total_failed == 0:
        verdict = NO_RESULTS
    if args.summary:
        if total_known:
            print(f"{total_known} known failing test cases, listed in doc/known_issues.rst")
        print(f"{total_passed} passed, {total_failed} failed")
    return verdict


if __name__ == "__main__":
    sys.exit(main())
