#!/usr/bin/env python3
# =============================================================================
# report.py : merged coverage per unit and cover points
# =============================================================================
"""Merges the coverage files of the passing tests with verilator_coverage and
checks lines, branches and cover points against the targets."""

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

TARGET = 90.0
UNITS = ["ing", "rob", "nrm", "mem", "sb1", "sb2", "box", "cnd", "coi", "dma", "csr", "common", "top"]

# Verilator gives if/else pairs and conditional operators the branch type, and
# elsif and case arms the line type, so the arms are taken from both
ARMS = ("if", "else", "elsif", "case")

POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
# Rows of KIND, WHERE, TEXT and REASON, separated by tabs:
#   path      rtl/DIR/   -            every point of the files under DIR
#   line      FILE       SOURCE TEXT  every line of FILE whose text (stripped) is TEXT
#   function  FILE       SOURCE TEXT  from each such line to its endfunction
#   cover     GROUP.POINT.BIN  -      one cover bin
#   test      TEST      -            a test built without coverage
def read_exclusions(path):
    rows = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or fields[0] not in ("path", "line", "function", "cover", "test") or not fields[3].strip():
            fail(f"{path}:{number}: unparsed exclusion row (kind, where, text, reason)")
        rows.append({"kind": fields[0], "where": fields[1], "text": fields[2].strip(),
                     "reason": fields[3].strip(), "row": number, "used": 0})
    return rows


def excluded_lines(rows):
    lines = collections.defaultdict(set)
    for row in rows:
        if row["kind"] not in ("line", "function"):
            continue
        source = Path(row["where"])
        if not source.is_file():
            fail(f"exclusion row {row['row']}: no file {row['where']}")
        inside = False
        for number, text in enumerate(source.read_text().splitlines(), 1):
            if text.strip() == row["text"]:
                inside = row["kind"] == "function"
                lines[row["where"]].add(number)
                row["used"] += 1
            elif inside:
                lines[row["where"]].add(number)
                inside = text.strip() != "endfunction"
    return lines


# -----------------------------------------------------------------------------
# Merge and parse
# -----------------------------------------------------------------------------
def merge(tests, build, rows):
    uncovered = {row["where"]: row for row in rows if row["kind"] == "test"}
    files = []
    for test in tests:
        if test in uncovered:
            uncovered[test]["used"] += 1
            print(f"coverage: {test} is built without coverage, so it gives no coverage file")
            continue
        result = build / "test" / test / "result"
        data = build / "test" / test / "coverage.dat"
        if not result.is_file():
            fail(f"{test} has no result")
        if result.read_text().strip() != "PASS":
            print(f"coverage: {test} did not pass, so its coverage is left out")
            continue
        if not data.is_file():
            fail(f"{test} passed without a coverage file {data}")
        files.append(str(data))
    if not files:
        fail("no coverage file to merge")
    merged = build / "coverage" / "merged.dat"
    merged.parent.mkdir(parents=True, exist_ok=True)
    status = subprocess.run(["verilator_coverage", "--write", str(merged)] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if status.returncode != 0 or not merged.is_file():
        fail(f"verilator_coverage merge failed:\n{status.stdout}")
    return merged, len(files)


def source_lines(spans, line):
    lines = set()
    for span in (spans or line).split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged):
    points = []
    for number, text in enumerate(merged.read_text().splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(text)
        if not match:
            fail(f"{merged}:{number}: unparsed line")
        fields = dict(FIELD.findall(match.group(1)))
        if "t" not in fields or "f" not in fields or "l" not in fields:
            fail(f"{merged}:{number}: point without type, file or line")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


# -----------------------------------------------------------------------------
# Lines and branches per unit
# -----------------------------------------------------------------------------
def unit_of(path):
    parts = path.split("/")
    if len(parts) < 3 or parts[0] != "rtl" or parts[1] not in UNITS:
        return None
    return parts[1]


def code_coverage(points, rows, lines_out):
    path_rows = [row for row in rows if row["kind"] == "path"]
    # Line hits are the largest count of any point whose statements lie on
    # the line; arms are kept apart by file, line, column and kind
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    for point in points:
        if point["t"] not in ("line", "branch") or not point["f"].startswith("rtl/"):
            continue
        skip = False
        for row in path_rows:
            if point["f"].startswith(row["where"]):
                row["used"] += 1
                skip = True
        if skip:
            continue
        if unit_of(point["f"]) is None:
            fail(f"no unit for {point['f']}")
        for line in source_lines(point.get("S"), point["l"]):
            if line in lines_out[point["f"]]:
                continue
            key = (point["f"], line)
            line_hits[key] = max(line_hits[key], point["count"])
        arm = point["t"] == "branch" or point.get("o") in ARMS
        if arm and int(point["l"]) not in lines_out[point["f"]]:
            key = (point["f"], int(point["l"]), point.get("n", ""), point.get("o", ""))
            branch_hits[key] += point["count"]
    return line_hits, branch_hits


def tally(hits):
    totals = collections.defaultdict(lambda: [0, 0])
    holes = collections.defaultdict(list)
    for key, count in sorted(hits.items()):
        unit = unit_of(key[0])
        totals[unit][1] += 1
        if count > 0:
            totals[unit][0] += 1
        else:
            holes[unit].append(key)
    return totals, holes


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("tests", nargs="+")
    options = parser.parse_args()
    build = Path(options.build)

    rows = read_exclusions(options.exclusions)
    lines_out = excluded_lines(rows)
    merged, merged_files = merge(options.tests, build, rows)
    points = read_points(merged)

    line_hits, branch_hits = code_coverage(points, rows, lines_out)
    lines, line_holes = tally(line_hits)
    branches, branch_holes = tally(branch_hits)

    failures = 0
    print(f"coverage: {merged_files} coverage files merged into {merged}")
    print(f"{'Unit':<10} {'Lines':>13} {'%':>6}   {'Branches':>13} {'%':>6}")
    for unit in UNITS:
        if unit not in lines and unit not in branches:
            continue
        line_hit, line_total = lines[unit]
        branch_hit, branch_total = branches[unit]
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        short = line_percent < TARGET or branch_percent < TARGET
        failures += short
        name = unit if unit == "common" else f"pmt_{unit}"
        print(f"{name:<10} {line_hit:>6}/{line_total:<6} {line_percent:>6.1f}   "
              f"{branch_hit:>6}/{branch_total:<6} {branch_percent:>6.1f}{'   under 90 %' if short else ''}")
    all_lines = [sum(values) for values in zip(*lines.values())]
    all_branches = [sum(values) for values in zip(*branches.values())]
    print(f"{'all':<10} {all_lines[0]:>6}/{all_lines[1]:<6} {percent(*all_lines):>6.1f}   "
          f"{all_branches[0]:>6}/{all_branches[1]:<6} {percent(*all_branches):>6.1f}")

    # Holes, one line per uncovered source line or branch arm
    holes = build / "coverage" / "holes.txt"
    with holes.open("w") as out:
        for unit in UNITS:
            for path, line in line_holes.get(unit, []):
                out.write(f"{unit}\tline\t{path}:{line}\n")
            for path, line, column, arm in branch_holes.get(unit, []):
                out.write(f"{unit}\tbranch\t{path}:{line}:{column}\t{arm}\n")
    print(f"coverage: uncovered lines and branches listed in {holes}")

    # Cover points of the top-level testbench
    bins = collections.defaultdict(int)
    for point in points:
        if point["t"] == "covergroup":
            bins[point["h"]] += point["count"]
    if not bins:
        fail("no cover point in the merged data")
    cover_rows = {row["where"]: row for row in rows if row["kind"] == "cover"}
    missed = 0
    print(f"{'Cover point':<60} {'Hits':>8}")
    for name, count in sorted(bins.items()):
        note = ""
        if count == 0:
            if name in cover_rows:
                cover_rows[name]["used"] += 1
                note = "   excluded"
            else:
                missed += 1
                note = "   MISSED"
        print(f"{name:<60} {count:>8}{note}")
    hit = sum(1 for count in bins.values() if count > 0)
    print(f"coverage: {hit} of {len(bins)} cover points hit, {missed} missed without an exclusion")

    # An exclusion that matches nothing is out of date
    stale = [row for row in rows if row["used"] == 0]
    for row in stale:
        print(f"coverage: exclusion row {row['row']} ({row['kind']} {row['where']}) matches nothing")

    print(f"coverage: {failures} units under 90 %, {missed} cover points missed, {len(stale)} stale exclusions")
    return 1 if failures or missed or stale else 0


if __name__ == "__main__":
    sys.exit(main())
