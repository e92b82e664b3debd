#!/usr/bin/env python3
"""Prints the layout results of one or more units and fails on any open check.

Exits 1 when a unit has an unrouted net, a router DRC violation or a negative slack, and 2 when
a report or one of its sections is missing or cannot be read.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text(errors="replace")


def find(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"no {what}")
    return match


def minutes(wall):
    parts = [float(part) for part in wall.split(":")]
    seconds = 0.0
    for part in parts:
        seconds = seconds * 60 + part
    return seconds / 60


def paths(report):
    """Worst path per corner and check, from the sections that report.tcl marks."""
    sections = re.split(r"^pnr path (\w+) (max|min)$", report, flags=re.MULTILINE)
    found = {}
    for index in range(1, len(sections), 3):
        corner, check, body = sections[index], sections[index + 1], sections[index + 2]
        # One path per path group, the worst of them counts.
        for path in re.split(r"^(?=Startpoint: )", body, flags=re.MULTILINE)[1:]:
            slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", path,
                              re.MULTILINE)
            start = re.search(r"^Startpoint: (\S+)", path, re.MULTILINE)
            end = re.search(r"^Endpoint: (\S+)", path, re.MULTILINE)
            if not slack or not end:
                raise Missing(f"unreadable {check} path at {corner}")
            result = (float(slack.group(1)), start.group(1), end.group(1))
            if (corner, check) not in found or result[0] < found[(corner, check)][0]:
                found[(corner, check)] = result
    for corner in CORNERS:
        for check in ("max", "min"):
            if (corner, check) not in found:
                raise Missing(f"no {check} path at {corner}")
    return found


def unit_result(work):
    work = Path(work)
    report = read(work / "report.log")
    unit = work.name
    metrics = json.loads(read(work / "logs" / "asap7" / unit / "base" / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise Missing("no router DRC count")
    wall = find(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)",
                read(work / "flow.time"), "flow run time")
    peak = find(r"Maximum resident set size \(kbytes\): (\d+)", read(work / "flow.time"),
                "peak memory")
    area = find(r"^Design area (\S+) um\^2 (\S+)% utilization", report, "design area")
    params = read(work / "params.txt")
    eta = re.search(r"num_eta:(\d+)", params)
    lanes = re.search(r"num_lanes:(\d+)", params)
    size = f"{eta.group(1)} eta, {lanes.group(1)} lanes" if eta and lanes else "small build"
    return {
        "unit": unit,
        "size": size,
        "cells": int(find(r"^pnr cells (\d+)$", report, "cell count").group(1)),
        "macros": int(find(r"^pnr macros (\d+)$", report, "macro count").group(1)),
        "area": float(area.group(1)),
        "utilisation": float(area.group(2)),
        "unrouted": int(find(r"^pnr unrouted (\d+)$", report, "unrouted count").group(1)),
        "drc": int(metrics["detailedroute__route__drc_errors"]),
        "paths": paths(report),
        "minutes": minutes(wall.group(1)),
        "peak_gb": int(peak.group(1)) / 1024 / 1024,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", nargs="+", help="work folder of a unit, build/pnr/<unit>")
    args = parser.parse_args()

    header = ("unit", "size", "cells", "macros", "area um2", "util %", "unrouted", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold", "minutes", "peak GB", "result")
    rows = []
    status = 0
    failures = []
    for work in args.work:
        try:
            result = unit_result(work)
        except (Missing, OSError, ValueError) as error:
            rows.append((Path(work).name,) + ("",) * 13 + (f"no result, {error}",))
            status = max(status, 2)
            continue
        slacks = {key: value[0] for key, value in result["paths"].items()}
        problems = []
        if result["unrouted"]:
            problems.append(f"{result['unrouted']} unrouted")
        if result["drc"]:
            problems.append(f"{result['drc']} DRC")
        for (corner, check), (slack, start, end) in sorted(result["paths"].items()):
            if slack < 0:
                kind = "setup" if check == "max" else "hold"
                problems.append(f"{corner} {kind}")
                failures.append(f"{result['unit']} {corner} {kind} {slack:.1f} ps: {start} -> {end}")
        if problems:
            status = max(status, 1)
        rows.append((
            result["unit"], result["size"], f"{result['cells']:,}", str(result["macros"]),
            f"{result['area']:,.0f}", f"{result['utilisation']:.0f}",
            str(result["unrouted"]), str(result["drc"]),
            f"{slacks[('WC', 'max')]:+.1f}", f"{slacks[('WC', 'min')]:+.1f}",
            f"{slacks[('BC', 'max')]:+.1f}", f"{slacks[('BC', 'min')]:+.1f}",
            f"{result['minutes']:.0f}", f"{result['peak_gb']:.1f}",
            "fails: " + ", ".join(problems) if problems else "pass",
        ))

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for failure in failures:
        print(f"failing path: {failure}")
    sys.exit(status)


if __name__ == "__main__":
    main()
