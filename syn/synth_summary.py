#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : unit table at both sizes and unit boundary check
# =============================================================================
"""Usage: synth_summary.py SYNTH_DIR UNIT... > summary.txt

Reads the pmt_top reports of SYNTH_DIR/full and SYNTH_DIR/reduced, the
single-unit runs SYNTH_DIR/UNIT_reduced and the unit connections of
SYNTH_DIR/reduced/top.json."""

import json
import re
import sys
from collections import defaultdict

REGISTERED = ("registered", "constant", "unconnected")


def section(text, title):
    match = re.search(r"^" + re.escape(title) + r"\n-+\n(.*?)(?=\n\d+\. |\Z)", text, re.S | re.M)
    return match.group(1).splitlines() if match else None


def main():
    directory, units = sys.argv[1], sys.argv[2:]
    problems = []
    lines = []

    # -------------------------------------------------------------------------
    # Units in pmt_top at both sizes
    # -------------------------------------------------------------------------
    top_rows = {}
    for size in ("full", "reduced"):
        try:
            text = open(f"{directory}/{size}/report.txt").read()
        except OSError:
            problems.append(f"no pmt_top report at the {size} size")
            continue
        rows = section(text, "8. Timing by unit")
        if rows is None:
            problems.append(f"no timing section at the {size} size")
            continue
        for row in rows:
            fields = row.split()
            if len(fields) == 9 and fields[0].startswith(("u_", "g_")):
                unit = "pmt_" + fields[0].rsplit("u_", 1)[1]
                slack = float(fields[1])
                needed = float(fields[2])
                cells, flops, bits = (int(field.replace(",", "")) for field in fields[5:8])
                top_rows[(unit, size)] = (cells, flops, bits, slack, needed, fields[8])

    # Single-unit runs at the reduced size
    unit_rows = {}
    for unit in units:
        try:
            text = open(f"{directory}/{unit}_reduced/report.txt").read()
        except OSError:
            problems.append(f"no single-unit report of {unit}")
            continue
        rows = section(text, "10. Cells after buffering") or []
        for row in rows:
            fields = row.split()
            if len(fields) == 7 and fields[0] == unit:
                unit_rows[unit] = (int(fields[2].replace(",", "")), fields[3], fields[6])
        if unit not in unit_rows:
            problems.append(f"no cell count in the single-unit report of {unit}")

    lines.append("Units of pmt_top at both sizes")
    lines.append("------------------------------")
    lines.append("Cells and flops from Yosys before buffering, memory bits in RAM wrappers with check bits,")
    lines.append("worst setup slack at the slow corner (375 ps needed). The last columns come from make")
    lines.append("synth-unit at the reduced size, with the buffers of repair_design and the 50,000-cell budget.")
    lines.append(f"{'unit':<10}{'size':<9}{'cells':>11}{'flops':>9}{'memory bits':>13}{'slack ps':>10}  {'timing':<8}"
                 f"{'buffered':>10}  {'budget'}")
    over = []
    for unit in units:
        for size in ("reduced", "full"):
            row = top_rows.get((unit, size))
            if row is None:
                problems.append(f"{unit} missing from the pmt_top report at the {size} size")
                continue
            cells, flops, bits, slack, needed, status = row
            buffered, budget = "", ""
            if size == "reduced" and unit in unit_rows:
                buffered = f"{unit_rows[unit][0]:,}"
                budget = unit_rows[unit][1]
                if budget != "within":
                    over.append(unit)
            lines.append(f"{unit:<10}{size:<9}{cells:>11,}{flops:>9,}{bits:>13,}{slack:>10.0f}  {status:<8}"
                         f"{buffered:>10}  {budget}")

    # -------------------------------------------------------------------------
    # Unit boundary
    # -------------------------------------------------------------------------
    classes = {}
    for unit in units:
        try:
            log = open(f"{directory}/{unit}_reduced/timing.log").read()
        except OSError:
            continue
        for line in log.splitlines():
            fields = line.split()
            if fields and fields[0] == "PORT" and len(fields) == 4:
                classes[(unit, fields[1])] = fields[3]
        if not any(key[0] == unit for key in classes):
            problems.append(f"no port classes of {unit}")

    try:
        top = json.load(open(f"{directory}/reduced/top.json"))["modules"]["pmt_top"]
    except (OSError, KeyError, ValueError):
        problems.append("no unit connections of pmt_top")
        top = {"cells": {}}

    # Bits driven by unit outputs, and the top-level cells between units
    driven = {}
    loads = defaultdict(list)
    glue = defaultdict(set)
    for name, cell in top["cells"].items():
        unit = cell["type"].split("$", 1)[0] if "$pmt_top." in cell["type"] else None
        inputs = []
        outputs = []
        for port, bits in cell["connections"].items():
            direction = cell["port_directions"].get(port)
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    continue
                label = port if len(bits) == 1 else f"{port}[{index}]"
                if direction == "output":
                    outputs.append(bit)
                    if unit:
                        driven[bit] = (unit, label)
                else:
                    inputs.append(bit)
                    if unit:
                        loads[bit].append((unit, label))
        if unit is None:
            for bit in inputs:
                glue[bit].update(outputs)

    def receivers(bit, seen):
        found = [(unit, label, bool(seen)) for unit, label in loads.get(bit, [])]
        for next_bit in glue.get(bit, ()):
            if next_bit not in seen:
                found += receivers(next_bit, seen | {next_bit})
        return found

    groups = defaultdict(lambda: [0, 0, False])
    for bit, (source, source_label) in driven.items():
        for sink, sink_label, through_glue in receivers(bit, frozenset()):
            source_class = classes.get((source, source_label))
            sink_class = classes.get((sink, sink_label))
            if source_class is None or sink_class is None:
                if source in units and sink in units:
                    missing = source_label if source_class is None else sink_label
                    problems.append(f"no class for {missing}")
                continue
            key = (source, re.sub(r"\[\d+\]$", "", source_label), sink, re.sub(r"\[\d+\]$", "", sink_label))
            groups[key][1] += 1
            groups[key][2] |= through_glue
            if source_class not in REGISTERED and sink_class not in REGISTERED:
                groups[key][0] += 1

    lines.append("")
    lines.append("Unit boundary")
    lines.append("-------------")
    lines.append("Signals between units whose bits are combinational on both sides, so that neither unit can")
    lines.append("keep to its share of the boundary budget (40 % driving, 60 % receiving). Classes from make")
    lines.append("synth-unit. A mark (*) shows top-level gates between the units.")
    lines.append(f"{'driving unit':<13}{'output':<28}{'receiving unit':<15}{'input':<28}{'bits':>11}")
    flagged = 0
    for (source, source_port, sink, sink_port), (bad, total, through_glue) in sorted(groups.items()):
        if bad:
            flagged += 1
            mark = " *" if through_glue else ""
            lines.append(f"{source:<13}{source_port:<28}{sink:<15}{sink_port:<28}{f'{bad}/{total}':>11}{mark}")
    if not flagged:
        lines.append("none")
    if not groups:
        problems.append("no unit-to-unit connection classed")

    lines.append("")
    if over:
        lines.append(f"Cells OVER the 50,000-cell budget in: {', '.join(over)}")
    if flagged:
        lines.append(f"{flagged} unit-to-unit signals are not registered on either side")
    for problem in problems[:20]:
        lines.append(f"FAIL: {problem}")
    print("\n".join(lines))
    sys.exit(1 if over or flagged or problems else 0)


if __name__ == "__main__":
    main()
