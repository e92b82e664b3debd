#!/usr/bin/env python3
"""Write a stand-in for one RTL unit that holds the unit's module from a synthesized netlist.

The stand-in keeps the RTL header, so that the RTL top instantiates it with its own parameters,
and connects every port by name to the netlist module, whose ports are the flattened RTL ports.
It also writes files.f, with the stand-in and the netlist modules it needs."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from reset_check import CheckError, read_ports, split_modules, unit_type  # noqa: E402


def rtl_header(path, unit):
    """Returns the lines of the RTL module header, from 'module' to the end of the port list."""
    lines = []
    with open(path) as text:
        for line in text:
            if not lines and not re.match(rf"^module\s+{unit}\b", line):
                continue
            lines.append(line.rstrip("\n"))
            if re.match(r"^\);", line):
                return lines
    raise CheckError(f"{path}: no header of module {unit}")


def header_ports(header):
    """Port names of an RTL header with one port a line."""
    names = []
    for line in header:
        match = re.match(r"^\s*(?:input|output|inout)\b.*?(\w+)\s*,?\s*$", line.split("//")[0])
        if match:
            names.append(match.group(1))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="netlist with one instance of the unit")
    parser.add_argument("--unit", required=True, help="RTL module name")
    parser.add_argument("--rtl", required=True, help="RTL file of the unit")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    try:
        modules = split_modules(args.netlist, os.path.join(args.out, "modules"))
        matches = [name for name in modules if unit_type(name) == args.unit]
        if len(matches) != 1:
            raise CheckError(f"{args.netlist} has {len(matches)} instances of {args.unit}, not one")
        module = matches[0]
        files, cells = modules[module]
        header = rtl_header(args.rtl, args.unit)
        ports = read_ports(files[0], module)

        # A port missing on either side would leave an RTL output undriven or connect to an
        # implicit net, both silently in a Verilator run.
        rtl_names = header_ports(header)
        netlist_names = [name for _, _, name in ports]
        only_rtl = [name for name in rtl_names if name not in netlist_names]
        only_netlist = [name for name in netlist_names if name not in rtl_names]
        if only_rtl or only_netlist:
            raise CheckError(f"the ports of {args.unit} differ, only in {args.rtl}: "
                             f"{' '.join(only_rtl) or 'none'}, only in the netlist: "
                             f"{' '.join(only_netlist) or 'none'}")
    except CheckError as error:
        print(f"unit-shim: {error}", file=sys.stderr)
        sys.exit(1)

    connections = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    lines = [f"// Stand-in for {args.unit} holding its synthesized netlist."] + header + [
        "",
        f"  {module} u_netlist (",
        connections,
        "  );",
        "",
        "endmodule",
    ]
    shim = os.path.join(args.out, f"{args.unit}.sv")
    with open(shim, "w") as text:
        text.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "files.f"), "w") as text:
        text.write("".join(os.path.abspath(path) + "\n" for path in [shim] + files))
    print(f"unit-shim: {args.unit} is {module.lstrip(chr(92))}, {cells} cells")


if __name__ == "__main__":
    main()
