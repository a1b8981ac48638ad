#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : figures and pass rules of finished unit layouts
# =============================================================================
# Usage: pnr_check.sh WORK_HOME UNIT...
set -euo pipefail
work=$1
shift

python3 - "$work" "$@" <<'PY'
import glob
import json
import os
import re
import sys

work, units = sys.argv[1], sys.argv[2:]
failed = False

for unit in units:
    logs = f"{work}/logs/asap7/{unit}/base"
    reports = f"{work}/reports/asap7/{unit}/base"
    results = f"{work}/results/asap7/{unit}/base"
    print(f"{unit}")
    problems = []

    # Flow metrics, later stages last
    metrics = {}
    for path in sorted(glob.glob(logs + "/*.json")):
        try:
            metrics.update(json.load(open(path)))
        except (ValueError, OSError) as error:
            problems.append(f"unreadable {os.path.basename(path)}: {error}")
    if not os.path.exists(results + "/6_final.odb"):
        problems.append("no 6_final.odb, the flow did not finish")
    route_log = logs + "/5_2_route.log"
    if os.path.exists(route_log) and "Design has unrouted nets" in open(route_log).read():
        problems.append("unrouted nets")

    def metric(key):
        if key in metrics:
            return float(metrics[key])
        matches = [float(v) for k, v in metrics.items() if k.startswith(key + "__")]
        if matches:
            return sum(matches)
        problems.append(f"missing metric {key}")
        return None

    rows = [
        ("cells", metric("finish__design__instance__count"), None),
        ("area (um2)", metric("finish__design__instance__area"), None),
        ("utilization", metric("finish__design__instance__utilization"), None),
        ("power (W)", metric("finish__power__total"), None),
        ("router DRC violations", metric("detailedroute__route__drc_errors"), lambda v: v == 0),
    ]

    # Slack of each corner from corner_report.tcl
    corners = {}
    corner_path = reports + "/6_corners.rpt"
    if os.path.exists(corner_path):
        for line in open(corner_path):
            match = re.match(r"^CORNER (\S+) (setup|hold) ws (\S+) tns (\S+)$", line.strip())
            if not match:
                problems.append(f"unparsed corner line: {line.strip()}")
                continue
            corners[(match.group(1), match.group(2))] = (float(match.group(3)), float(match.group(4)))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in corners:
                problems.append(f"missing {check} slack at {corner}")
                continue
            worst, total = corners[(corner, check)]
            rows.append((f"{check} WNS at {corner} (ps)", min(worst, 0.0), lambda v: v >= 0))
            rows.append((f"{check} TNS at {corner} (ps)", total, lambda v: v >= 0))

    for label, value, rule in rows:
        if value is None:
            continue
        verdict = "" if rule is None else ("pass" if rule(value) else "FAIL")
        failed |= verdict == "FAIL"
        print(f"  {label:<28}{value:>16,.6g}  {verdict}")
    for problem in problems:
        print(f"  FAIL: {problem}")
    failed |= bool(problems)

sys.exit(1 if failed else 0)
PY
