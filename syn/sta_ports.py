#!/usr/bin/env python3
"""Prints the port timing of one unit from the report of sta_ports.tcl.

Exits 1 on a negative slack and 2 when a section is missing or a line cannot be parsed.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
PORTS = tuple(f"{ports} {check}" for ports in ("inputs", "outputs", "through")
              for check in ("setup", "hold"))
COUNTS = ("pins", "buffers", "logic loads")


class Unreadable(Exception):
    pass


def sections(report):
    counts = {}
    bodies = {}
    current = None
    ended = False
    for line in report.splitlines():
        if line.startswith(("Error", "[ERROR")):
            raise Unreadable(f"report error: {line}")
        if not line.startswith("sta "):
            if current:
                bodies[current].append(line)
            continue
        count = re.fullmatch(r"sta reset (pins|buffers|logic loads) (\d+)", line)
        path = re.fullmatch(r"sta path (WC|BC) ((?:inputs |outputs |through |port \S+ )?"
                            r"(?:setup|hold)|recovery|removal)", line)
        if count and count.group(1) not in counts:
            counts[count.group(1)] = int(count.group(2))
            current = None
        elif path and path.groups() not in bodies:
            current = path.groups()
            bodies[current] = []
        elif line == "sta end" and not ended:
            ended = True
            current = None
        else:
            raise Unreadable(f"unparsed line: {line}")
    if not ended:
        raise Unreadable("the report stops before its end")
    for name in COUNTS:
        if name not in counts:
            raise Unreadable(f"no reset {name} count")
    return counts, bodies


def worst(body, what):
    """Slack, start and end point of the single path of a section, or None where none is found."""
    text = "\n".join(body)
    if "Startpoint:" not in text:
        if text.strip() == "No paths found.":
            return None
        raise Unreadable(f"no path and no 'No paths found.' in {what}")
    paths = re.split(r"^(?=Startpoint: )", text, flags=re.MULTILINE)[1:]
    if len(paths) != 1:
        raise Unreadable(f"{len(paths)} paths in {what}")
    slack_lines = [line for line in paths[0].splitlines() if "slack (" in line]
    if len(slack_lines) != 1:
        raise Unreadable(f"{len(slack_lines)} slack lines in {what}")
    slack = re.fullmatch(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*", slack_lines[0])
    start = re.search(r"^Startpoint: (\S+)", paths[0], re.MULTILINE)
    end = re.search(r"^Endpoint: (\S+)", paths[0], re.MULTILINE)
    if not slack:
        raise Unreadable(f"unparsed line in {what}: {slack_lines[0]}")
    if not start or not end:
        raise Unreadable(f"no start or end point in {what}")
    return float(slack.group(1)), start.group(1), end.group(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--size", required=True)
    parser.add_argument("--ports", default="", help="port patterns timed on their own")
    parser.add_argument("report", type=Path)
    args = parser.parse_args()

    try:
        if not args.report.is_file():
            raise Unreadable(f"missing {args.report}")
        counts, bodies = sections(args.report.read_text(errors="replace"))
        rows = []
        for corner in CORNERS:
            named = tuple(f"port {pattern} {check}" for pattern in args.ports.split()
                          for check in ("setup", "hold"))
            for check in CHECKS + PORTS + named:
                if (corner, check) not in bodies:
                    raise Unreadable(f"no {check} section at {corner}")
                result = worst(bodies[(corner, check)], f"{check} at {corner}")
                # Each check has at least one path, except that a unit may have no path from its
                # inputs straight to its outputs, and one without reset pins no recovery or removal.
                unreset = counts["pins"] == 0 and check in ("recovery", "removal")
                if result is None and not check.startswith("through") and not unreset:
                    raise Unreadable(f"no {check} path at {corner}")
                rows.append((corner, check, result))
    except (Unreadable, OSError) as error:
        print(f"sta-ports: {args.unit} {args.size}: no result, {error}", file=sys.stderr)
        sys.exit(2)

    print(f"{args.unit}, {args.size} build: layout SDC port delays, ideal clock, reset tree ideal "
          f"behind rst_ni ({counts['pins']} reset pins, {counts['buffers']} buffers, "
          f"{counts['logic loads']} logic loads)")
    header = ("corner", "check", "slack ps", "startpoint", "endpoint")
    table = [header]
    failures = 0
    for corner, check, result in rows:
        if result is None:
            table.append((corner, check, "none", "", ""))
            continue
        slack, start, end = result
        table.append((corner, check, f"{slack:+.1f}", start, end))
        failures += slack < 0
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    for row in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if failures:
        print(f"sta-ports: {args.unit} {args.size}: {failures} checks with negative slack")
        sys.exit(1)
    print(f"sta-ports: {args.unit} {args.size}: every check met")


if __name__ == "__main__":
    main()
