#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : route and slack checks on the finished layout
# =============================================================================
# Usage: pnr_check.sh WORK_HOME
# Reads the metrics the flow writes at each stage; a missing metric fails.
set -euo pipefail
logs=$1/logs/asap7/pmt_reduced/base

python3 - "$logs" <<'PY'
import glob
import json
import sys

metrics = {}
for path in sorted(glob.glob(sys.argv[1] + "/*.json")):
    try:
        metrics.update(json.load(open(path)))
    except (ValueError, OSError):
        pass

# Name, metric, pass rule
checks = [
    ("router DRC violations", "detailedroute__route__drc_errors", lambda v: v == 0),
    ("worst setup slack, both corners (ps)", "finish__timing__setup__ws", lambda v: v >= 0),
    ("worst hold slack, both corners (ps)", "finish__timing__hold__ws", lambda v: v >= 0),
]
failed = False
for label, key, rule in checks:
    if key not in metrics:
        print(f"{label:<40} missing ({key})")
        failed = True
        continue
    value = float(metrics[key])
    verdict = "pass" if rule(value) else "FAIL"
    failed |= verdict == "FAIL"
    print(f"{label:<40} {value:>12.1f}  {verdict}")
sys.exit(1 if failed else 0)
PY
