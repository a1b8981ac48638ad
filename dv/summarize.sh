#!/usr/bin/env bash
# =============================================================================
# summarize.sh : counts test results and fails on an unexpected failure
# =============================================================================
set -u
tests=$1 known=$2
passed=0 failed=0 known_failed=0
for name in $tests; do
  result=$(cat "build/test/$name/result" 2>/dev/null || echo MISSING)
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [[ " $known " == *" $name "* ]]; then
    known_failed=$((known_failed + 1))
    echo "known issue, still failing: $name"
  else
    failed=$((failed + 1))
    echo "FAILED: $name ($result)"
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
