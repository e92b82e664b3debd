#!/usr/bin/env python3
"""Writes summary.txt for one whole-design synthesis run and prints it.

Exits 1 on negative slack and 2 when a report is missing or cannot be read.
"""

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH = re.compile(r"^(DHL|DLL)")
MACRO = re.compile(r"^fake")
CALIB_TABLES = re.compile(r"(cal_shadow_q|cal_active_q|mask_shadow_q|mask_active_q)")


def fail(message):
    print(f"summary: {message}", file=sys.stderr)
    sys.exit(2)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def usage(path):
    text = read(path)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not peak:
        fail(f"no wall time or peak memory in {path}")
    return wall.group(1), int(peak.group(1)) / 1024 / 1024


def unit_of(module, top):
    """Base name and instance path of a uniquified module, cct_calib$cct_top_large.u_top.u_calib."""
    name = module.lstrip("\\")
    if name == top:
        return top, ""
    base, _, path = name.partition("$")
    if not path.startswith(top + "."):
        fail(f"unexpected module name {name}")
    return base, path[len(top) + 1:]


def reset_checks(path, corner):
    """Reset pin count and worst recovery and removal path of one corner's reset report."""
    counts = {}
    bodies = {}
    current = None
    ended = False
    for line in read(path).splitlines():
        if line.startswith(("Error", "[ERROR")):
            fail(f"{path}: {line}")
        if not line.startswith("sta "):
            if current:
                bodies[current].append(line)
            continue
        count = re.fullmatch(r"sta reset (pins|buffers|logic loads) (\d+)", line)
        section = re.fullmatch(rf"sta path {corner} (recovery|removal)", line)
        if line == f"sta corner {corner}" and not counts and not bodies:
            current = None
        elif count and count.group(1) not in counts:
            counts[count.group(1)] = int(count.group(2))
            current = None
        elif section and section.group(1) not in bodies:
            current = section.group(1)
            bodies[current] = []
        elif line == "sta end" and not ended:
            ended = True
            current = None
        else:
            fail(f"unparsed line in {path}: {line}")
    if not ended or set(counts) != {"pins", "buffers", "logic loads"}:
        fail(f"{path} is incomplete")
    checks = {}
    for check in ("recovery", "removal"):
        if check not in bodies:
            fail(f"no {check} section in {path}")
        found = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)",
                           "\n".join(bodies[check]), re.S | re.M)
        if len(found) != 1:
            fail(f"{len(found)} {check} paths in {path}")
        start, end, slack = found[0]
        checks[check] = (float(slack), start, end)
    return counts, checks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--dir", type=Path, required=True)
    args = parser.parse_args()
    out = args.dir

    # CELLS PER UNIT
    stat = json.loads(read(out / "stat.json"))
    modules = stat.get("modules")
    if not modules:
        fail("stat.json lists no modules")
    units = {}
    for module, data in modules.items():
        by_type = data.get("num_cells_by_type")
        if by_type is None:
            fail(f"no cell types for {module} in stat.json")
        base, path = unit_of(module, args.top)
        units[path] = {
            "name": base,
            "cells": int(data["num_cells"]) - sum(
                n for t, n in by_type.items() if "\\" + t in modules),
            "area": float(data.get("area", 0.0)),
            "flops": sum(n for t, n in by_type.items() if FLOP.match(t)),
            "latches": sum(n for t, n in by_type.items() if LATCH.match(t)),
            "macros": {t: n for t, n in by_type.items() if MACRO.match(t)},
        }
    if "" not in units:
        fail(f"{args.top} missing from stat.json")

    # Each part was synthesized with the kept units below it as black boxes, so its area is its
    # own, and their instances are left out of its cell count above.

    # FLOP ARRAYS
    # Counted on the generic flops before mapping, where each flop is named after its register.
    frame_flops = 0
    table_flops = 0
    for line in read(out / "flops.txt").splitlines():
        module, _, cell = line.partition("/")
        base, _, _ = module.partition("$")
        if base == "cct_queue_frame":
            frame_flops += 1
        elif base == "cct_calib" and CALIB_TABLES.search(cell):
            table_flops += 1

    if frame_flops == 0 or table_flops == 0:
        fail("no queue frame or calibration table flops found in flops.txt")

    # SLACK PER UNIT
    timing = read(out / "timing.rpt")
    wns = re.search(r"^wns (?:max )?(-?[\d.]+)", timing, re.M)
    tns = re.search(r"^tns (?:max )?(-?[\d.]+)", timing, re.M)
    if not wns or not tns or "Startpoint:" not in timing:
        fail("timing.rpt has no path, wns or tns")
    paths = re.findall(r"Startpoint: (\S+).*?Endpoint: (\S+).*?(-?[\d.]+)\s+slack \((MET|VIOLATED)\)",
                       timing, re.S)
    if not paths:
        fail("no slack in timing.rpt")
    worst = float(paths[0][2])

    instances = sorted((p for p in units if p), key=len, reverse=True)
    unit_slack = defaultdict(lambda: None)
    endpoints = 0
    endpoint_line = re.compile(r"^(\S+) \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
    for line in read(out / "endpoints.rpt").splitlines():
        match = endpoint_line.match(line.strip())
        if not match:
            if "(MET)" in line or "(VIOLATED)" in line:
                fail(f"unparsed line in endpoints.rpt: {line.strip()}")
            continue
        slack = float(match.group(4))
        endpoints += 1
        name = match.group(1).replace("\\", "").replace("/", ".")
        owner = next((p for p in instances if name.startswith(p + ".")), "")
        if unit_slack[owner] is None or slack < unit_slack[owner]:
            unit_slack[owner] = slack
    if endpoints == 0:
        fail("endpoints.rpt lists no endpoints")

    # RESET TREE
    resets = {corner: reset_checks(out / f"reset_{corner}.rpt", corner) for corner in ("WC", "BC")}
    reset_worst = min(slack for _, checks in resets.values() for slack, _, _ in checks.values())

    # REPORT
    lines = []
    runs = sorted((out / "time").glob("*.time"))
    if not runs:
        fail(f"no Yosys run times in {out / 'time'}")
    peak, peak_run = max((usage(run)[1], run.stem) for run in runs)
    seconds = read(out / "yosys_seconds.txt").strip()
    if not seconds.isdigit():
        fail(f"unreadable {out / 'yosys_seconds.txt'}")
    wall = f"{int(seconds) // 60} min"
    sta_wall, sta_peak = usage(out / "sta.time")
    fast_wall, fast_peak = usage(out / "sta_fast.time")
    lines.append(f"{args.top}: Yosys (read_slang, -noabc) and OpenSTA at {args.period:.0f} ps, "
                 "ASAP7 RVT slow corner for data pins, both corners for the reset tree, "
                 "before placement")
    lines.append(f"yosys {wall} wall in {len(runs)} runs, {peak:.1f} GB peak ({peak_run}); "
                 f"OpenSTA {sta_wall} wall, {sta_peak:.1f} GB peak, and {fast_wall}, "
                 f"{fast_peak:.1f} GB at the fast corner")
    lines.append("")
    header = f"{'unit':<18} {'instance':<34} {'cells':>9} {'flops':>8} {'macros':>6} " \
             f"{'area um2':>10} {'slack ps':>9}"
    lines.append(header)
    lines.append("-" * len(header))
    total = defaultdict(float)
    for path in sorted(units, key=lambda p: (p == "", p)):
        unit = units[path]
        macros = sum(unit["macros"].values())
        slack = unit_slack[path]
        slack_text = "" if slack is None else f"{slack:.0f}"
        label = path if path else "(top-level glue)"
        lines.append(f"{unit['name']:<18} {label:<34} {unit['cells']:>9,} {unit['flops']:>8,} "
                     f"{macros:>6} {unit['area']:>10,.0f} {slack_text:>9}")
        total["cells"] += unit["cells"]
        total["flops"] += unit["flops"]
        total["latches"] += unit["latches"]
        total["macros"] += macros
        total["area"] += unit["area"]
    lines.append("-" * len(header))
    lines.append(f"{'total':<18} {'':<34} {int(total['cells']):>9,} {int(total['flops']):>8,} "
                 f"{int(total['macros']):>6} {total['area']:>10,.0f} {worst:>9.0f}")
    lines.append("Cells include the macros and leave out the instances of kept units. Slack is the "
                 "worst setup slack of the endpoints in the unit.")
    lines.append("")

    lines.append("Macros")
    for path in sorted(p for p in units if units[p]["macros"]):
        for kind, count in sorted(units[path]["macros"].items()):
            lines.append(f"  {kind:<20} x{count:<4} {path}")
    if total["macros"] == 0:
        lines.append("  none")
    lines.append("")

    lines.append("Flop arrays")
    lines.append(f"  queue frame (cct_queue_frame)          {frame_flops:>8,} flops")
    lines.append(f"  calibration tables (cct_calib)         {table_flops:>8,} flops")
    if total["latches"]:
        lines.append(f"  latches: {int(total['latches'])}")
    lines.append("")

    lines.append("Worst paths")
    for start, end, slack, verdict in paths:
        lines.append(f"  {float(slack):>8.1f} ps  {start} -> {end}")
    lines.append(f"wns {float(wns.group(1)):.1f} ps, tns {float(tns.group(1)):.1f} ps over "
                 f"{endpoints:,} endpoints")
    lines.append("")

    pins = resets["WC"][0]
    lines.append(f"Reset tree, ideal from the synchronizer's last stage, {pins['pins']:,} reset pins, "
                 f"{pins['buffers']} buffers, {pins['logic loads']} logic loads")
    for corner, (_, checks) in resets.items():
        for check, (slack, start, end) in checks.items():
            lines.append(f"  {corner} {check:<8} {slack:>8.1f} ps  {start} -> {end}")
    lines.append("")

    verdict = "meets" if worst >= 0 else "MISSES"
    lines.append(f"{args.top} {verdict} {args.period:.0f} ps, worst slack {worst:.1f} ps")
    verdict = "meets" if reset_worst >= 0 else "MISSES"
    lines.append(f"{args.top} {verdict} recovery and removal, worst slack {reset_worst:.1f} ps")

    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    sys.exit(0 if worst >= 0 and reset_worst >= 0 else 1)


if __name__ == "__main__":
    main()
