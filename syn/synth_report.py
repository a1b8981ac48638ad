#!/usr/bin/env python3
# =============================================================================
# synth_report.py : cell, flop and RAM summary of a synthesis run
# =============================================================================
"""Usage: synth_report.py SIZE TOP MEMORIES_JSON ALIAS_JSON TIMING_LOG CELLS_JSON... > report.txt"""

import json
import os
import re
import sys
from collections import defaultdict

# Memory budget of the architecture plan, section "Compute, memory and latency
# budgets" (full size) and section "Configuration and build options" (reduced)
BUDGETS = {
    "full": [
        ("all RAM wrappers", "", 75e6),
        ("boxcar history", "u_box.u_history.u_history_ram.", 62e6),
        ("reorder pool", "u_rob.u_pool.", 4.9e6),
    ],
    "reduced": [
        ("boxcar history", "u_box.u_history.u_history_ram.", 1e6),
    ],
}

# Platform macros: name, words, bits, area in um2 (from the Liberty files)
REGFILES = [("fakeregfile_128x64", 128, 64, 275.188), ("fakeregfile_64x64", 64, 64, 229.324),
            ("fakeregfile_32x46", 32, 46, 82.413)]
ONE_PORT = [("fakeram7_128x64", 128, 64, 343.985), ("fakeram7_2048x39", 2048, 39, 3353.857),
            ("fakeram7_256x256", 256, 256, 2751.883), ("fakeram7_256x32", 256, 32, 343.985),
            ("fakeram7_256x34", 256, 34, 365.484), ("fakeram7_64x21", 64, 21, 56.435),
            ("fakeram7_64x25", 64, 25, 67.185), ("fakeram7_64x256", 64, 256, 1517.411),
            ("fakeram7_64x28", 64, 28, 75.247)]
MACRO_MIN_BITS = 4096

SECTIONS = ["1. Cells by unit", "2. Flops", "3. RAM wrapper instances", "4. RAM by unit",
            "5. Budget", "6. Macro tiling", "7. Arrays in flops outside the wrappers",
            "8. Timing by unit", "9. Worst paths by unit", "10. Cells after buffering",
            "11. Unregistered ports"]

# Cells outside the RAM macros, after buffering, that one unit may have at the
# reduced size so that it lays out on one machine
CELL_BUDGET = 50000

# Cells are timed without wires before placement, so every path must keep this
# share of its period as slack
MARGIN = 0.15

FLOP = re.compile(r"^(ASYNC_)?DFF|^\$_(S|AL|DFFSR)?DFF")
LATCH = re.compile(r"^D[HL]Lx|^\$_DLATCH")


def clean(name):
    return name[1:] if name.startswith("\\") else name


def param(cell, key):
    value = cell["parameters"][key]
    return int(value, 2) if isinstance(value, str) else int(value)


def tiling(width, depth, macros):
    best = None
    for name, words, bits, area in macros:
        tiles = -(-width // bits) * -(-depth // words)
        if best is None or tiles * area < best[2] - 1e-9:
            best = (name, tiles, tiles * area)
    return best


def main():
    size, top, memories_path, alias_path, timing_path = sys.argv[1:6]
    # A layout partition keeps its unit's module name
    title = os.environ.get("PMT_PARTITION") or top
    # A partition rooted at a submodule names its units from that root
    root = ""
    for line in open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "partitions.tsv")):
        fields = line.rstrip("\n").split("\t")
        if fields[0] == title and len(fields) == 4 and fields[1] != "-":
            root = fields[1] + "."
    memories = json.load(open(memories_path))["modules"]
    alias = {clean(k): clean(v) for k, v in json.load(open(alias_path)).items()}

    # Statistics of the unit jobs and the top-level job, merged
    stats = {}
    for cells_path in sys.argv[6:]:
        for name, body in json.load(open(cells_path))["modules"].items():
            if body.get("num_cells_by_type") or clean(name) not in stats:
                stats[clean(name)] = body

    # A module mapped once stands for every identical copy
    for name, representative in alias.items():
        if representative in stats and name not in stats:
            stats[name] = stats[representative]

    # Hierarchy roll-up from the top
    totals = {}

    def roll_up(module):
        if module in totals:
            return totals[module]
        cells = defaultdict(int)
        for cell_type, count in stats.get(module, {}).get("num_cells_by_type", {}).items():
            cell_type = clean(cell_type)
            if cell_type in stats:
                for sub_type, sub_count in roll_up(cell_type).items():
                    cells[sub_type] += count * sub_count
            else:
                cells[cell_type] += count
        totals[module] = cells
        return cells

    lines = []

    def section(title):
        lines.append("")
        lines.append(title)
        lines.append("-" * len(title))

    lines.append(f"Synthesis of {title}, {size} size, Yosys with ASAP7 RVT cells at the slow corner.")
    lines.append("Cells from the SIMPLE, INVBUF, AO, OA and SEQ Liberty groups, without the x1p and xp drive")
    lines.append("strengths, scan flops and clock gates. RAM wrappers (pmt_ram_1r1w, pmt_ram_sp) over 4,096")
    lines.append("bits, or over the smaller size that an instance sets, are black boxes and are not counted as")
    lines.append("cells. Smaller ones are mapped to flops, as in the layout.")

    # Cells and flops by unit
    section(SECTIONS[0])
    units = {}
    glue = defaultdict(int)
    for cell_type, count in stats.get(top, {}).get("num_cells_by_type", {}).items():
        cell_type = clean(cell_type)
        match = re.match(r"^(\w+)\$" + top + r"\.(\S+)$", cell_type)
        if match and cell_type in stats:
            name = match.group(2)
            units[name[len(root):] if root and name.startswith(root) else name] = roll_up(cell_type)
        else:
            glue[cell_type] += count
    units["(top level)"] = glue

    def is_ram(cell_type):
        return cell_type.startswith("pmt_ram_1r1w") or cell_type.startswith("pmt_ram_sp")

    def summary(cells):
        logic = sum(n for t, n in cells.items() if not is_ram(t))
        flops = sum(n for t, n in cells.items() if FLOP.search(t))
        latches = sum(n for t, n in cells.items() if LATCH.search(t))
        rams = sum(n for t, n in cells.items() if is_ram(t))
        return logic, flops, latches, rams

    lines.append(f"{'unit':<24}{'cells':>12}{'flops':>12}{'latches':>10}{'RAMs':>8}")
    grand = [0, 0, 0, 0]
    for unit in sorted(units):
        row = summary(units[unit])
        grand = [a + b for a, b in zip(grand, row)]
        lines.append(f"{unit:<24}{row[0]:>12,}{row[1]:>12,}{row[2]:>10,}{row[3]:>8,}")
    lines.append(f"{'total':<24}{grand[0]:>12,}{grand[1]:>12,}{grand[2]:>10,}{grand[3]:>8,}")

    section(SECTIONS[1])
    all_cells = roll_up(top)
    flop_types = {t: n for t, n in all_cells.items() if FLOP.search(t) or LATCH.search(t)}
    for cell_type in sorted(flop_types):
        lines.append(f"{cell_type:<32}{flop_types[cell_type]:>12,}")
    lines.append(f"{'total flops':<32}{grand[1]:>12,}")
    lines.append(f"{'total latches':<32}{grand[2]:>12,}")

    # RAM wrapper instances
    rams = []
    others = []
    for module, body in memories.items():
        module = clean(module)
        for cell in body.get("cells", {}).values():
            if cell["type"] != "$mem_v2":
                continue
            width = param(cell, "WIDTH")
            depth = param(cell, "SIZE")
            path = module.split("$", 1)[1] if "$" in module else module
            count = 1
            kind = module.split("$", 1)[0]
            # An instance may lower the size from which its array goes on macros
            min_bits = cell.get("attributes", {}).get("pmt_macro_min_bits", MACRO_MIN_BITS)
            min_bits = int(min_bits, 2) if isinstance(min_bits, str) else int(min_bits)
            if kind in ("pmt_ram_1r1w", "pmt_ram_sp") and width * depth > min_bits:
                rams.append((path, kind, width, depth, count))
            else:
                memid = cell["parameters"].get("MEMID", "?").lstrip("\\")
                others.append((path + "." + memid, width, depth, count))

    section(SECTIONS[2])
    lines.append("Bits include the SECDED check bits stored by pmt_ecc_ram.")
    lines.append(f"{'instance':<64}{'kind':>6}{'width':>7}{'depth':>8}{'bits':>12}")
    total_bits = 0
    per_unit = defaultdict(int)
    for path, kind, width, depth, count in sorted(rams):
        bits = width * depth * count
        total_bits += bits
        # Units under a generate block (g_coincidence.u_coi) keep its name
        parts = path.split(".")[1:] or [path]
        unit = ".".join(parts[:2]) if parts[0].startswith("g_") and len(parts) > 1 else parts[0]
        per_unit[unit] += bits
        short = "1r1w" if kind == "pmt_ram_1r1w" else "sp"
        lines.append(f"{path.removeprefix(top + '.'):<64}{short:>6}{width:>7}{depth:>8}{bits:>12,}")
    if not rams:
        lines.append("none found")
    lines.append(f"{'total':<64}{'':>6}{'':>7}{'':>8}{total_bits:>12,}")

    section(SECTIONS[3])
    lines.append(f"{'unit':<24}{'bits':>14}{'Mbit':>10}")
    for unit in sorted(per_unit):
        lines.append(f"{unit:<24}{per_unit[unit]:>14,}{per_unit[unit] / 1e6:>10.3f}")
    lines.append(f"{'total':<24}{total_bits:>14,}{total_bits / 1e6:>10.3f}")

    section(SECTIONS[4])
    lines.append("Mbit here is 10^6 bits.")
    lines.append(f"{'item':<24}{'measured Mbit':>16}{'plan Mbit':>12}{'ratio':>8}")
    # A unit synthesized on its own is checked against its own items only
    instance = "u_" + top.removeprefix("pmt_") + "."
    for label, prefix, budget in BUDGETS[size]:
        if top != "pmt_top":
            if not prefix.startswith(instance):
                continue
            prefix = prefix.removeprefix(instance)
        bits = sum(w * d * c for p, _, w, d, c in rams if (top + "." + prefix) in p + "." or prefix == "")
        lines.append(f"{label:<24}{bits / 1e6:>16.3f}{budget / 1e6:>12.3f}{bits / budget:>8.2f}")

    section(SECTIONS[5])
    lines.append("Arrays on macros with PMT_USE_MACROS. 1R1W arrays use fakeregfile tiles (the")
    lines.append("wrapper's rule); the fakeram7 column shows the one-port tiling a 1R1W array cannot use")
    lines.append("without read/write conflicts, for comparison. Areas in um2 from the Liberty files.")
    lines.append(f"{'shape (depth x width)':<22}{'count':>6}  {'macro used':<20}{'tiles':>8}{'area':>12}"
                 f"  {'one-port alternative':<20}{'tiles':>8}{'area':>12}")
    shapes = defaultdict(int)
    kinds = {}
    for path, kind, width, depth, count in rams:
        shapes[(depth, width, kind)] += count
    sums = [0, 0.0, 0, 0.0]
    for (depth, width, kind), count in sorted(shapes.items()):
        used = tiling(width, depth, REGFILES if kind == "pmt_ram_1r1w" else ONE_PORT)
        alternative = tiling(width, depth, ONE_PORT)
        sums = [sums[0] + used[1] * count, sums[1] + used[2] * count,
                sums[2] + alternative[1] * count, sums[3] + alternative[2] * count]
        lines.append(f"{f'{depth} x {width}':<22}{count:>6}  {used[0]:<20}{used[1] * count:>8,}{used[2] * count:>12,.0f}"
                     f"  {alternative[0]:<20}{alternative[1] * count:>8,}{alternative[2] * count:>12,.0f}")
    lines.append(f"{'total':<22}{'':>6}  {'':<20}{sums[0]:>8,}{sums[1]:>12,.0f}"
                 f"  {'':<20}{sums[2]:>8,}{sums[3]:>12,.0f}")

    section(SECTIONS[6])
    lines.append("Arrays of 1,024 bits or more that are mapped to flops, including ROMs and RAM wrappers up")
    lines.append("to 4,096 bits. Those marked * exceed the 4,096-bit memory limit of the layout flow.")
    lines.append(f"{'array':<72}{'width':>7}{'depth':>8}{'bits':>10}")
    small = [0, 0]
    for path, width, depth, count in sorted(others):
        bits = width * depth * count
        if bits < 1024:
            small = [small[0] + count, small[1] + bits]
            continue
        mark = " *" if width * depth > MACRO_MIN_BITS else ""
        lines.append(f"{path.removeprefix(top + '.'):<72}{width:>7}{depth:>8}{bits:>10,}{mark}")
    lines.append(f"{f'{small[0]} smaller arrays':<72}{'':>7}{'':>8}{small[1]:>10,}")

    # Timing, worst paths first within each unit
    timing_text = open(timing_path).read()
    paths = defaultdict(list)
    problems = []
    fanout = {}
    buffered = {}
    ports = []
    reported = None
    for line in timing_text.splitlines():
        if line.startswith("REPORT "):
            reported = line.split()[1].replace("(top_level)", "(top level)")
            fanout[reported] = 0
            continue
        if line.startswith("END_REPORT"):
            reported = None
            continue
        if reported:
            match = re.match(r"^\s+(\d+)\s+-?\d+\s+-?\d+ [\^v] ", line)
            if match:
                fanout[reported] = max(fanout[reported], int(match.group(1)))
            continue
        if line.startswith("PORT "):
            fields = line.split()
            if len(fields) != 4:
                problems.append(f"unparsed port line: {line}")
                continue
            ports.append((re.sub(r"\[\d+\]$", "", fields[1]), fields[2], fields[3]))
        elif line.startswith("CELLS "):
            fields = line.split()
            if len(fields) != 4:
                problems.append(f"unparsed cell count: {line}")
                continue
            buffered[fields[1].replace("(top_level)", "(top level)")] = (int(fields[2]), int(fields[3]))
        elif line.startswith("PATH "):
            fields = line.split()
            if len(fields) != 7:
                problems.append(f"unparsed timing line: {line}")
                continue
            unit = fields[1].replace("(top_level)", "(top level)")
            paths[unit].append((float(fields[2]), float(fields[3]), int(fields[4]), fields[5], fields[6]))
        elif "not found" in line and "module" in line:
            problems.append(f"unlinked module: {line}")
        elif line.startswith("Error") or "Error:" in line or "[ERROR" in line:
            problems.append(f"timing error: {line}")
    if "DONE" not in timing_text.splitlines():
        problems.append("the timing run did not finish")
    if "BUFFERED" not in timing_text.splitlines():
        problems.append("the buffering step did not run")
    buffers = sum(int(n) for n in re.findall(r"Inserted (\d+) buffers", timing_text))
    resources = re.search(r"^RESOURCES ([\d.]+) s (\d+) KB", timing_text, re.M)
    if not resources:
        problems.append("no run time of the timing step")

    section(SECTIONS[7])
    lines.append("OpenROAD, setup at the slow corner with the project's SDC, cells without wires. Because")
    lines.append(f"no wire is timed, a path meets only with at least {MARGIN:.0%} of its period as slack (375 ps")
    lines.append("at 2,500 ps, 384 ps at 2,560 ps). Before the check, repair_design -pre_placement buffers")
    lines.append("every net to a fanout of 20 and the library slew limits, as the layout flow does after")
    lines.append("placement. Paths from reset_n and mac_reset_n are left out, because the reset trees are")
    lines.append("only meaningful once placed. RAM wrappers are timed as registered macros, with read data")
    lines.append("250 ps after the clock edge and inputs due 250 ps before it. Every path belongs to the unit")
    lines.append("of its endpoint, and the largest fanout on its worst path is shown. Logic levels count")
    lines.append("every cell on the path, inserted buffers included.")
    if resources:
        lines.append(f"Buffers inserted: {buffers:,}. Buffering and timing took {float(resources.group(1)) / 60:.1f}"
                     f" minutes in {int(resources.group(2)) / 2**20:.1f} GB.")
    lines.append(f"{'unit':<24}{'slack ps':>10}{'needed':>8}{'levels':>8}{'fanout':>8}{'cells':>12}{'flops':>10}"
                 f"{'RAM bits':>14}  status")
    misses = []
    for unit in sorted(set(units) | set(paths)):
        cells = summary(units.get(unit, {}))
        bits = per_unit.get(unit, 0)
        if not paths.get(unit):
            if cells[1] or bits:
                problems.append(f"no timed path ends in {unit}")
            lines.append(f"{unit:<24}{'-':>10}{'-':>8}{'-':>8}{'-':>8}{cells[0]:>12,}{cells[1]:>10,}{bits:>14,}"
                         "  no endpoint")
            continue
        slack, period, levels, _, _ = paths[unit][0]
        needed = MARGIN * period
        status = "met" if slack >= needed else "MISSED"
        if status == "MISSED":
            misses.append(unit)
        if unit not in fanout:
            problems.append(f"no full report of the worst path of {unit}")
        lines.append(f"{unit:<24}{slack:>10.0f}{needed:>8.0f}{levels:>8}{fanout.get(unit, 0):>8}{cells[0]:>12,}"
                     f"{cells[1]:>10,}{bits:>14,}  {status}")

    section(SECTIONS[8])
    lines.append("The worst paths that end in each unit, with their logic levels.")
    for unit in sorted(paths):
        for slack, period, levels, start, end in paths[unit]:
            lines.append(f"{unit:<12}{slack:>8.0f} ps{levels:>4} levels  {start}")
            lines.append(f"{'':<12}{'':>11}{'':>11}  -> {end}")
    section(SECTIONS[9])
    over = []
    if not buffered:
        problems.append("no cell count after buffering")
    if top == "pmt_top":
        lines.append("Leaf cells after repair_design by unit, RAM wrappers left out. The inserted buffers")
        lines.append("are named within the hierarchy of the net they drive. The budget of a unit is checked by")
        lines.append("make synth-unit against its own port budget.")
        lines.append(f"{'unit':<24}{'cells':>12}{'flops':>10}")
        for unit in sorted(buffered):
            lines.append(f"{unit:<24}{buffered[unit][0]:>12,}{buffered[unit][1]:>10,}")
    else:
        cells = sum(count for count, _ in buffered.values())
        flops = sum(count for _, count in buffered.values())
        worst = min((p[0] for unit_paths in paths.values() for p in unit_paths), default=None)
        if worst is None:
            problems.append(f"no timed path in {top}")
        budget = "-"
        if size == "reduced":
            budget = "within" if cells <= CELL_BUDGET else "OVER"
            if budget == "OVER":
                over.append(title)
        needed = MARGIN * 2500
        lines.append(f"Leaf cells of {title} after repair_design, RAM wrappers left out, against the budget of")
        lines.append(f"{CELL_BUDGET:,} cells at the reduced size. Memory bits are those in RAM wrappers, check bits")
        lines.append(f"included. The worst slack is that of every path in the unit, with {needed:.0f} ps needed.")
        lines.append(f"{'unit':<18}{'size':<9}{'cells':>10}{'budget':>8}{'flops':>9}{'memory bits':>13}"
                     f"{'worst slack ps':>16}")
        slack_text = f"{worst:.0f}" if worst is not None else "-"
        lines.append(f"{title:<18}{size:<9}{cells:>10,}{budget:>8}{flops:>9,}{total_bits:>13,}{slack_text:>16}")

    section(SECTIONS[10])
    if top == "pmt_top":
        lines.append("Ports are classed in the runs of single units (make synth-unit).")
    else:
        if not ports:
            problems.append(f"no port of {top} classed")
        lines.append("Port bits of the unit that are not registered, looking through buffers and inverters. An")
        lines.append("output is registered when a flop or RAM wrapper drives it. An input is registered when it")
        lines.append("reaches only flop or RAM wrapper inputs through at most one gate (load enable or reset).")
        lines.append("Other outputs are decoded (logic on flops only), from_input (an input port in the cone)")
        lines.append("or feedthrough (buffers only), and other inputs combinational or to_output.")
        lines.append("A signal between units must be registered on at least one side.")
        groups = defaultdict(lambda: defaultdict(int))
        for name, direction, kind in ports:
            groups[(name, direction)][kind] += 1
        registered = sum(1 for _, _, kind in ports if kind in ("registered", "constant", "unconnected"))
        lines.append(f"{len(ports):,} port bits classed, {registered:,} registered, constant or unconnected.")
        lines.append(f"{'port':<40}{'direction':<11}{'bits':>6}  {'class'}")
        for (name, direction), kinds in sorted(groups.items()):
            for kind, count in sorted(kinds.items()):
                if kind in ("registered", "constant", "unconnected"):
                    continue
                lines.append(f"{name:<40}{direction:<11}{count:>6}  {kind}")

    lines.append("")
    if over:
        lines.append(f"Cells OVER the {CELL_BUDGET:,}-cell budget in: {', '.join(over)}")
    if misses:
        lines.append(f"Timing MISSED the {MARGIN:.0%} margin in: {', '.join(misses)}")
    elif problems:
        lines.append("Timing is incomplete: " + "; ".join(problems[:3]))
    else:
        lines.append(f"Timing met the {MARGIN:.0%} margin in every unit.")
    if problems:
        sys.stderr.write("synth_report: " + "\n".join(problems[:10]) + "\n")

    # Submodules without statistics were not mapped
    unmapped = sorted(t for t in all_cells if "$" + top in t and not is_ram(t))

    text = "\n".join(lines) + "\n"
    missing = [title for title in SECTIONS if title not in text]
    if missing or unmapped or problems or misses or over or grand[0] == 0 or (top == "pmt_top" and not rams):
        sys.stderr.write(f"synth_report: missing sections {missing}, unmapped modules {unmapped[:5]},"
                         f" timing misses {misses}, cells over budget {over}, or no cells found\n")
        sys.stdout.write(text)
        sys.exit(1)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
