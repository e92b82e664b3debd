#!/usr/bin/env python3
"""Replace the combinational cells of a netlist by continuous assignments built from the
gate primitives of the platform's cell models."""

import argparse
import itertools
import os
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)\s*\(([^)]*)\)\s*;")
DECLARATION = re.compile(r"^\s*(input|output|wire)\s+([^;]+);")
PRIMITIVE = re.compile(r"^\s*(and|or|nand|nor|xor|xnor|not|buf)\s*(?:\w+\s*)?\(([^)]*)\)\s*;")
INSTANCE = re.compile(r"^(\s+)(\w+)\s+(\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
CLOSE = re.compile(r"^\s+\);$")

OPERATORS = {"and": "&", "or": "|", "xor": "^"}
INVERTED = {"nand": "&", "nor": "|", "xnor": "^"}


class CellError(Exception):
    pass


def read_cells(paths):
    """Returns {cell: (inputs, {output: expression})} for every cell built from gate primitives
    alone. An expression is a nested tuple whose leaves are input names or constants."""
    cells = {}
    for path in paths:
        with open(path) as text:
            lines = text.read().splitlines()
        name = None
        for line in lines:
            match = MODULE.match(line)
            if match:
                name, inputs, outputs, drivers, plain = match.group(1), [], [], {}, True
                in_specify = False
                continue
            if name is None:
                continue
            stripped = line.split("//")[0].strip()
            if stripped == "specify":
                in_specify = True
            elif stripped == "endspecify":
                in_specify = False
            elif stripped == "endmodule":
                if plain and outputs:
                    cells[name] = (inputs, {out: expand(out, drivers, inputs) for out in outputs})
                name = None
            elif in_specify or not stripped:
                continue
            elif DECLARATION.match(stripped):
                kind, names = DECLARATION.match(stripped).groups()
                names = [item.strip() for item in names.split(",")]
                if kind == "input":
                    inputs += names
                elif kind == "output":
                    outputs += names
            elif PRIMITIVE.match(stripped):
                gate, terminals = PRIMITIVE.match(stripped).groups()
                terminals = [item.strip() for item in terminals.split(",")]
                if gate in ("buf", "not"):
                    for out in terminals[:-1]:
                        drivers[out] = (gate, [terminals[-1]])
                else:
                    drivers[terminals[0]] = (gate, terminals[1:])
            else:
                plain = False
    return cells


def expand(net, drivers, inputs):
    if net in inputs or re.fullmatch(r"1'b[01xz]", net):
        return net
    if net not in drivers:
        raise CellError(f"net {net} has no driver")
    gate, operands = drivers[net]
    return (gate, [expand(operand, drivers, inputs) for operand in operands])


def render(expression, pins):
    """Writes an expression in Verilog with each input replaced by its connection. A buffer and
    the inputs of every gate see Z as X, so buf becomes an AND with 1 to keep that."""
    if isinstance(expression, str):
        return pins.get(expression, expression)
    gate, operands = expression
    parts = [render(operand, pins) for operand in operands]
    if gate == "buf":
        return f"(1'b1 & {parts[0]})"
    if gate == "not":
        return f"(~{parts[0]})"
    if gate in OPERATORS:
        return "(" + f" {OPERATORS[gate]} ".join(parts) + ")"
    return "(~(" + f" {INVERTED[gate]} ".join(parts) + "))"


def connection(text):
    text = text.strip()
    if not text:
        return "1'bz"
    # An escaped identifier ends at white space, so every connection keeps a space before ")".
    return f"({text} )"


def rewrite(netlist, out_path, cells):
    """Copies a netlist with every instance of a cell in cells written as assignments. Returns
    the number of instances replaced and of instances kept, by cell."""
    replaced, kept = {}, {}
    with open(netlist) as source, open(out_path, "w") as out:
        pending = None
        for line in source:
            if pending is not None:
                if CLOSE.match(line):
                    indent, cell, instance, pins = pending
                    inputs, outputs = cells[cell]
                    bound = {pin: connection(value) for pin, value in pins.items() if pin in inputs}
                    for pin in inputs:
                        bound.setdefault(pin, "1'bz")
                    for output, expression in outputs.items():
                        target = pins.get(output, "").strip()
                        if target:
                            out.write(f"{indent}assign {target} = {render(expression, bound)};\n")
                    replaced[cell] = replaced.get(cell, 0) + 1
                    pending = None
                    continue
                match = PIN.match(line.rstrip("\n"))
                if not match:
                    raise CellError(f"{netlist}: cannot read the pin line {line.strip()!r}")
                pins = pending[3]
                pins[match.group(1)] = match.group(2)
                continue
            match = INSTANCE.match(line.rstrip("\n"))
            if match and match.group(2) in cells:
                pending = (match.group(1), match.group(2), match.group(3), {})
                continue
            if match and not match.group(2).startswith("\\"):
                kept[match.group(2)] = kept.get(match.group(2), 0) + 1
            out.write(line)
        if pending is not None:
            raise CellError(f"{netlist} ends inside the instance {pending[2]}")
    return replaced, kept


def write_selftest(path, cells):
    """A testbench that drives every combination of 0, 1, X and Z into each cell model and into
    its assignment, and compares the outputs exactly."""
    lines = ["`timescale 1ns / 1ps", "module gate_cells_tb;", "  integer errors = 0;"]
    lines += ["  integer code, bit, digit;", ""]
    body = []
    combinations = 0
    for index, (cell, (inputs, outputs)) in enumerate(sorted(cells.items())):
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] in_{index};")
        names = {pin: f"in_{index}[{bit}]" for bit, pin in enumerate(inputs)}
        pins = [f".{pin}({names[pin]})" for pin in inputs]
        for output in outputs:
            lines.append(f"  wire ref_{index}_{output}, new_{index}_{output};")
            pins.append(f".{output}(ref_{index}_{output})")
            lines.append(f"  assign new_{index}_{output} = {render(outputs[output], names)};")
        lines.append(f"  {cell} u_{index} ({', '.join(pins)});")
        combinations += 4 ** len(inputs)

        # Each input takes the base-4 digit of the code: 0, 1, X, Z.
        body.append(f"    for (code = 0; code < {4 ** len(inputs)}; code = code + 1) begin")
        body.append("      digit = code;")
        body.append(f"      for (bit = 0; bit < {width}; bit = bit + 1) begin")
        body.append("        case (digit % 4)")
        body.append(f"          0: in_{index}[bit] = 1'b0;")
        body.append(f"          1: in_{index}[bit] = 1'b1;")
        body.append(f"          2: in_{index}[bit] = 1'bx;")
        body.append(f"          default: in_{index}[bit] = 1'bz;")
        body.append("        endcase")
        body.append("        digit = digit / 4;")
        body.append("      end")
        body.append("      #1;")
        for output in outputs:
            body.append(f"      if (ref_{index}_{output} !== new_{index}_{output}) begin")
            body.append("        errors = errors + 1;")
            body.append(
                f'        $display("MISMATCH {cell} {output}: %b from the model, %b assigned,'
                f' inputs %b", ref_{index}_{output}, new_{index}_{output}, in_{index});'
            )
            body.append("      end")
        body.append("    end")
    lines += ["", "  initial begin"] + body
    lines.append("    if (errors == 0)")
    passed = f"GATE CELLS PASSED: {len(cells)} cells, {combinations} input combinations"
    lines.append(f'      $display("{passed}");')
    lines.append('    else $display("GATE CELLS FAILED: %0d mismatches", errors);')
    lines += ["    $finish;", "  end", "endmodule", ""]
    with open(path, "w") as out:
        out.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cells", nargs="+", required=True, help="the platform's cell models")
    parser.add_argument("--netlist", help="netlist to rewrite")
    parser.add_argument("--out", help="rewritten netlist")
    parser.add_argument("--selftest", help="write the cell equivalence testbench to this file")
    args = parser.parse_args()

    try:
        cells = read_cells(args.cells)
        if not cells:
            raise CellError("no combinational cell in the models")
        if args.selftest:
            write_selftest(args.selftest, cells)
            print(f"inline_cells: {len(cells)} cells in {args.selftest}")
        if args.netlist:
            if not args.out:
                raise CellError("--netlist needs --out")
            replaced, kept = rewrite(args.netlist, args.out + ".tmp", cells)
            os.replace(args.out + ".tmp", args.out)
            print(f"inline_cells: {sum(replaced.values())} cells written as assignments")
            for cell, count in sorted(kept.items(), key=lambda item: -item[1]):
                print(f"inline_cells: kept {count} {cell}")
    except (CellError, OSError) as error:
        print(f"inline_cells: {error}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
