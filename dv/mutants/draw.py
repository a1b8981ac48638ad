#!/usr/bin/env python3
# =============================================================================
# draw.py : draws mutant lines with shuf and picks their faults
# =============================================================================
"""Appends new rows to the mutant table; rows already drawn are never changed.

Usage: draw.py [--commits REV,...] TABLE SEED COUNT UNIT...

Half of the lines come from control logic (conditions, handshakes, state and
counters), half from the rest. Each line's fault is drawn from the operators
of mutate.py that apply to it. With --commits, only lines that git blame
gives to one of those commits are drawn.
"""

import os
import re
import subprocess
import sys
import tempfile
from random import Random

import mutate

# Test that must catch a fault, by unit; the row may name a sharper one
DEFAULT_TEST = {
    "ing": "ing_random",
    "rob": "rob_model_reduced",
    "nrm": "nrm_spectra",
    "mem": "mem_basic",
    "sb1": "sb1_basic",
    "sb2": "sb2_basic",
    "box": "box_basic",
    "cnd": "cnd_basic",
    "coi": "coi_decide",
    "dma": "dma_ring",
    "csr": "csr_regs",
    "common": "common_ecc_ram",
}

SKIP_LINE = re.compile(
    r"^\s*(//|`|\$|assert|assume|cover|logic\b|input\b|output\b|inout\b|localparam\b|parameter\b|"
    r"typedef\b|import\b|module\b|assign\s+unused|for\s*\(|end\s*$|end\s+else\s+begin|begin\b|case\b|unique\b|default\b|\.|\))"
)
CONTROL = re.compile(
    r"\b(if|else)\b|==|!=|&&|\|\||[^<]<[^<=]|[^>=]>[^>]|\b\w*(valid|ready|start|done|busy|full|empty|last|state|"
    r"count|pending|request|grant|accept|stall|hold|credit|outstanding|enable|running|push|pop|handshake|load|"
    r"advance|issue|take|go|lost|error|irq|move)\w*(\[[^\]]*\])?\s*(<=|=)"
)


def blamed_lines(path, commits):
    """Line numbers of path whose last change is one of commits."""
    blame = subprocess.run(["git", "blame", "--porcelain", "--", path], capture_output=True, text=True,
                           check=True).stdout
    found = set()
    for line in blame.split("\n"):
        match = re.match(r"^([0-9a-f]{40}) \d+ (\d+)", line)
        if match and match.group(1) in commits:
            found.add(int(match.group(2)))
    return found


def candidates(files, commits=None):
    seen = set()
    for path in files:
        lines = open(path).read().split("\n")
        texts = [line.strip() for line in lines]
        allowed = blamed_lines(path, commits) if commits else None
        for number, line in enumerate(lines, start=1):
            text = texts[number - 1]
            if not text or SKIP_LINE.match(line) or texts.count(text) != 1 or (path, number) in seen:
                continue
            if allowed is not None and number not in allowed:
                continue
            if not mutate.operators(text):
                continue
            seen.add((path, number))
            kind = "control" if CONTROL.search(" " + text + " ") else "data"
            yield kind, path, number, text


def shuf(items, count, source):
    data = "".join(f"{i}\n" for i in range(len(items)))
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=data,
                            capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in picked]


def main():
    arguments = sys.argv[1:]
    commits = None
    if arguments[0].startswith("--commits="):
        revisions = arguments.pop(0).split("=", 1)[1].split(",")
        commits = {subprocess.run(["git", "rev-parse", "--verify", f"{revision}^{{commit}}"], capture_output=True,
                                  text=True, check=True).stdout.strip() for revision in revisions}
    table, seed, count, units = arguments[0], arguments[1], int(arguments[2]), arguments[3:]
    rows = [line.rstrip("\n").split("\t") for line in open(table) if line.strip() and not line.startswith("#")]
    taken = {(row[4], row[6]) for row in rows[1:]}
    files = sorted(os.path.join("rtl", unit, name) for unit in units for name in os.listdir(os.path.join("rtl", unit))
                   if name.endswith(".sv") and not name.endswith("_table.sv") and not name.endswith("_pkg.sv"))
    pool = [c for c in candidates(files, commits) if (c[1], c[3]) not in taken]

    with tempfile.NamedTemporaryFile() as source:
        source.write(Random(seed).randbytes(1 << 20))
        source.flush()
        drawn = []
        for kind in ("control", "data"):
            drawn += shuf([c for c in pool if c[0] == kind], (count + (kind == "control")) // 2, source.name)
        next_id = max((int(row[0][1:]) for row in rows[1:]), default=0) + 1
        with open(table, "a") as out:
            for kind, path, number, text in drawn:
                operator = shuf(mutate.operators(text), 1, source.name)[0]
                unit = path.split("/")[1]
                new = mutate.apply(operator, text)
                out.write("\t".join([f"M{next_id:02d}", unit, kind, operator, path, str(number), text, new,
                                     DEFAULT_TEST[unit], ""]) + "\n")
                next_id += 1


if __name__ == "__main__":
    main()
