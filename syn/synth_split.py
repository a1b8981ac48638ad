#!/usr/bin/env python3
# =============================================================================
# synth_split.py : splits an RTLIL design into balanced mapping jobs
# =============================================================================
"""Usage: synth_split.py DESIGN.il JOBS OUTPUT_PREFIX

The elaborated design has one module per instance. RAM wrappers over
MACRO_MIN_BITS, or over the size that the instance sets in the
pmt_macro_min_bits attribute of its array, become black boxes, and smaller
ones are mapped to flops.
Modules that are identical apart from source locations and instance names
are mapped once, and
OUTPUT_PREFIXalias.json names the module mapped in place of each one, and
instances refer to that module, so the mapped netlists link as one design.
Every mapped module goes to exactly one job. A job file also holds a black-box
copy of the ports of each module that its own modules instantiate.

OUTPUT_PREFIXrams.lib describes each RAM wrapper to static timing as a
registered macro: read data leaves RAM_DELAY after the clock edge and every
input is due RAM_DELAY before it. OUTPUT_PREFIXrams.lef gives OpenROAD an
abstract of the same macros, so the netlist links for buffering."""

import hashlib
import json
import re
import sys

PORT = re.compile(r"^  wire .*\b(input|output|inout) \d+ ")
CELL = re.compile(r"^  cell (\S+) ")
PER_INSTANCE = re.compile(r"^\s*attribute \\(src|hdlname) ")
AUTO_INDEX = re.compile(r"\$(\d+)(?!\d)")
PORT_FIELDS = re.compile(r"^  wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$")

MEM_PARAMETER = re.compile(r"^    parameter \\(WIDTH|SIZE) (\d+)$")
MIN_BITS_ATTRIBUTE = re.compile(r"^  attribute \\pmt_macro_min_bits (\d+)$")

# Arrays up to this size stay in flops in the layout
MACRO_MIN_BITS = 4096

# The fakeram7 macros have 218 ps clock to output and 50 ps setup at the slow
# corner; the rest covers the wrapper's tile select and decode
RAM_DELAY = 250


def array_bits(body):
    width = depth = 0
    for line in body:
        match = MEM_PARAMETER.match(line)
        if match:
            if match.group(1) == "WIDTH":
                width = int(match.group(2))
            else:
                depth = int(match.group(2))
    return width * depth


def macro_min_bits(body):
    for line in body:
        match = MIN_BITS_ATTRIBUTE.match(line)
        if match:
            return int(match.group(1))
    return MACRO_MIN_BITS


def read_modules(path):
    header = []
    modules = {}
    pending = []
    name = None
    body = []
    for line in open(path):
        if name is None:
            if line.startswith("attribute "):
                pending.append(line)
            elif line.startswith("module "):
                name = line.split()[1]
                body = pending + [line]
                pending = []
            elif line.startswith("autoidx"):
                header.append(line)
        else:
            body.append(line)
            if line == "end\n":
                modules[name] = body
                name = None
    return header, modules


def main():
    path, jobs, prefix = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    header, modules = read_modules(path)
    blackbox = {name for name, body in modules.items() if any(l.startswith("attribute \\blackbox") for l in body)}

    # RAM wrappers that the layout places on macros become black boxes, and
    # the smaller ones are mapped to flops as in the layout
    for name, body in list(modules.items()):
        if name.lstrip("\\").startswith(("pmt_ram_1r1w", "pmt_ram_sp")) and \
                array_bits(body) > macro_min_bits(body):
            modules[name] = ["attribute \\blackbox 1\n"] + [l for l in body if l.startswith("module ")] + \
                [l for l in body if PORT.match(l)] + ["end\n"]
            blackbox.add(name)

    # RAM wrappers become library cells, and OpenSTA looks up a cell whose name
    # holds brackets with the brackets escaped, so brackets are renamed away
    renamed = {name: name.replace("[", "_").replace("]", "_") for name in blackbox if "[" in name}
    for old_name, new_name in renamed.items():
        body = modules.pop(old_name)
        modules[new_name] = [f"module {new_name}\n" if l.startswith("module ") else l for l in body]
        blackbox = (blackbox - {old_name}) | {new_name}
    for body in modules.values():
        for index, line in enumerate(body):
            match = CELL.match(line)
            if match and match.group(1) in renamed:
                body[index] = line.replace(match.group(1), renamed[match.group(1)], 1)

    # Identical modules, found bottom-up with child types replaced by their keys
    keys = {}

    def key(name):
        if name not in keys:
            text = []
            order = {}

            # Automatic names are numbered per design, so they are renumbered
            # in order of first use within the module
            def renumber(match):
                return "$" + str(order.setdefault(match.group(1), len(order)))

            for line in modules[name]:
                if line.startswith("module ") or PER_INSTANCE.match(line):
                    continue
                match = CELL.match(line)
                if match and match.group(1) in modules:
                    line = line.replace(match.group(1), key(match.group(1)), 1)
                text.append(AUTO_INDEX.sub(renumber, line))
            keys[name] = hashlib.sha1("".join(text).encode()).hexdigest()
        return keys[name]

    representative = {}
    alias = {}
    for name in sorted(modules):
        alias[name] = representative.setdefault(key(name), name)
    rams = sorted(n for n in blackbox if n.lstrip("\\").startswith(("pmt_ram_1r1w", "pmt_ram_sp")))
    write_ram_liberty(f"{prefix}rams.lib", modules, rams)
    write_ram_lef(f"{prefix}rams.lef", modules, rams)
    with open(f"{prefix}alias.json", "w") as out:
        json.dump({name: rep for name, rep in alias.items() if name != rep}, out, indent=0)

    # Largest modules first, each onto the lightest job
    loads = [0] * jobs
    members = [[] for _ in range(jobs)]
    mapped = [n for n in modules if n not in blackbox and alias[n] == n]
    for name in sorted(mapped, key=lambda n: -len(modules[n])):
        job = loads.index(min(loads))
        loads[job] += len(modules[name])
        members[job].append(name)

    # Instances of identical modules point at the one that is mapped
    for name in mapped:
        for index, line in enumerate(modules[name]):
            match = CELL.match(line)
            if match and match.group(1) in modules:
                modules[name][index] = line.replace(match.group(1), alias[match.group(1)], 1)

    for job in range(jobs):
        own = set(members[job])
        used = set()
        for name in members[job]:
            for line in modules[name]:
                match = CELL.match(line)
                if match and match.group(1) in modules and match.group(1) not in own:
                    used.add(match.group(1))
        with open(f"{prefix}{job}.il", "w") as out:
            out.writelines(header)
            for name in members[job]:
                out.writelines(modules[name])
            for name in sorted(used):
                out.write("attribute \\blackbox 1\n")
                out.write(f"module {name}\n")
                out.writelines(l for l in modules[name] if PORT.match(l))
                out.write("end\n")


def write_ram_liberty(path, modules, names):
    timing = {
        "input": ('setup_rising', 'rise_constraint', 'fall_constraint'),
        "output": ('rising_edge', 'cell_rise', 'cell_fall'),
    }
    text = ["library (pmt_ram_wrappers) {", "  delay_model : table_lookup;", '  time_unit : "1ps";',
            "  capacitive_load_unit (1, ff);"]
    widths = set()
    cells = []
    for name in names:
        cells.append(f'  cell ("{name.lstrip(chr(92))}") {{')
        for line in modules[name]:
            match = PORT_FIELDS.match(line.rstrip("\n"))
            if not match:
                continue
            width, direction, port = int(match.group(1) or 1), match.group(2), match.group(3)
            if port == "clk":
                cells.append("    pin (clk) { direction : input; clock : true; capacitance : 1; }")
                continue
            kind, first, second = timing[direction]
            if width > 1:
                widths.add(width)
                group = f"bus ({port}) {{ bus_type : bus_{width};"
            else:
                group = f"pin ({port}) {{"
            cells.append(f"    {group} direction : {direction}; capacitance : 1;")
            cells.append(f'      timing () {{ related_pin : "clk"; timing_type : {kind};')
            cells.append(f'        {first} (scalar) {{ values ("{RAM_DELAY}"); }}')
            cells.append(f'        {second} (scalar) {{ values ("{RAM_DELAY}"); }}')
            if direction == "output":
                cells.append('        rise_transition (scalar) { values ("20"); }')
                cells.append('        fall_transition (scalar) { values ("20"); }')
            cells.append("      }")
            cells.append("    }")
        cells.append("  }")
    for width in sorted(widths):
        text.append(f"  type (bus_{width}) {{ base_type : array; data_type : bit; bit_width : {width};"
                    f" bit_from : {width - 1}; bit_to : 0; downto : true; }}")
    with open(path, "w") as out:
        out.write("\n".join(text + cells + ["}"]) + "\n")


def write_ram_lef(path, modules, names):
    # Pins carry no shapes, because nothing is placed
    text = ['VERSION 5.8 ;', 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;']
    for name in names:
        macro = name.lstrip(chr(92))
        text += [f"MACRO {macro}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", "  SIZE 10 BY 10 ;"]
        for line in modules[name]:
            match = PORT_FIELDS.match(line.rstrip("\n"))
            if not match:
                continue
            width, direction, port = int(match.group(1) or 1), match.group(2), match.group(3)
            bits = [f"{port}[{bit}]" for bit in range(width)] if width > 1 else [port]
            for pin in bits:
                text += [f"  PIN {pin}", f"    DIRECTION {direction.upper()} ;", "    USE SIGNAL ;",
                         f"  END {pin}"]
        text.append(f"END {macro}")
    text.append("END LIBRARY")
    with open(path, "w") as out:
        out.write("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
