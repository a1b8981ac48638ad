#!/usr/bin/env bash
# =============================================================================
# summarize.sh : counts mutant outcomes and fails on any but killed or waived
# =============================================================================
set -u
table=$1
killed=0 waived=0 other=0
for id in $(awk -F'\t' '$1 ~ /^M[0-9]+$/ {print $1}' "$table"); do
  outcome=$(cat "build/mutants/$id/outcome" 2>/dev/null || echo missing)
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *)
      other=$((other + 1))
      echo "NOT KILLED: $id ($outcome)"
      ;;
  esac
done
echo "mutants: $killed killed, $waived waived, $other not killed"
[ "$other" -eq 0 ]
