#!/usr/bin/env python3
# =============================================================================
# cpu_report.py : CPU time of the last run, by kind and by item
# =============================================================================
"""Usage: cpu_report.py [--build DIR] [--top N]

Reads the CPU files that the test, mutant and proof runners leave in the build
folder and prints the total of each kind and the N largest items."""

import argparse
import re
import sys
from pathlib import Path

TIME = re.compile(r"^(\d+)m([\d.]+)s$")


def children_seconds(path):
    """User plus system seconds of the children, the second line of bash times."""
    lines = path.read_text().split("\n")
    fields = lines[1].split() if len(lines) > 1 else []
    if len(fields) != 2:
        sys.exit(f"cpu_report: unparsed times output in {path}")
    total = 0.0
    for field in fields:
        match = TIME.match(field)
        if not match:
            sys.exit(f"cpu_report: unparsed times output in {path}")
        total += 60 * int(match.group(1)) + float(match.group(2))
    return total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--top", type=int, default=40)
    options = parser.parse_args()
    build = Path(options.build)

    # Items of each kind
    items = []
    for path in sorted(build.glob("obj/*/cpu")):
        folder = path.parent
        inputs = (folder / "inputs").read_text().split() if (folder / "inputs").is_file() else [folder.name]
        items.append(("build", f"{folder.name} ({' '.join(inputs)})", children_seconds(path)))
    for path in sorted(build.glob("test/*/input_cpu")):
        items.append(("input", path.parent.name, children_seconds(path)))
    for path in sorted(build.glob("test/*/cpu")):
        items.append(("run", path.parent.name, children_seconds(path)))
    for path in sorted(build.glob("mutants/*/cpu")):
        folder = path.parent
        tree = folder / "tree" / "build"
        builds = sum(children_seconds(cpu) for cpu in tree.glob("obj/*/cpu"))
        runs = sum(children_seconds(cpu) for cpu in tree.glob("test/*/cpu"))
        tests = [test.name for test in tree.glob("test/*")]
        label = f"{folder.name} {' '.join(tests)} (build {builds / 60:.1f}, run {runs / 60:.1f})"
        items.append(("mutant", label, children_seconds(path)))
    for path in sorted(build.glob("formal/*.cpu")):
        items.append(("formal", path.name[:-4], children_seconds(path)))
    if not items:
        sys.exit(f"cpu_report: no CPU files under {build}")

    # Totals by kind
    print(f"{'Kind':<8} {'Items':>6} {'CPU-minutes':>12}")
    kinds = {}
    for kind, _, seconds in items:
        count, total = kinds.get(kind, (0, 0.0))
        kinds[kind] = (count + 1, total + seconds)
    for kind, (count, total) in kinds.items():
        print(f"{kind:<8} {count:>6} {total / 60:>12.1f}")
    print(f"{'all':<8} {len(items):>6} {sum(seconds for _, _, seconds in items) / 60:>12.1f}")
    print()

    # Largest items
    print(f"{'Kind':<8} {'CPU-minutes':>12}  Item")
    for kind, name, seconds in sorted(items, key=lambda item: -item[2])[:options.top]:
        print(f"{kind:<8} {seconds / 60:>12.2f}  {name}")


if __name__ == "__main__":
    main()
