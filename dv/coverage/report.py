#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"\bcover\s*(?:property\b|sequence\b|final\b|#\s*0\b|\()")
LABEL = re.compile(r"(\w+)\s*:\s*$")
CODE_NOISE = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:[^"\\\n]|\\.)*"', re.S)


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def read_points(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"no coverage data in {path}")
    points = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if text.startswith("# SystemC::Coverage-"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"{path} line {number} cannot be parsed: {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\001"):
                if not item:
                    continue
                key, sep, value = item.partition("\002")
                if not sep:
                    fail(f"{path} line {number} has a field without a value")
                fields[key] = value
            for key in ("f", "l", "t", "o", "h"):
                if key not in fields:
                    fail(f"{path} line {number} has no '{key}' field")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage points")
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            parts = [part for part in parts if part]
            if len(parts) != 4 or parts[0] not in ("block", "line"):
                fail(f"{path} line {number}: expected kind, files, pattern and reason on tabs")
            kind, files, pattern, reason = parts
            rules.append({"kind": kind, "files": files, "pattern": re.compile(pattern),
                          "reason": reason, "where": f"{path}:{number}", "points": 0,
                          "lines": set()})
    return rules


def excluded_lines(rule, source):
    """Line numbers of one file that a rule takes out."""
    lines = set()
    depth = 0
    for number, text in enumerate(source, 1):
        if rule["kind"] == "line":
            if rule["pattern"].search(text):
                lines.add(number)
            continue
        if depth == 1 and re.match(r"\s*`els(e|if)\b", text):
            depth = 0
        elif depth:
            lines.add(number)
            if re.match(r"\s*`if(n)?def\b", text):
                depth += 1
            elif re.match(r"\s*`endif\b", text):
                depth -= 1
        elif rule["pattern"].search(text):
            lines.add(number)
            depth = 1
    return lines


def cover_statements(text):
    """Line and label (None if it has none) of every cover statement outside comments and strings."""
    code = CODE_NOISE.sub(lambda match: re.sub(r"[^\n]", " ", match.group(0)), text)
    found = []
    for match in COVER.finditer(code):
        line = code.count("\n", 0, match.start()) + 1
        label = LABEL.search(code, 0, match.start())
        found.append((line, label.group(1) if label else None))
    return found


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--uncovered", help="write every uncovered point to this file")
    args = parser.parse_args()

    points = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    sources = {}
    for path in sorted(glob.glob(os.path.join(args.rtl, "*.sv"))):
        with open(path, encoding="utf-8") as source:
            sources[path] = source.read()

    # Instances of one module share their source points, so a point counts as hit when any
    # instance in any test hit it. Cover points count by file and line, because every unlabelled
    # cover of a file has the same name in the data.
    merged = {}
    outside = 0
    for fields, count in points:
        path = os.path.normpath(fields["f"])
        if path not in sources:
            outside += 1
            continue
        kind = fields["t"]
        if kind not in ("line", "branch", "user"):
            fail(f"unexpected point type {kind!r} at {path}:{fields['l']}")
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields["o"])
        merged[key] = merged.get(key, 0) + count

    for rule in rules:
        for path, text in sources.items():
            if fnmatch.fnmatch(path, rule["files"]):
                rule["lines"] |= {(path, line) for line in excluded_lines(rule, text.splitlines())}

    units = {}
    covers = {}
    uncovered = []
    for (path, line, column, kind, name), count in sorted(merged.items()):
        if kind == "user":
            hits, names = covers.get((path, line), (0, set()))
            covers[(path, line)] = (hits + count, names | {name})
            continue
        rule = next((r for r in rules if (path, line) in r["lines"]), None)
        if rule:
            rule["points"] += 1
            continue
        unit = units.setdefault(path, {"line": [0, 0], "branch": [0, 0]})
        unit[kind][1] += 1
        if count:
            unit[kind][0] += 1
        else:
            uncovered.append((path, line, kind, name))

    problems = []

    # PER-FILE FIGURES
    print(f"{'RTL file':32} {'lines':>17} {'branches':>17}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(units):
        row = []
        for kind in ("line", "branch"):
            hit, count = units[path][kind]
            total[kind][0] += hit
            total[kind][1] += count
            row.append(f"{hit:5d}/{count:<5d} {percent(hit, count):5.1f}%")
        print(f"{os.path.basename(path):32} {row[0]:>17} {row[1]:>17}")
    print(f"{'total':32} "
          + " ".join(f"{h:5d}/{c:<5d} {percent(h, c):5.1f}%" for h, c in total.values()))

    # A file with procedural logic must have points. Structural files have none, and a module
    # that no other file instantiates is outside both builds unless it is a top.
    simulated = {key[0] for key in merged}
    for path, text in sources.items():
        names = re.findall(r"^\s*module\s+(\w+)", text, re.M)
        if not names or path in simulated:
            continue
        synthesized = [line for number, line in enumerate(text.splitlines(), 1)
                       if not any((path, number) in rule["lines"] for rule in rules)]
        logic = any(re.search(r"\balways(_ff|_comb|_latch)?\b", line) for line in synthesized)
        used = any(re.search(rf"\b{name}\b", other) for name in names
                   for other_path, other in sources.items() if other_path != path)
        if logic and used:
            problems.append(f"{path} holds logic that no test simulated")
        elif logic:
            print(f"{os.path.basename(path):32} not instantiated in either build, not counted")
        else:
            print(f"{os.path.basename(path):32} structure only, no line or branch points")
    for kind, (hit, count) in total.items():
        if count == 0:
            problems.append(f"no {kind} points in the data")
        elif percent(hit, count) < args.min:
            problems.append(f"{kind} coverage {percent(hit, count):.1f}% is below {args.min:g}%")

    # EXCLUSIONS
    print("\nexclusions applied (points removed, rule, reason):")
    for rule in rules:
        print(f"  {rule['points']:5d}  {rule['kind']} {rule['files']} /{rule['pattern'].pattern}/"
              f"  {rule['reason']}")
        if rule["points"] == 0:
            problems.append(f"exclusion at {rule['where']} removes no point")
    print(f"  {outside:5d}  points outside {args.rtl}/ (testbench code), not counted")

    # COVER POINTS
    # Every cover statement in the RTL must carry a label, appear in the data and be hit, and every
    # cover point in the data must stand on a cover statement.
    print("\ncover points (hits, file, line, name):")
    declared = {}
    for path, text in sources.items():
        for line, label in cover_statements(text):
            if (path, line) in declared:
                problems.append(f"two cover statements on {path}:{line}")
            declared[(path, line)] = label
            if label is None:
                problems.append(f"cover statement at {path}:{line} has no label")
    for key in sorted(set(declared) | set(covers)):
        path, line = key
        hits, names = covers.get(key, (None, set()))
        label = declared.get(key)
        shown = "absent" if hits is None else str(hits)
        print(f"  {shown:>8}  {os.path.basename(path)}:{line}  {label or ', '.join(sorted(names))}")
        if key not in declared:
            problems.append(f"cover point {', '.join(sorted(names))} at {path}:{line} in the data "
                            "has no cover statement in the source")
        elif hits is None:
            problems.append(f"cover point {label or 'without a label'} at {path}:{line} is not in "
                            "the data")
        elif label is not None and names != {label}:
            problems.append(f"cover point at {path}:{line} is {', '.join(sorted(names))} in the "
                            f"data but {label} in the source")
        elif hits == 0:
            problems.append(f"cover point {label or 'without a label'} at {path}:{line} was never "
                            "hit")
    if not declared:
        problems.append(f"no cover statement found in {args.rtl}/")

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as listing:
            for path in sorted({p for p, _, _, _ in uncovered}):
                for kind in ("line", "branch"):
                    lines = {l for p, l, k, _ in uncovered if p == path and k == kind}
                    if lines:
                        listing.write(f"{path} {kind}: {ranges(lines)}\n")

    if problems:
        print("\nCOVERAGE FAILED")
        for problem in problems:
            print(f"  {problem}")
        sys.exit(1)
    print("\nCOVERAGE PASSED")


if __name__ == "__main__":
    main()
