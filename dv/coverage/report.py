#!/usr/bin/env python3
"""Coverage report of the RTL"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
EXCLUSIONS = HERE / "exclusions.txt"
TEST_PLAN = REPO / "doc" / "test_plan.rst"
TARGET = 90.0

# Cover points are named module.label in the test plan's cover table,
# each with the tests that hit it
COVER_NAME = re.compile(r"``(iol_\w+\.c_\w+)``")
TEST_NAME = re.compile(r"``((?:tests|fold)/\w+\.py::\w+)``")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=REPO / "build" / "coverage")
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--plan", type=Path, default=TEST_PLAN)
    parser.add_argument("roots", nargs="+", type=Path, help="folders searched for coverage.dat")
    return parser.parse_args()


def relative(path):
    try:
        return Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return Path(path).as_posix()


# Read the merged data


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        yield fields, int(match.group(2))


def span(text, line):
    """Source lines of a point, from its S field such as 41-43,46."""
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return frozenset(lines or {line})


def collect(path):
    """Points of RTL files, merged over instances and builds.

    A point is keyed by file, line, column, type and kind, so the instances
    of one module and its builds at other parameters share it. It is hit
    when any of them hit it. Each point also keeps the source lines that it
    stands for.
    """
    points = defaultdict(int)
    spans = {}
    for fields, count in read_points(path):
        name = relative(fields.get("f", ""))
        if not name.startswith("rtl/"):
            continue
        line = int(fields["l"])
        key = (name, line, int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[key] = max(points[key], count)
        spans[key] = spans.get(key, frozenset()) | span(fields.get("S", ""), line)
    return points, spans


# Exclusions


class Exclusion:
    def __init__(self, number, pattern, selector, reason):
        self.number = number
        self.pattern = pattern
        self.selector = selector
        self.reason = reason
        self.lines = defaultdict(set)

    def resolve(self):
        rtl = sorted((REPO / "rtl").glob("*.sv"))
        files = [path for path in rtl if fnmatch.fnmatch(relative(path), self.pattern)]
        for path in files:
            text = path.read_text().splitlines()
            name = relative(path)
            if self.selector == "*":
                self.lines[name].update(range(1, len(text) + 1))
                continue
            first, _, last = self.selector.partition(" .. ")
            index = 0
            while index < len(text):
                if first in text[index]:
                    end = index
                    if last:
                        end = next((j for j in range(index, len(text)) if last in text[j]), None)
                        if end is None:
                            raise SystemExit(
                                f"coverage: FAIL, exclusion {self.number}: "
                                f"no '{last}' after line {index + 1} of {name}"
                            )
                    self.lines[name].update(range(index + 1, end + 2))
                    index = end
                index += 1
        if not self.lines:
            raise SystemExit(
                f"coverage: FAIL, exclusion {self.number} matches no RTL line: "
                f"{self.pattern} | {self.selector}"
            )


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not parts[2]:
            raise SystemExit(f"coverage: FAIL, {relative(path)} line {number} needs 'file | lines | reason'")
        exclusion = Exclusion(number, *parts)
        exclusion.resolve()
        exclusions.append(exclusion)
    return exclusions


# Report


def ranges(lines):
    """Sorted line numbers as runs such as 41-43."""
    runs = []
    for line in lines:
        if runs and line == runs[-1][1] + 1:
            runs[-1][1] = line
        else:
            runs.append([line, line])
    return [f"{first}-{last}" if last > first else f"{first}" for first, last in runs]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_points(points):
    """Hit count of each cover property, keyed module.label."""
    counts = {}
    for (name, _, _, kind, label), count in points.items():
        if kind == "user":
            key = f"{Path(name).stem}.{label}"
            counts[key] = counts.get(key, 0) + count
    return counts


def planned_covers(path):
    """Rows of the cover table: each cover point with the tests named for it."""
    if not path.is_file():
        raise SystemExit(f"coverage: FAIL, no test plan at {relative(path)}")
    plan = {}
    for row in re.split(r"^\s*\* - ", path.read_text(), flags=re.MULTILINE):
        match = COVER_NAME.match(row)
        if match:
            plan[match.group(1)] = set(TEST_NAME.findall(row))
    return plan


def run_test(path):
    """The test of a run folder, named as in the test plan."""
    if "fold" in path.parts:
        return f"fold/test_fold.py::{path.parent.name}"
    module, _, test = path.parent.name.partition(".")
    return f"tests/{module}.py::{test}"


def cover_tests(inputs):
    """The tests that hit each cover point, over every run and build."""
    tests = defaultdict(set)
    for path in inputs:
        for fields, count in read_points(path):
            if fields.get("t") == "user" and count and relative(fields.get("f", "")).startswith("rtl/"):
                tests[f"{Path(fields['f']).stem}.{fields.get('o', '')}"].add(run_test(path))
    return tests


def main():
    args = parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    # Merge the runs with verilator_coverage
    inputs = sorted({path for root in args.roots if root.is_dir() for path in root.rglob("coverage.dat")})
    if not inputs:
        searched = ", ".join(relative(root) for root in args.roots)
        raise SystemExit(f"coverage: FAIL, no coverage.dat under {searched}")
    merged = args.out / "merged.dat"
    print(f"coverage: merging {len(inputs)} runs into {relative(merged)}", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, inputs)], check=True)
    annotated = args.out / "annotated"
    summary = subprocess.run(
        ["verilator_coverage", "--annotate", str(annotated), str(merged)],
        check=True,
        capture_output=True,
        text=True,
    ).stdout
    print("coverage: verilator_coverage summary before exclusions")
    for line in summary.splitlines():
        if re.match(r"\s+(line|branch)\s+:", line):
            print(line)

    points, spans = collect(merged)
    exclusions = read_exclusions(EXCLUSIONS)
    excluded = defaultdict(set)
    for exclusion in exclusions:
        for name, lines in exclusion.lines.items():
            excluded[name] |= lines

    # A source line is covered when every line and branch point that spans it was hit
    line_hits = defaultdict(dict)
    for key, count in points.items():
        name, _, _, kind, _ = key
        if kind in ("line", "branch"):
            for line in spans[key]:
                line_hits[name][line] = line_hits[name].get(line, True) and count > 0

    # Count lines and branch points per file
    table = defaultdict(lambda: {"line": [0, 0, 0], "branch": [0, 0, 0]})
    holes = defaultdict(list)
    for name, lines in line_hits.items():
        entry = table[name]["line"]
        missed = []
        for line, hit in sorted(lines.items()):
            if line in excluded[name]:
                entry[2] += 1
            else:
                entry[1] += 1
                entry[0] += hit
                if not hit:
                    missed.append(line)
        holes[name] += [f"{text} line" for text in ranges(missed)]
    for (name, line, column, kind, label), count in sorted(points.items()):
        if kind != "branch":
            continue
        entry = table[name]["branch"]
        if line in excluded[name]:
            entry[2] += 1
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            holes[name].append(f"{line}:{column} branch {label}")
    for path in sorted((REPO / "rtl").glob("*.sv")):
        table[relative(path)]

    # Per-file table and total
    def cell(hit, total, dropped):
        return f"{hit:5d}/{total:<5d} {percent(hit, total):6.1f}% {dropped:6d}"

    header = f"{'file':28s} {'lines':>11s} {'':7s} {'excl':>6s}   {'branches':>11s} {'':7s} {'excl':>6s}"
    report = [header, "-" * len(header)]
    totals = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    for name in sorted(table):
        for kind in ("line", "branch"):
            for index, value in enumerate(table[name][kind]):
                totals[kind][index] += value
        report.append(f"{name:28s} {cell(*table[name]['line'])}   {cell(*table[name]['branch'])}")
    report += ["-" * len(header), f"{'total':28s} {cell(*totals['line'])}   {cell(*totals['branch'])}", ""]
    line_total = percent(*totals["line"][:2])
    branch_total = percent(*totals["branch"][:2])

    # Uncovered lines and branches, to close with a test or to exclude
    report.append("Uncovered lines and branches (file, line or line:column, kind)")
    for name in sorted(holes):
        for hole in holes[name]:
            report.append(f"  {name} {hole}")
    report.append("")

    # Exclusions with their reasons
    report.append("Exclusions (entry, lines excluded, reason)")
    for exclusion in exclusions:
        count = sum(len(lines) for lines in exclusion.lines.values())
        report.append(f"  {exclusion.pattern} | {exclusion.selector}")
        report.append(f"      {count} lines: {exclusion.reason}")
    report.append("")

    # Cover points of the test plan, each hit by a test that the plan names
    counts = cover_points(points)
    plan = planned_covers(args.plan)
    hit_by = cover_tests(inputs)
    failures = []
    report.append("Cover points of the test plan (hits, named tests that hit it)")
    for name in sorted(plan):
        count = counts.get(name)
        named = sorted(plan[name] & hit_by[name])
        if count is None:
            state = "missing from the RTL"
        elif count == 0:
            state = "not hit"
        elif not named:
            state = "not hit by a test that the plan names"
        else:
            state = ", ".join(test.split("/", 1)[1] for test in named)
        report.append(f"  {name:44s} {count if count is not None else '-':>8}  {state}")
        if count is None or count == 0 or not named:
            failures.append(f"cover point {name} {state}")
    for name in sorted(set(counts) - set(plan)):
        report.append(f"  {name:44s} {counts[name]:>8}  not in the test plan")
        failures.append(f"cover point {name} is not in the test plan")
    report.append("")

    if line_total < args.target:
        failures.append(f"line coverage {line_total:.1f}% below {args.target:.0f}%")
    if branch_total < args.target:
        failures.append(f"branch coverage {branch_total:.1f}% below {args.target:.0f}%")

    text = "\n".join(report)
    (args.out / "report.txt").write_text(text + "\n")
    print(text)
    print(f"coverage: report in {relative(args.out / 'report.txt')}")
    print(f"coverage: annotated sources in {relative(annotated)}")
    if failures:
        for failure in failures:
            print(f"coverage: FAIL, {failure}", file=sys.stderr)
        return 1
    print(f"coverage: PASS, lines {line_total:.1f}%, branches {branch_total:.1f}%, cover points {len(plan)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
