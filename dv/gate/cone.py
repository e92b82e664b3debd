#!/usr/bin/env python3
"""Cut a flat netlist down to the fan-in cone of the control outputs that the reset check reads."""

import argparse
import os
import re
import sys

from reset_check import CheckError, read_table

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;"
)
CELL = re.compile(r"^\s+([A-Za-z]\w*)\s+(\\\S+|\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
ASSIGN = re.compile(r"^\s+assign\s+(.*?)\s*=\s*(.*);$")
TOKEN = re.compile(
    r"\s*(?:(\{)|(\})|(,)|(\d+)'([bhd])([0-9a-fA-FxXzZ_]+)"
    r"|(\\\S+|[A-Za-z_][\w$.]*)\s*(?:\[(\d+)(?::(\d+))?\])?)"
)
CELL_MODULE = re.compile(r"^module\s+(\w+)\s*\(")
CELL_OUTPUT = re.compile(r"^\s*output\s+([^;]+);")


def cell_outputs(folder):
    """Returns {cell type: output pins} from the platform's Verilog cell models."""
    outputs = {}
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".v"):
            continue
        current = None
        with open(os.path.join(folder, name)) as models:
            for line in models:
                match = CELL_MODULE.match(line)
                if match:
                    current = match.group(1)
                    outputs.setdefault(current, set())
                    continue
                match = CELL_OUTPUT.match(line)
                if match and current is not None:
                    outputs[current].update(pin.strip() for pin in match.group(1).split(","))
    return outputs


def expand(text, widths):
    """Returns the bits of a connection or assign side, most significant first. A bit is a
    (net, index) pair, with index None for a scalar net, or a constant as ("'", value)."""
    bits = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            raise CheckError(f"cannot read connection '{text}' at column {position}")
        position = match.end()
        if match.group(1) or match.group(2) or match.group(3):
            continue
        if match.group(4):
            width = int(match.group(4))
            base = {"b": 2, "h": 16, "d": 10}[match.group(5)]
            digits = match.group(6).replace("_", "")
            if any(c in "xXzZ" for c in digits):
                bits += [("'", "x")] * width
            else:
                value = int(digits, base)
                bits += [("'", (value >> bit) & 1) for bit in reversed(range(width))]
            continue
        name, high, low = match.group(7), match.group(8), match.group(9)
        if name not in widths:
            raise CheckError(f"connection names undeclared net {name}")
        msb, lsb = widths[name]
        if high is None:
            if msb is None:
                bits.append((name, None))
            else:
                step = -1 if msb >= lsb else 1
                bits += [(name, index) for index in range(msb, lsb + step, step)]
        elif low is None:
            bits.append((name, int(high)))
        else:
            high, low = int(high), int(low)
            step = -1 if high >= low else 1
            bits += [(name, index) for index in range(high, low + step, step)]
    return bits


def read_netlist(path, top):
    """Returns the lines of the top module split into header, declarations, assigns and cells."""
    header, declarations, assigns, cells = [], [], [], []
    widths = {}
    found = False
    cell = None
    with open(path) as text:
        for line in text:
            if not found:
                match = MODULE.match(line)
                found = match is not None and match.group(1) == top
                if found:
                    header.append(line)
                continue
            if cell is not None:
                cell["lines"].append(line)
                if line.strip() == ");":
                    cells.append(cell)
                    cell = None
                    continue
                match = PIN.match(line)
                if not match:
                    raise CheckError(f"cannot read pin line '{line.strip()}' of {cell['name']}")
                cell["pins"].append((match.group(1), match.group(2)))
                continue
            if line.startswith("endmodule"):
                break
            match = DECLARATION.match(line)
            if match:
                _, msb, lsb, name = match.groups()
                widths[name] = (int(msb), int(lsb)) if msb is not None else (None, None)
                declarations.append(line)
                continue
            match = ASSIGN.match(line)
            if match:
                assigns.append({"line": line, "lhs": match.group(1), "rhs": match.group(2)})
                continue
            match = CELL.match(line)
            if match:
                cell = {"type": match.group(1), "name": match.group(2), "lines": [line], "pins": []}
                continue
            if not declarations:
                header.append(line)
                continue
            if line.strip():
                raise CheckError(f"{path}: cannot read line '{line.strip()[:80]}' of {top}")
    if not found:
        raise CheckError(f"{path} has no module {top}")
    if cell is not None:
        raise CheckError(f"{path} ends inside cell {cell['name']}")
    return header, declarations, assigns, cells, widths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="flat netlist, one module of cells")
    parser.add_argument("--top", required=True)
    parser.add_argument("--table", required=True, help="the table of reset_check.py")
    parser.add_argument("--cells", required=True, help="folder of the platform's cell models")
    parser.add_argument("--out", required=True, help="netlist to write")
    args = parser.parse_args()

    try:
        _, _, _, controls = read_table(args.table, args.top)
        outputs = {entry.split("@")[0] for entry in controls if entry != "-"}
        if not outputs:
            raise CheckError(f"{args.top} has no control outputs to cut a cone for")
        pins_out = cell_outputs(args.cells)
        header, declarations, assigns, cells, widths = read_netlist(args.netlist, args.top)
        for name in outputs:
            if name not in widths:
                raise CheckError(f"{args.top} has no output {name}")

        # DRIVERS
        drivers = {}
        for number, cell in enumerate(cells):
            if cell["type"] not in pins_out:
                raise CheckError(f"no cell model for {cell['type']}")
            cell["inputs"] = []
            for pin, connection in cell["pins"]:
                bits = expand(connection, widths)
                if pin in pins_out[cell["type"]]:
                    for bit in bits:
                        drivers[bit] = ("cell", number)
                else:
                    cell["inputs"] += bits
        for number, assign in enumerate(assigns):
            lhs = expand(assign["lhs"], widths)
            rhs = expand(assign["rhs"], widths)
            if len(lhs) != len(rhs):
                raise CheckError(f"assign of {len(rhs)} bits to {len(lhs)}: {assign['line'][:80]}")
            for target, source in zip(lhs, rhs):
                drivers[target] = ("assign", number, source)

        # CONE
        # A net whose driver is left out would float and show as X, so a wrong cut can only make
        # the check fail, never pass.
        kept_cells = set()
        kept_assigns = set()
        seen = set()
        pending = [bit for name in outputs for bit in expand(name, widths)]
        while pending:
            bit = pending.pop()
            if bit in seen or bit[0] == "'":
                continue
            seen.add(bit)
            driver = drivers.get(bit)
            if driver is None:
                continue
            if driver[0] == "cell":
                if driver[1] not in kept_cells:
                    kept_cells.add(driver[1])
                    pending += cells[driver[1]]["inputs"]
            else:
                kept_assigns.add(driver[1])
                pending.append(driver[2])

        # OUTPUT
        with open(args.out, "w") as out:
            out.writelines(header)
            out.writelines(declarations)
            out.writelines(assigns[number]["line"] for number in sorted(kept_assigns))
            for number in sorted(kept_cells):
                out.writelines(cells[number]["lines"])
            out.write("endmodule\n")
        flops = sum(1 for number in kept_cells if "DFF" in cells[number]["type"])
        print(
            f"cone {args.top}: {len(kept_cells)} of {len(cells)} cells ({flops} flops) drive "
            f"{', '.join(sorted(outputs))}"
        )
    except CheckError as error:
        print(f"cone {args.top}: {error}")
        sys.exit(1)


if __name__ == "__main__":
    main()
