#!/usr/bin/env bash
# =============================================================================
# summarize.sh : counts mutant outcomes and fails on any but killed or waived
# =============================================================================
# A mutant named in the known issues is reported but does not fail the target.
set -u
table=$1 known=${2:-}
killed=0 waived=0 known_open=0 other=0
for id in $(awk -F'\t' '$1 ~ /^M[0-9]+$/ {print $1}' "$table"); do
  outcome=$(cat "build/mutants/$id/outcome" 2>/dev/null || echo missing)
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *)
      if [[ " $known " == *" $id "* ]]; then
        known_open=$((known_open + 1))
        echo "known issue, not killed: $id ($outcome)"
      else
        other=$((other + 1))
        echo "NOT KILLED: $id ($outcome)"
      fi
      ;;
  esac
done
echo "mutants: $killed killed, $waived waived, $known_open known issues, $other not killed"
[ "$other" -eq 0 ]
