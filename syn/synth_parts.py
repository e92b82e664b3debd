#!/usr/bin/env python3
"""Lists the parts of a whole-design synthesis from the elaborated RTLIL.

A part is the top or a module with keep_hierarchy. Each output line gives a file name for the
part, its module and the kept modules that become black boxes in its run, largest part first.
"""

import argparse
import re
import sys
from collections import defaultdict

MODULE = re.compile(r"^module \\(\S+)$")
CELL = re.compile(r"^\s+cell \\(\S+) ")


def fail(message):
    print(f"synth-parts: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("rtlil")
    args = parser.parse_args()

    # MODULES, ATTRIBUTES AND CELLS
    kept = set()
    blackbox = set()
    children = defaultdict(set)
    size = defaultdict(int)
    attributes = []
    module = None
    with open(args.rtlil) as rtlil:
        for line in rtlil:
            if module is None:
                if line.startswith("attribute "):
                    attributes.append(line.split()[1])
                    continue
                match = MODULE.match(line.rstrip("\n"))
                if match:
                    module = match.group(1)
                    if "\\keep_hierarchy" in attributes:
                        kept.add(module)
                    if "\\blackbox" in attributes:
                        blackbox.add(module)
                attributes = []
                continue
            if line.startswith("end"):
                module = None
                continue
            size[module] += 1
            match = CELL.match(line)
            if match:
                children[module].add(match.group(1))

    if args.top not in size:
        fail(f"no module {args.top} in {args.rtlil}")
    if not kept:
        fail("no module carries keep_hierarchy")

    # PARTS
    # A part holds its module and every module below it down to the next kept ones, which it
    # sees as black boxes. Its size is the line count of what it holds.
    def walk(module, boxes, held):
        for child in children[module]:
            if child in blackbox:
                continue
            if child not in size:
                fail(f"{module} instantiates unknown module {child}")
            if child in kept:
                boxes.add(child)
            elif child not in held:
                held.add(child)
                walk(child, boxes, held)

    parts = []
    for module in sorted(kept | {args.top}):
        boxes = set()
        held = {module}
        walk(module, boxes, held)
        path = "top" if module == args.top else module.partition("$")[2]
        name = re.sub(r"[^A-Za-z0-9]+", "_", path).strip("_")
        parts.append((sum(size[m] for m in held), name, module, sorted(boxes)))

    names = [part[1] for part in parts]
    if len(set(names)) != len(names):
        fail("two parts map to one file name")
    for _, name, module, boxes in sorted(parts, reverse=True):
        print(" ".join([name, module] + boxes))


if __name__ == "__main__":
    main()
