#!/usr/bin/env bash
# =============================================================================
# run_mutant.sh : one mutant on a copy of the tree against its test
# =============================================================================
# Usage: run_mutant.sh ID. Leaves the outcome in build/mutants/ID/outcome and
# the CPU time of copy, build and run in build/mutants/ID/cpu.
# A kill is a failure that the test itself reports (compare, assertion or
# cycle watchdog). A build error, time-out or crash is no kill.
set -u
id=$1
table=dv/mutants/mutants.tsv
work=build/mutants/$id
rm -rf "$work"
mkdir -p "$work/tree"

IFS=$'\t' read -r _ unit _ _ file line old new test waiver < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
outcome() {
  echo "$1" > "$work/outcome"
  times > "$work/cpu"
  printf '%-4s %-4s %-20s %s\n' "$id" "$unit" "$test" "$1"
  exit 0
}

# Copy of the tree without builds
tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$work/tree" -xf -
python3 dv/mutants/mutate.py "$work/tree" "$file" "$line" "$old" "$new" > "$work/apply.log" 2>&1 ||
  outcome "line gone"

# Every mutant builds at -O0 without coverage. The pmt_sb1 tests that the
# list runs at -O1 take under a minute each at -O0, which is less CPU than the
# optimized compile of their testbench.
(cd "$work/tree" && TEST_TIMEOUT=${MUTANT_TIMEOUT:-600} make --no-print-directory COVERAGE=0 "${test}_OPT=-O0" \
  "test-$test") > "$work/test.log" 2>&1
result=$(cat "$work/tree/build/test/$test/result" 2>/dev/null || echo MISSING)
reason=$(cat "$work/tree/build/test/$test/reason" 2>/dev/null || echo missing)
cp "$work/tree/build/test/$test/time" "$work/time" 2>/dev/null

if [ "$result" = PASS ]; then
  [ -n "$waiver" ] && outcome waived
  outcome survived
fi
case $reason in
  failed) outcome killed ;;
  build) outcome "no build" ;;
  timeout) outcome time-out ;;
  crash) outcome crash ;;
  *) outcome "error ($reason)" ;;
esac
