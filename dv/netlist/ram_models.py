#!/usr/bin/env python3
# =============================================================================
# ram_models.py : RAM wrapper models for a synthesized unit netlist
# =============================================================================
"""Usage: ram_models.py DESIGN.il NETLIST.v > RAMS.v

make synth-unit leaves the RAM wrappers that the layout places on macros as
black boxes named after their instance. Each one that the netlist uses gets a
module of that name holding the RAM wrapper's RTL. Black boxes with the same
ports are mapped as one, so the depth is the whole address range, which holds
every array that shares the name."""

import re
import sys

MODULE = re.compile(r"^module \\((pmt_ram_1r1w|pmt_ram_sp)\$\S+)$")
PORT = re.compile(r"^  wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$")


def read_rams(path):
    rams = {}
    name = None
    with open(path) as design:
        for line in design:
            line = line.rstrip("\n")
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                rams[name] = {"wrapper": match.group(2), "ports": []}
            elif line == "end" and name:
                name = None
            elif name:
                port = PORT.match(line)
                if port:
                    rams[name]["ports"].append((port.group(2), int(port.group(1) or 1), port.group(3)))
    return rams


def main():
    design, netlist = sys.argv[1], sys.argv[2]
    rams = read_rams(design)
    with open(netlist) as text:
        used = set(re.findall(r"\\?((?:pmt_ram_1r1w|pmt_ram_sp)\$\S+)", text.read()))
    missing = sorted(n for n in used if n.replace("[", "_").replace("]", "_") not in
                     {r.replace("[", "_").replace("]", "_") for r in rams})
    if missing:
        sys.exit(f"no array found for {' '.join(missing)}")

    for name, ram in sorted(rams.items()):
        cell = name.replace("[", "_").replace("]", "_")
        if cell not in used:
            continue
        widths = {p: w for _, w, p in ram["ports"]}
        if "write_data" not in widths or not {"address", "read_address"} & set(widths):
            sys.exit(f"unknown ports on {name}")
        depth = 2 ** widths.get("read_address", widths.get("address"))
        ports = ",\n".join(f"    {d} logic [{w - 1}:0] {p}" if w > 1 else f"    {d} logic {p}"
                           for d, w, p in ram["ports"])
        connections = ",\n".join(f"      .{p}({p})" for _, _, p in ram["ports"])
        print(f"module \\{cell} (\n{ports}\n);\n"
              f"  {ram['wrapper']} #(\n      .WIDTH({widths['write_data']}),\n      .DEPTH({depth})\n"
              f"  ) u_ram (\n{connections}\n  );\nendmodule\n")


if __name__ == "__main__":
    main()
