#!/usr/bin/env python3
# =============================================================================
# check_regs_header.py : C register header against the RTL register map
# =============================================================================
"""Compile a program that prints every constant of include/pmt_regs.h and compare
each value, and the set of names, with rtl/csr/pmt_csr_map_pkg.sv."""

import pathlib
import re
import subprocess
import sys

PACKAGE = pathlib.Path("rtl/csr/pmt_csr_map_pkg.sv")
HEADER = pathlib.Path("include/pmt_regs.h")

PACKAGE_CONSTANT = re.compile(
    r"localparam\s+logic\s*\[(\d+):0\]\s+(PMT_\w+)\s*=\s*(\d+)'([hd])([0-9A-Fa-f_]+)\s*;")
HEADER_CONSTANT = re.compile(r"^#define\s+(PMT_\w+)\s+\S", re.MULTILINE)


def package_constants():
    values = {}
    for match in PACKAGE_CONSTANT.finditer(PACKAGE.read_text()):
        _, name, _, base, digits = match.groups()
        values[name] = int(digits.replace("_", ""), 16 if base == "h" else 10)
    return values


def header_constants(work):
    names = [n for n in HEADER_CONSTANT.findall(HEADER.read_text()) if n != "PMT_REGS_H"]
    program = ['#include <stdio.h>', '#include "pmt_regs.h"', "int main(void) {"]
    program += ['  printf("%s %%lu\\n", (unsigned long)(%s));' % (n, n) for n in names]
    program += ["  return 0;", "}"]
    source = work / "print_regs.c"
    binary = work / "print_regs"
    source.write_text("\n".join(program) + "\n")
    subprocess.run(["cc", "-std=c99", "-O0", "-Wall", "-Wextra", "-Werror", "-Iinclude",
                    str(source), "-o", str(binary)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {line.split()[0]: int(line.split()[1]) for line in output.splitlines()}


def main():
    work = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/regs_header")
    work.mkdir(parents=True, exist_ok=True)
    rtl = package_constants()
    header = header_constants(work)
    errors = []
    for name in sorted(set(rtl) | set(header)):
        if name not in header:
            errors.append(f"{name} is in the RTL map but not in the header")
        elif name not in rtl:
            errors.append(f"{name} is in the header but not in the RTL map")
        elif rtl[name] != header[name]:
            errors.append(f"{name}: RTL 0x{rtl[name]:X}, header 0x{header[name]:X}")
    for error in errors:
        print(error)
    print(f"{len(rtl)} constants compared, {len(errors)} mismatches")
    return 1 if errors or not rtl else 0


if __name__ == "__main__":
    sys.exit(main())
