#!/usr/bin/env python3
"""Report line, branch and cover point coverage from merged Verilator data."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Point kinds that are one arm of an if, a case or a conditional operator
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

# Cover points of the test plan carry this prefix
COVER_PREFIX = "cp_"

# A region exclusion runs from its matching line to the `endif that closes it
EXCLUDE_KINDS = {"line", "branch", "both", "region"}


def read_points(data_file):
    """Return the points of a Verilator coverage file as dictionaries."""
    points = []
    for text in Path(data_file).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        fields["count"] = int(count)
        points.append(fields)
    return points


def expand_lines(point):
    """Return the source lines that a point stands for."""
    spans = point.get("S") or point["l"]
    lines = set()
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_file_list(file_list):
    """Return the RTL files of a .f list, relative to the repository."""
    files = []
    for entry in Path(file_list).read_text().split():
        if not entry.startswith("-") and entry.endswith(".sv"):
            files.append(entry)
    return files


def read_exclusions(path):
    """Return the exclusions as (file glob, regex, kind, reason, source line)."""
    exclusions = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 4 or not all(fields):
            raise SystemExit(f"{path}:{number}: expected 'file | pattern | kind | reason'")
        glob, pattern, kind, reason = fields
        if kind not in EXCLUDE_KINDS:
            raise SystemExit(f"{path}:{number}: kind must be one of {sorted(EXCLUDE_KINDS)}")
        exclusions.append((glob, re.compile(pattern), kind, reason, number))
    return exclusions


def read_plan_cover_points(plan):
    """Return the cover point names listed in the test plan's section."""
    text = Path(plan).read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text, re.M | re.S)
    if not match:
        return []
    return sorted(set(re.findall(r"``(" + COVER_PREFIX + r"\w+)``", match.group(1))))


def region_lines(lines, pattern):
    """Return the line numbers from each match of pattern to its closing `endif."""
    inside = set()
    depth = 0
    for number, text in enumerate(lines, 1):
        if depth:
            inside.add(number)
            if re.match(r"\s*`(ifdef|ifndef)\b", text):
                depth += 1
            elif re.match(r"\s*`endif\b", text):
                depth -= 1
        elif pattern.search(text):
            inside.add(number)
            depth = 1
    return inside


def read_known_misses(path):
    """Return the cover points that the known-issues list gives as missed."""
    text = Path(path).read_text()
    match = re.search(r"^Missed cover points\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text,
                      re.M | re.S)
    if not match:
        return set()
    return set(re.findall(r"^\* ``(\w+)``", match.group(1), re.M))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data of verilator_coverage --write")
    parser.add_argument("--files", default=str(ROOT / "rtl" / "cfl.f"),
                        help="file list of the RTL that is measured")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "cover" / "exclusions.txt"))
    parser.add_argument("--plan", default=str(ROOT / "doc" / "test_plan.rst"),
                        help="test plan holding the cover point list")
    parser.add_argument("--minimum", type=float, default=90.0,
                        help="lowest line and branch coverage in percent")
    parser.add_argument("--known", default=str(ROOT / "doc" / "known_issues.rst"),
                        help="known-issues list holding the cover points known to be missed")
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    failures = []
    print(f"== reading {args.data}")
    points = read_points(args.data)
    rtl_files = read_file_list(args.files)
    exclusions = read_exclusions(args.exclusions)
    planned = read_plan_cover_points(args.plan)
    sources = {name: (ROOT / name).read_text().splitlines() for name in rtl_files}

    # Merge points over module variants and instances by place and kind
    merged = defaultdict(int)
    spans = {}
    covers = defaultdict(int)
    kinds = set()
    for point in points:
        if point.get("t") == "user":
            covers[point.get("o", "")] += point["count"]
            continue
        name = point.get("f", "")
        if name not in sources:
            continue
        key = (name, int(point["l"]), point.get("n", ""), point.get("o", ""))
        merged[key] += point["count"]
        spans[key] = expand_lines(point)
        kinds.add(point.get("o", ""))
    print(f"{len(points)} points read, {len(merged)} in {len(rtl_files)} RTL files, "
          f"kinds: {', '.join(sorted(kinds))}")

    seen_files = {key[0] for key in merged}

    # Apply the exclusions to the points whose first line matches or lies in
    # an excluded region
    regions = {}
    for name in rtl_files:
        for glob, pattern, kind, _, number in exclusions:
            if kind == "region" and fnmatch.fnmatch(Path(name).name, glob):
                regions[(name, number)] = region_lines(sources[name], pattern)
    used = defaultdict(int)
    excluded_hit = []
    line_hits = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(list)
    for key, count in merged.items():
        name, line, _, kind = key
        text = sources[name][line - 1] if line <= len(sources[name]) else ""
        skip_line = skip_branch = False
        for glob, pattern, exclude_kind, _, number in exclusions:
            if exclude_kind == "region":
                matched = line in regions.get((name, number), ())
            else:
                matched = fnmatch.fnmatch(Path(name).name, glob) and pattern.search(text)
            if matched:
                used[number] += 1
                skip_line |= exclude_kind in ("line", "both", "region")
                skip_branch |= exclude_kind in ("branch", "both", "region")
                if count and exclude_kind != "region":
                    excluded_hit.append(f"{name}:{line} ({kind}) excluded by line {number} "
                                        f"but hit {count} times")
        if not skip_line:
            for span_line in spans[key]:
                line_hits[name][span_line] = max(line_hits[name][span_line], count)
        if kind in BRANCH_KINDS and not skip_branch:
            branches[name].append((line, kind, count))

    # Report each file and the totals
    print(f"{'file':32} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    missed = []
    for name in rtl_files:
        lines = line_hits.get(name, {})
        arms = branches.get(name, [])
        if not lines and not arms:
            continue
        lines_hit = sum(1 for count in lines.values() if count)
        arms_hit = sum(1 for arm in arms if arm[2])
        total = [total[0] + lines_hit, total[1] + len(lines), total[2] + arms_hit,
                 total[3] + len(arms)]
        print(f"{Path(name).name:32} {lines_hit:5}/{len(lines):5} {percent(lines_hit, len(lines)):4.0f}%"
              f" {arms_hit:5}/{len(arms):5} {percent(arms_hit, len(arms)):4.0f}%")
        for line in sorted(lines):
            if not lines[line]:
                missed.append(f"{name}:{line}: line: {sources[name][line - 1].strip()}")
        for line, kind, count in sorted(arms):
            if not count:
                missed.append(f"{name}:{line}: {kind}: {sources[name][line - 1].strip()}")
    # Fail on a file with processes but no points, because no run elaborated
    # it and its size is unknown. Files of wiring alone have no points.
    for name in rtl_files:
        if name not in seen_files and any(
                re.match(r"\s*always", text) for text in sources[name]):
            print(f"{Path(name).name:32} no points in the data")
            failures.append(f"{name} has no coverage points, no run elaborated it")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':32} {total[0]:5}/{total[1]:5} {line_percent:4.1f}%"
          f" {total[2]:5}/{total[3]:5} {branch_percent:4.1f}%")
    if total[1] == 0 or total[3] == 0:
        failures.append("no line or branch points of the RTL in the data")
    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum:.0f}%")
    if args.uncovered:
        Path(args.uncovered).write_text("\n".join(missed) + "\n")
        print(f"{len(missed)} uncovered lines and branches listed in {args.uncovered}")

    # Note exclusions that match nothing and excluded code that ran
    for glob, pattern, _, _, number in exclusions:
        if not used[number]:
            print(f"note: exclusion on line {number} ({glob}, {pattern.pattern}) matches no point")
    for note in excluded_hit:
        print(f"note: {note}")

    # Report the cover points of the test plan
    print(f"== cover points ({len(planned)} in the test plan)")
    if not planned:
        failures.append("the test plan lists no cover points")
    known = read_known_misses(args.known)
    for name in planned:
        if name not in covers:
            print(f"MISSING {name}: not in the coverage data")
            failures.append(f"cover point {name} not in the data")
        elif covers[name] == 0 and name in known:
            print(f"MISSED  {name} (listed in the known issues)")
        elif covers[name] == 0:
            print(f"MISSED  {name}")
            failures.append(f"cover point {name} missed")
        elif name in known:
            print(f"HIT     {name}: {covers[name]}, listed as missed in the known issues, "
                  f"so take it off that list")
        else:
            print(f"HIT     {name}: {covers[name]}")
    for name in sorted(known - set(planned)):
        failures.append(f"known-issues list names cover point {name}, which the plan lacks")
    for name in sorted(covers):
        if name.startswith(COVER_PREFIX) and name not in planned:
            print(f"note: cover point {name} is not in the test plan")

    for failure in failures:
        print(f"FAIL: {failure}")
    print("coverage " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
