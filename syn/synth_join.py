#!/usr/bin/env python3
"""Joins the part netlists, flop lists and statistics of a whole-design synthesis."""

import argparse
import json
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module \\?([^\s(]+)")


def fail(message):
    print(f"synth-join: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"missing or empty {path}")
    return path.read_text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--parts", type=Path, required=True)
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--flops", type=Path, required=True)
    parser.add_argument("--stat", type=Path, required=True)
    args = parser.parse_args()

    # PARTS
    parts = []
    for line in read(args.parts).splitlines():
        name, module, *boxes = line.split()
        parts.append((name, module, boxes))
    modules = {module for _, module, _ in parts}
    if args.top not in modules:
        fail(f"{args.top} is not a part")

    # Every part but the top is a black box in exactly one other part.
    owners = {}
    for name, module, boxes in parts:
        for box in boxes:
            if box not in modules:
                fail(f"part {name} has black box {box}, which is no part")
            if box in owners:
                fail(f"{box} is a black box in both {owners[box]} and {name}")
            owners[box] = name
    missing = modules - set(owners) - {args.top}
    if missing:
        fail(f"parts never instantiated: {' '.join(sorted(missing))}")

    # NETLISTS, FLOPS AND STATISTICS
    stat = {}
    with args.netlist.open("w") as netlist, args.flops.open("w") as flops:
        for name, module, _ in parts:
            text = read(args.dir / name / "netlist.v")
            defined = [MODULE.match(line).group(1) for line in text.splitlines()
                       if line.startswith("module ")]
            if defined != [module]:
                fail(f"part {name} defines {defined}, expected only {module}")
            netlist.write(text)
            flops.write(read(args.dir / name / "flops.txt"))

            part_stat = json.loads(read(args.dir / name / "stat.json")).get("modules", {})
            key = "\\" + module
            if key not in part_stat:
                fail(f"no statistics for {module} in part {name}")
            stat[key] = part_stat[key]

    args.stat.write_text(json.dumps({"modules": stat}, indent=1) + "\n")


if __name__ == "__main__":
    main()
