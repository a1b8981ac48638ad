#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build and run one Verilator testbench
# =============================================================================
# Usage: run_test.sh NAME TOP DEFINES "FILE_LISTS" "FILES" "PRE" "ARGS" ["PARAMS"]
# Leaves PASS or FAIL in build/test/NAME/result, the kind of failure in
# reason and the build and run seconds in time. Tests with the same build
# inputs share one binary per run (RUN_ID), built by whichever comes first.
# TEST_TIMEOUT sets the wall-clock limit of a run in seconds.
set -u
name=$1 top=$2 defines=$3 lists=$4 files=$5 pre=$6 args=$7 params=${8:-}
dir=build/test/$name
rm -rf "$dir"
mkdir -p "$dir"
timeout=${TEST_TIMEOUT:-600}
started=$SECONDS
input_seconds=0
build_seconds=0
verdict() {
  echo "$1" > "$dir/result"
  echo "${3:-}" > "$dir/reason"
  echo "input $input_seconds build $build_seconds run $((SECONDS - started - input_seconds - build_seconds))" \
    > "$dir/time"
  echo "$name: $1${2:+ ($2)}"
  exit 0
}

# Run failures: time-out, crash on a signal, or an error exit of the test
run_failure() {
  case $1 in
    124 | 137) verdict FAIL "wall-clock time-out after $timeout s, see $dir/run.log" timeout ;;
    13[0-9] | 1[4-9][0-9]) verdict FAIL "crashed with exit $1, see $dir/run.log" crash ;;
    *) verdict FAIL "exited with an error, see $dir/run.log" failed ;;
  esac
}

if [ -n "$pre" ]; then
  if ! (BUILD="$dir" bash -c "$pre") > "$dir/pre.log" 2>&1; then
    verdict FAIL "test input generation failed, see $dir/pre.log" input
  fi
fi
input_seconds=$((SECONDS - started))

# A Python self-test names its script as python:PATH in place of a top module
if [[ "$top" == python:* ]]; then
  timeout "$timeout" python3 "${top#python:}" $args > "$dir/run.log" 2>&1
  status=$?
  [ $status -eq 0 ] || run_failure $status
  grep -q "TEST PASSED" "$dir/run.log" || verdict FAIL "no pass line, see $dir/run.log" failed
  verdict PASS
fi

# Shared build, keyed by everything that goes into it
key=$(printf '%s|%s|%s|%s|%s' "$top" "$defines" "$lists" "$files" "$params" | md5sum | cut -c1-16)
obj=build/obj/$key
mkdir -p "$obj"
flist=()
for list in $lists; do flist+=(-f "$list"); done
build_start=$SECONDS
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
build_seconds=$((SECONDS - build_start))
cp "$obj/build.log" "$dir/build.log"
if [ ! -f "$obj/built.${RUN_ID:-none}" ]; then
  verdict FAIL "build failed, see $dir/build.log" build
fi

timeout "$timeout" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+7 $args > "$dir/run.log" 2>&1
status=$?
[ $status -eq 0 ] || run_failure $status
if grep -q "TEST FAILED" "$dir/run.log" || ! grep -q "TEST PASSED" "$dir/run.log"; then
  verdict FAIL "no pass line, see $dir/run.log" failed
fi
verdict PASS
