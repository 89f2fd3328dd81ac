#!/usr/bin/env python3
# Layout report

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Flow steps whose logs must exist
STEPS = (
    "1_2_yosys",
    "2_1_floorplan",
    "3_3_place_gp",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "6_report",
)

SLACK_LINE = re.compile(
    r"slack (?P<corner>\w+) (?P<check>setup|hold) wns (?P<wns>-?[\d.]+) "
    r"tns (?P<tns>-?[\d.]+)$"
)
NETS_LINE = re.compile(r"nets signal (?P<signal>\d+) routed (?P<routed>\d+)$")
ELAPSED_LINE = re.compile(
    r"Elapsed time: (?:(?P<hours>\d+):)?(?P<minutes>\d+):(?P<seconds>[\d.]+)\[h:\]min:sec\."
    r".*Peak memory: (?P<memory>\d+)KB\."
)
VIOLATIONS_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (?P<count>\d+)\.?$")
AREA_LINE = re.compile(r"Design area (?P<area>[\d.]+) um\^2 (?P<utilization>[\d.]+)% utilization\.$")
SYNTH_CELLS_LINE = re.compile(r"\s*(?P<count>\d+)\s+\S+\s+cells$")
USAGE_LINE = re.compile(r"\s+(?P<kind>[A-Za-z][A-Za-z -]*?)\s+(?P<count>\d+)\s+(?P<area>[\d.]+)$")

# Physical-only cells left out of the cell count
PHYSICAL_KINDS = ("Fill cell", "Tap cell")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace").splitlines()


def parse_corners(reports):
    path = reports / "6_corners.rpt"
    slack = {}
    nets = None
    for line in read_lines(path):
        if not line.strip():
            continue
        match = SLACK_LINE.match(line)
        if match:
            slack[(match["corner"], match["check"])] = (float(match["wns"]), float(match["tns"]))
            continue
        match = NETS_LINE.match(line)
        if match:
            nets = (int(match["signal"]), int(match["routed"]))
            continue
        raise ReportError(f"unparsed line in {path}: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path} has no {check} slack at {corner}")
    if nets is None:
        raise ReportError(f"{path} has no net count")
    return slack, nets


def parse_route(logs, reports):
    path = logs / "5_2_route.log"
    counts = []
    for line in read_lines(path):
        if "Number of violations" in line:
            match = VIOLATIONS_LINE.search(line)
            if not match:
                raise ReportError(f"unparsed line in {path}: {line!r}")
            counts.append(int(match["count"]))
    if not counts:
        raise ReportError(f"{path} has no router violation count")

    # Check the final count against the router's DRC report
    drc_path = reports / "5_route_drc.rpt"
    listed = sum(1 for line in read_lines(drc_path) if line.startswith("violation type:"))
    if listed != counts[-1]:
        raise ReportError(f"{drc_path} lists {listed} violations, the router log {counts[-1]}")
    return counts[-1]


def parse_final(logs):
    path = logs / "6_report.log"
    lines = read_lines(path)
    area = None
    usage = {}
    in_usage = False
    for line in lines:
        match = AREA_LINE.match(line.strip())
        if match:
            area = float(match["area"])
            continue
        if line.startswith("Cell type report:"):
            in_usage = True
            continue
        if in_usage:
            match = USAGE_LINE.match(line)
            if not match:
                raise ReportError(f"unparsed line in the cell usage of {path}: {line!r}")
            usage[match["kind"]] = int(match["count"])
            in_usage = match["kind"] != "Total"
    if area is None:
        raise ReportError(f"{path} has no design area")
    if "Total" not in usage:
        raise ReportError(f"{path} has no cell usage total")
    cells = usage["Total"] - sum(usage.get(kind, 0) for kind in PHYSICAL_KINDS)
    return cells, area


def parse_synthesis(reports):
    path = reports / "synth_stat.txt"
    for line in read_lines(path):
        match = SYNTH_CELLS_LINE.match(line)
        if match:
            return int(match["count"])
    raise ReportError(f"{path} has no cell count")


def parse_runtime(logs):
    for step in STEPS:
        if not (logs / f"{step}.log").is_file():
            raise ReportError(f"missing log {logs / step}.log")
    unfinished = sorted(logs.glob("*.tmp.log"))
    if unfinished:
        raise ReportError(f"unfinished step {unfinished[0]}")

    # Sum the run time of every step and keep the largest peak memory
    seconds = 0.0
    memory = 0
    for path in sorted(logs.glob("*.log")):
        match = None
        for line in read_lines(path):
            if "Elapsed time:" in line:
                match = ELAPSED_LINE.search(line)
                if not match:
                    raise ReportError(f"unparsed line in {path}: {line!r}")
        if not match:
            raise ReportError(f"{path} has no run time")
        seconds += int(match["hours"] or 0) * 3600 + int(match["minutes"]) * 60 + float(match["seconds"])
        memory = max(memory, int(match["memory"]))
    return seconds, memory / 1024


def read_block(block_dir):
    name = block_dir.name
    reports = block_dir / "reports" / "asap7" / name / "base"
    logs = block_dir / "logs" / "asap7" / name / "base"
    slack, nets = parse_corners(reports)
    violations = parse_route(logs, reports)
    synthesized = parse_synthesis(reports)
    cells, area = parse_final(logs)
    seconds, memory = parse_runtime(logs)
    failures = []
    if nets[1] != nets[0]:
        failures.append(f"{nets[0] - nets[1]} nets unrouted")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for (corner, check), (wns, _) in sorted(slack.items()):
        if wns < 0:
            failures.append(f"negative {check} slack at {corner}")
    return {
        "name": name,
        "slack": slack,
        "nets": nets,
        "violations": violations,
        "synthesized": synthesized,
        "cells": cells,
        "area": area,
        "seconds": seconds,
        "memory": memory,
        "failures": failures,
    }


def slack_text(slack, corner, check):
    wns, tns = slack[(corner, check)]
    return f"{wns:.1f} / {tns:.1f}"


def print_table(rows):
    header = ["Block", "Synthesized cells", "Placed cells", "Area (um^2)", "Routed nets", "DRC"]
    header += [f"{corner} {check} WNS / TNS (ps)" for corner in CORNERS for check in CHECKS]
    header += ["Time (min)", "Peak memory (MB)", "Result"]
    table = [header]
    for row in rows:
        cells = [
            row["name"],
            str(row["synthesized"]),
            str(row["cells"]),
            f"{row['area']:.1f}",
            f"{row['nets'][1]} of {row['nets'][0]}",
            str(row["violations"]),
        ]
        cells += [slack_text(row["slack"], corner, check) for corner in CORNERS for check in CHECKS]
        cells += [f"{row['seconds'] / 60:.1f}", f"{row['memory']:.0f}"]
        cells.append("PASS" if not row["failures"] else "FAIL: " + ", ".join(row["failures"]))
        table.append(cells)
    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    for index, line in enumerate(table):
        print(" | ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
        if index == 0:
            print("-+-".join("-" * width for width in widths))


def main():
    parser = argparse.ArgumentParser(description="Summarize OpenROAD flow layouts")
    parser.add_argument("blocks", nargs="+", type=Path, help="work folder of each block")
    args = parser.parse_args()

    rows = []
    status = 0
    for block_dir in args.blocks:
        print(f"pnr_report: reading {block_dir}")
        try:
            rows.append(read_block(block_dir))
        except ReportError as error:
            print(f"pnr_report: FAIL, {block_dir.name}: {error}", file=sys.stderr)
            status = 1

    if rows:
        print_table(rows)
    for row in rows:
        if row["failures"]:
            status = 1
    print("pnr_report: PASS" if status == 0 else "pnr_report: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
