#!/usr/bin/env python3
"""Reset a synthesized netlist from X in Icarus and check that its control outputs become known."""

import argparse
import os
import re
import subprocess
import sys
import time

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][\w$]*)\s*;")
MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
CELL = re.compile(r"^\s+[A-Za-z]\w*\s+\S+\s+\($")
INSTANCE = re.compile(r"^\s+(\\\S+)\s+\S+\s+\($")


class CheckError(Exception):
    pass


def unit_type(module):
    """cct_sums for both cct_sums and the kept instance \\cct_sums$cct_top_small.u_top.u_sums."""
    return module.lstrip("\\").split("$")[0]


def read_table(path, module):
    """Returns the row of a module type: clock, reset, inputs held high, control outputs."""
    with open(path) as table:
        for line in table:
            fields = line.split("#")[0].split()
            if not fields or fields[0] != unit_type(module):
                continue
            if len(fields) != 5:
                raise CheckError(f"{path}: the row of {fields[0]} needs five fields")
            high = [] if fields[3] == "-" else fields[3].split(",")
            return fields[1], fields[2], high, fields[4].split(",")
    raise CheckError(f"{path} has no row for {unit_type(module)}")


def split_modules(netlist, folder):
    """Writes every module of a netlist to a file of its own. Returns {module: (files, cells)},
    where files and cells count the module and every module below it."""
    paths = {}
    cells = {}
    children = {}
    os.makedirs(folder, exist_ok=True)
    out = None
    with open(netlist) as text:
        for line in text:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                file_name = re.sub(r"[^\w]+", "_", name.lstrip("\\")).strip("_") + ".v"
                paths[name] = os.path.join(folder, file_name)
                cells[name] = 0
                children[name] = []
                out = open(paths[name], "w")
            if out is not None:
                out.write(line)
                cells[name] += CELL.match(line) is not None
                instance = INSTANCE.match(line)
                if instance:
                    children[name].append(instance.group(1))
                if line.startswith("endmodule"):
                    out.close()
                    out = None
    if out is not None:
        raise CheckError(f"{netlist} ends inside a module")

    def below(name):
        files = [paths[name]]
        total = cells[name]
        for child in children[name]:
            if child not in paths:
                raise CheckError(f"{netlist}: {name} instantiates {child}, which it does not define")
            child_files, child_cells = below(child)
            files += child_files
            total += child_cells
        return files, total

    return {name: below(name) for name in paths}


def read_ports(netlist, module):
    """Returns the ports of a module as (direction, width, name), in header order."""
    ports = []
    found = False
    with open(netlist) as text:
        for line in text:
            if not found:
                match = MODULE.match(line)
                found = match is not None and match.group(1) == module
                continue
            if line.startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, width, name))
    if not found:
        raise CheckError(f"{netlist} has no module {module}")
    if not ports:
        raise CheckError(f"module {module} in {netlist} has no ports")
    return ports


def write_include(path, module, ports, clock, reset, high, controls):
    # An output written as name@valid is a payload, checked only while its valid is 1. The valid
    # must be in the list too, so that an unknown valid is caught on its own.
    directions = {name: direction for direction, _, name in ports}
    checks = [tuple(entry.split("@")) if "@" in entry else (entry, None) for entry in controls]
    outputs = [name for name, _ in checks]
    wanted = [(clock, "input"), (reset, "input")] + [(name, "input") for name in high]
    for name, direction in wanted + [(name, "output") for name in outputs]:
        if directions.get(name) != direction:
            raise CheckError(f"{module} has no {direction} {name}")
    for name, valid in checks:
        if valid is not None and valid not in outputs:
            raise CheckError(f"{name} of {module} is qualified by {valid}, which is not checked")

    lines = ["// Written by dv/gate/reset_check.py from the port list of the netlist.", ""]
    for direction, width, name in ports:
        if name in (clock, reset):
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            value = "1'b1" if name in high else "1'b0"
            lines.append(f"reg {vector}{name} = {{{width}{{{value}}}}};")
        else:
            lines.append(f"wire {vector}{name};")
    lines += ["", f"{module} u_dut ("]
    connections = []
    for _, _, name in ports:
        signal = "clk" if name == clock else "rst_n" if name == reset else name
        connections.append(f"    .{name}({signal})")
    lines += [",\n".join(connections), ");", ""]
    lines.append(f"localparam integer NumControls = {len(controls)};")
    lines += [f"reg [{len(controls) - 1}:0] reported = 0;", "", "task check_controls;", "  begin"]
    for index, (name, valid) in enumerate(checks):
        qualifier = f"{valid} === 1'b1 && " if valid else ""
        lines.append(f"    if ({qualifier}^{name} === 1'bx) begin")
        lines.append("      errors = errors + 1;")
        lines.append(f"      if (!reported[{index}])")
        lines.append(f'        $display("X: {name} = %b in cycle %0d after reset", {name}, cycle);')
        lines.append(f"      reported[{index}] = 1'b1;")
        lines.append("    end")
    lines += ["  end", "endtask"]
    with open(path, "w") as include:
        include.write("\n".join(lines) + "\n")


def run(command, log_path):
    """Runs command into log_path and returns its exit code, wall time and peak memory in MB."""
    start = time.time()
    with open(log_path, "w") as log:
        child = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(child.pid, 0)
    return os.waitstatus_to_exitcode(status), time.time() - start, usage.ru_maxrss / 1024


def check(module, sources, args, models, out, apply_reset=True):
    """Compiles and runs the reset of one module. Returns a verdict and a line for the summary."""
    label = module.lstrip("\\").split("$")[-1] if "$" in module else module
    name = unit_type(module)
    clock, reset, high, controls = read_table(args.table, module)
    if controls == ["-"]:
        return True, f"NONE  {label} ({name}): no control outputs, data ports only"
    ports = read_ports(sources[0], module)
    os.makedirs(out, exist_ok=True)
    write_include(os.path.join(out, "gate_ports.vh"), module, ports, clock, reset, high, controls)
    here = os.path.dirname(os.path.abspath(__file__))

    # COMPILE
    image = os.path.join(out, "reset.vvp")
    compile_log = os.path.join(out, "compile.log")
    command = ["iverilog", "-g2005", "-o", image, "-s", "gate_reset_tb", "-I", out]
    command += [f"-Pgate_reset_tb.CheckCycles={args.cycles}"]
    if not apply_reset:
        command += ["-Pgate_reset_tb.ApplyReset=0", "-Pgate_reset_tb.ResetCycles=0"]
    command += [os.path.join(here, "gate_reset_tb.v")] + sources + models
    code, compile_seconds, compile_memory = run(command, compile_log)
    figures = f"iverilog {compile_seconds:.0f} s {compile_memory:.0f} MB"
    if code != 0:
        subprocess.call(["tail", "-n", "20", compile_log])
        return False, f"FAIL  {label}: iverilog failed ({figures}), see {compile_log}"

    # SIMULATE
    sim_log = os.path.join(out, "reset.log")
    code, sim_seconds, sim_memory = run(["vvp", "-n", image], sim_log)
    figures += f", vvp {sim_seconds:.0f} s {sim_memory:.0f} MB"
    with open(sim_log) as log:
        text = log.read()
    x_lines = [line for line in text.splitlines() if line.startswith("X: ")]
    passed = code == 0 and "GATE RESET PASSED" in text and not x_lines
    failed = code == 0 and "GATE RESET FAILED" in text and x_lines
    if not apply_reset:
        if failed:
            return True, f"PASS  {label} without reset: X seen on {len(x_lines)} outputs ({figures})"
        return False, f"FAIL  {label} without reset: the check saw no X ({figures}), see {sim_log}"
    if passed:
        return True, f"PASS  {label} ({name}): {len(controls)} outputs known for {args.cycles} cycles ({figures})"
    detail = "; ".join(x_lines[:4]) if x_lines else f"no verdict, see {sim_log}"
    return False, f"FAIL  {label} ({name}): {detail} ({figures})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True, help="top module of the netlist")
    parser.add_argument("--table", required=True, help="clock, reset and control outputs by module")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cycles", type=int, default=200, help="checked cycles after reset")
    parser.add_argument("--cells", required=True, help="folder of the platform's cell models")
    parser.add_argument("--units", action="store_true", help="each module below the top on its own")
    parser.add_argument("--with-top", action="store_true", help="with --units, check the top too")
    parser.add_argument("--max-cells", type=int, help="with --units, leave out larger modules")
    parser.add_argument("--no-reset", action="store_true", help="withhold reset, X must be seen")
    parser.add_argument("--summary", help="file that collects the result lines")
    parser.add_argument("models", nargs="*", help="further simulation models, such as macros")
    args = parser.parse_args()

    try:
        for tool in ("iverilog", "vvp"):
            if subprocess.call(["sh", "-c", f"command -v {tool} >/dev/null"]) != 0:
                raise CheckError(f"{tool} not found")
        if not os.path.isfile(args.netlist):
            raise CheckError(f"no netlist {args.netlist}")
        if not os.path.isdir(args.cells):
            raise CheckError(f"no cell models in {args.cells}")
        cells = sorted(
            os.path.join(args.cells, name)
            for name in os.listdir(args.cells)
            if "RVT" in name and name.endswith(".v")
        )
        cells.append(os.path.join(args.cells, "empty.v"))
        for path in cells + args.models:
            if not os.path.isfile(path):
                raise CheckError(f"missing model {path}")
        models = cells + [os.path.abspath(path) for path in args.models]

        results = []
        if args.units:
            paths = split_modules(args.netlist, os.path.join(args.out, "modules"))
            if args.top not in paths:
                raise CheckError(f"{args.netlist} has no module {args.top}")
            units = [module for module in paths if args.with_top or module != args.top]
            if not units:
                raise CheckError(f"{args.netlist} has no module below {args.top}")
            for module in units:
                files, cells = paths[module]
                out = os.path.join(args.out, os.path.splitext(os.path.basename(files[0]))[0])
                if args.max_cells and cells > args.max_cells:
                    label = module.lstrip("\\").split("$")[-1]
                    line = f"NOT RUN  {label}: {cells} cells, above --max-cells {args.max_cells}"
                    results.append((False, line))
                else:
                    results.append(check(module, files, args, models, out))
                print(results[-1][1], flush=True)
        else:
            netlist = [args.netlist]
            results.append(check(args.top, netlist, args, models, args.out, not args.no_reset))
            print(results[-1][1], flush=True)
    except CheckError as error:
        results = [(False, f"FAIL  {args.top}: {error}")]
        print(results[-1][1])

    if args.summary:
        with open(args.summary, "a") as summary:
            summary.write("".join(line + "\n" for _, line in results))
    failed = sum(1 for ok, _ in results if not ok)
    print(f"gate-reset {args.top}: {len(results)} checks, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
