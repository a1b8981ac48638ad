#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build and run one Verilator testbench
# =============================================================================
# Usage: run_test.sh NAME TOP DEFINES "FILE_LISTS" "FILES" "PRE" "ARGS" ["PARAMS"]
# Leaves PASS or FAIL in build/test/NAME/result. Tests with the same build
# inputs share one binary per run (RUN_ID), built by whichever comes first.
set -u
name=$1 top=$2 defines=$3 lists=$4 files=$5 pre=$6 args=$7 params=${8:-}
dir=build/test/$name
rm -rf "$dir"
mkdir -p "$dir"
verdict() {
  echo "$1" > "$dir/result"
  echo "$name: $1${2:+ ($2)}"
  exit 0
}

if [ -n "$pre" ]; then
  if ! (BUILD="$dir" bash -c "$pre") > "$dir/pre.log" 2>&1; then
    verdict FAIL "test input generation failed, see $dir/pre.log"
  fi
fi

# A Python self-test names its script as python:PATH in place of a top module
if [[ "$top" == python:* ]]; then
  if ! timeout 600 python3 "${top#python:}" $args > "$dir/run.log" 2>&1; then
    verdict FAIL "script exited with an error, see $dir/run.log"
  fi
  grep -q "TEST PASSED" "$dir/run.log" || verdict FAIL "no pass line, see $dir/run.log"
  verdict PASS
fi

# Shared build, keyed by everything that goes into it
key=$(printf '%s|%s|%s|%s|%s' "$top" "$defines" "$lists" "$files" "$params" | md5sum | cut -c1-16)
obj=build/obj/$key
mkdir -p "$obj"
flist=()
for list in $lists; do flist+=(-f "$list"); done
(
  flock 9
  if [ ! -f "$obj/built.${RUN_ID:-none}" ] || [ -z "${RUN_ID:-}" ]; then
    rm -f "$obj"/built.*
    if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -j 2 --unroll-count 4096 --unroll-stmts 100000 \
        $defines $params -Irtl/pkg --top-module "$top" "${flist[@]}" $files \
        --Mdir "$obj" -o sim > "$obj/build.log" 2>&1; then
      touch "$obj/built.${RUN_ID:-none}"
    fi
  fi
) 9> "$obj.lock"
cp "$obj/build.log" "$dir/build.log"
if [ ! -f "$obj/built.${RUN_ID:-none}" ]; then
  verdict FAIL "build failed, see $dir/build.log"
fi

if ! timeout "${TEST_TIMEOUT:-600}" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+7 $args \
    > "$dir/run.log" 2>&1; then
  verdict FAIL "simulation exited with an error, see $dir/run.log"
fi
if grep -q "TEST FAILED" "$dir/run.log" || ! grep -q "TEST PASSED" "$dir/run.log"; then
  verdict FAIL "no pass line, see $dir/run.log"
fi
verdict PASS
