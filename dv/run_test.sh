#!/usr/bin/env bash
# =============================================================================
# run_test.sh : build and run one Verilator testbench
# =============================================================================
# Usage: run_test.sh [--build] NAME KEY TOP DEFINES "FILE_LISTS" "FILES" "PRE" "ARGS" ["PARAMS"]
# Tests with the same build inputs (KEY) share one binary per run (RUN_ID).
# make builds it once with --build ahead of the tests that use it, and a test
# run on its own builds it first. A run leaves PASS or FAIL in
# build/test/NAME/result, the kind of failure in reason and the input, build
# and run seconds in time. The build leaves its CPU time in build/obj/KEY/cpu,
# the input generation its own in build/test/NAME/input_cpu and the run its own
# in build/test/NAME/cpu (second line, user and system). make cpu-report ranks them.
# TEST_TIMEOUT sets the wall-clock limit of a run, SIM_OPT the optimization of
# the model's C++ (-O1 unless given), and COVERAGE=1 builds with line, branch
# and covergroup coverage, which the run writes to build/test/NAME/coverage.dat.
set -u
build_only=0
if [ "$1" = --build ]; then
  build_only=1
  shift
fi
name=$1 key=$2 top=$3 defines=$4 lists=$5 files=$6 pre=$7 args=$8 params=${9:-}
run=${RUN_ID:-$$}
timeout=${TEST_TIMEOUT:-600}
opt=${SIM_OPT:--O1}
coverage=${COVERAGE:-0}

coverage_flags=
[ "$coverage" = 1 ] && coverage_flags="--coverage-line --coverage-user dv/coverage/coverage_scope.vlt"

if [ -z "$key" ]; then
  key=$(printf '%s|' "$top" "$defines" "$lists" "$files" "$params" "$opt" "$coverage" | md5sum | cut -c1-16)
fi
obj=build/obj/$key

# -----------------------------------------------------------------------------
# Shared binary
# -----------------------------------------------------------------------------
# The C++ compile joins the jobserver of the calling make when there is one.
# ccache, where it is installed, serves the Verilator runtime objects that every
# build compiles alike. A model file is served only when the precompiled header
# came from the cache too, which needs every header of the model unchanged, and
# a mutated line often changes the class header. The precompiled header halves
# the C++ CPU of a unit testbench, so every build uses it. Each compiled file
# loads it again, which for pmt_top is 130 MB and a second of CPU, so the
# generated files are joined into four groups of each kind (--output-groups).
# That takes a quarter off the CPU of a pmt_top build and a tenth off a unit
# build, and the smallest models stay ungrouped.
build() {
  local flist=() options=(OPT_FAST="$opt")
  for list in $lists; do flist+=(-f "$list"); done
  [[ "${MAKEFLAGS:-}" == *jobserver* ]] || options+=(-j "${BUILD_JOBS:-2}")
  command -v ccache > /dev/null && options+=(OBJCACHE=ccache)
  mkdir -p "$obj"
  (
    flock 9
    if [ -f "$obj/built.$run" ] || [ -f "$obj/failed.$run" ]; then
      exit 0
    fi
    rm -f "$obj"/built.* "$obj"/failed.*
    start=$SECONDS
    if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --output-groups 4 --x-assign unique --x-initial unique --verilate-jobs 2 --unroll-count 4096 --unroll-stmts 100000 \
        $coverage_flags $defines $params -Irtl/pkg --top-module "$top" "${flist[@]}" $files \
        --Mdir "$obj" -o sim > "$obj/build.log" 2>&1 &&
      make -C "$obj" -f "V$top.mk" "${options[@]}" sim >> "$obj/build.log" 2>&1; then
      touch "$obj/built.$run"
    else
      touch "$obj/failed.$run"
    fi
    echo $((SECONDS - start)) > "$obj/seconds"
    times > "$obj/cpu"
    echo "$name $top $opt coverage=$coverage" > "$obj/inputs"
  ) 9> "$obj.lock"
}

if [ $build_only -eq 1 ]; then
  build
  exit 0
fi

# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
dir=build/test/$name
rm -rf "$dir"
mkdir -p "$dir"
started=$SECONDS
run_started=
input_seconds=0
build_seconds=0
verdict() {
  echo "$1" > "$dir/result"
  echo "${3:-}" > "$dir/reason"
  echo "input $input_seconds build $build_seconds run $((${run_started:+SECONDS - run_started}))" > "$dir/time"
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
  if ! (
    BUILD="$dir" bash -c "$pre"
    status=$?
    times > "$dir/input_cpu"
    exit $status
  ) > "$dir/pre.log" 2>&1; then
    verdict FAIL "test input generation failed, see $dir/pre.log" input
  fi
fi
input_seconds=$((SECONDS - started))

# A Python self-test names its script as python:PATH in place of a top module
if [[ "$top" == python:* ]]; then
  run_started=$SECONDS
  timeout "$timeout" python3 "${top#python:}" $args > "$dir/run.log" 2>&1
  status=$?
  [ $status -eq 0 ] || run_failure $status
  grep -q "TEST PASSED" "$dir/run.log" || verdict FAIL "no pass line, see $dir/run.log" failed
  verdict PASS
fi

build
build_seconds=$(cat "$obj/seconds" 2>/dev/null || echo 0)
cp "$obj/build.log" "$dir/build.log"
if [ ! -f "$obj/built.$run" ]; then
  verdict FAIL "build failed, see $dir/build.log" build
fi

run_started=$SECONDS
(
  timeout "$timeout" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+7 +verilator+coverage+file+"$dir/coverage.dat" \
    $args > "$dir/run.log" 2>&1
  status=$?
  times > "$dir/cpu"
  exit $status
)
status=$?
[ $status -eq 0 ] || run_failure $status
if grep -q "TEST FAILED" "$dir/run.log" || ! grep -q "TEST PASSED" "$dir/run.log"; then
  verdict FAIL "no pass line, see $dir/run.log" failed
fi
verdict PASS
