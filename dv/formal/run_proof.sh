#!/usr/bin/env bash
# =============================================================================
# run_proof.sh : runs one SymbiYosys proof and writes its verdict line
# =============================================================================
# Usage: run_proof.sh PROOF BUILD_DIR, where PROOF is FILE or FILE.TASK of a
# .sby file in dv/formal. The script exits 0 and leaves the verdict in
# BUILD_DIR/PROOF.verdict, so that make can run every proof before judging,
# and its CPU time in BUILD_DIR/PROOF.cpu.
set -u
proof=$1
build=$(realpath -m "$2")
sby_file=${proof%%.*}.sby
task=
[[ $proof == *.* ]] && task=${proof#*.}

work=$build/$proof
mkdir -p "$build"
rm -f "$work.verdict"
cd "$(dirname "$0")"

# Engine and depth as the .sby file gives them, lines of other tasks skipped
settings=$(awk -v task="$task" '
  $1 ~ /:$/ { if ($1 != task ":") next; sub(/^[^:]*:[ \t]*/, "") }
  { print }' "$sby_file")
engine=$(awk '/^\[engines\]/ {found = 1; next} found && NF && $0 !~ /^#/ {print; exit}' <<< "$settings")
mode=$(awk '$1 == "mode" {print $2; exit}' <<< "$settings")
depth=$(awk '$1 == "depth" {print $2; exit}' <<< "$settings")

# A hung solver is stopped and counted as a failure. The limit is many times
# the longest proof, the asynchronous FIFO, so that a loaded machine passes.
limit=${FORMAL_TIMEOUT:-2400}
if ! command -v sby > /dev/null; then
  result="ERROR (sby missing)"
else
  timeout "$limit" sby -f -d "$work" "$sby_file" $task > "$work.log" 2>&1
  status=$?
  times > "$work.cpu"
  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$work.log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    result="TIMEOUT (${limit} s)"
  elif [ -z "$result" ]; then
    result="ERROR (rc $status)"
  fi
fi

if [ "$mode" = prove ]; then
  reach=induction
else
  reach="depth $depth"
fi
printf '%-24s %-16s %-18s %s\n' "$proof" "$engine" "$result" "$reach" > "$work.verdict"
