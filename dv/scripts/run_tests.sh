#!/usr/bin/env bash
# Run every unit test (dv/unit/*/tb.f) and every top-level test, then print the tally.
# A failing test listed in dv/tests/known_failures.txt is reported as a known failure
# with its reason and does not fail the run; it stays listed in the README's known issues.
# COVERAGE=1 builds the unit tests and the metro top-level harness with line, branch and
# cover-point coverage and keeps one coverage file per test for make coverage-report. The harness
# instruments only the units without a testbench of their own (dv/coverage/top_units.txt), which
# costs little build time. COVERAGE_TOP=1 instruments the whole harness, which triples its build
# time, so CI leaves it out and make coverage sets it.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
jobs=${JOBS:-$(nproc)}
known=dv/tests/known_failures.txt
build=${BUILD_DIR:-$root/build}
mkdir -p "$build"
build=$(cd "$build" && pwd)
export BUILD_DIR=$build
results=$(mktemp -d)
trap 'rm -rf "$results"' EXIT

if [ "${COVERAGE:-0}" = 1 ]; then
  export COVERAGE_DIR=$build/coverage/data
  rm -rf "$COVERAGE_DIR"
  mkdir -p "$COVERAGE_DIR"
fi

# harness and model builds beside the unit tests
harness_pid=""
if [ -x dv/top/run_top.sh ]; then
  bash dv/top/run_top.sh --build-only >"$results/harness.out" 2>&1 &
  harness_pid=$!
fi
model_pid=""
if [ -x dv/model/run_model_tests.sh ]; then
  bash dv/model/run_model_tests.sh >"$results/model.out" 2>&1 &
  model_pid=$!
fi

# unit tests, two build jobs each, leaving two cores to the harness build
unit_jobs=${UNIT_JOBS:-$(((jobs - 2) / 2))}
[ "$unit_jobs" -ge 1 ] || unit_jobs=1
ls dv/unit/*/tb.f 2>/dev/null | xargs -r -n1 dirname | xargs -r -n1 basename |
  BUILD_JOBS=${BUILD_JOBS:-2} xargs -r -P "$unit_jobs" -n1 bash dv/scripts/run_unit.sh >"$results/unit.out" &
unit_pid=$!

# top-level tests and the control groups from one harness build
if [ -n "$harness_pid" ]; then
  wait "$harness_pid"
  export HARNESS_STATUS=$?
fi

# the campus build and its short group, without coverage, once the metro build has freed its memory
campus_pid=""
if [ -x dv/top/run_campus.sh ]; then
  env -u COVERAGE_DIR -u HARNESS_STATUS bash dv/top/run_campus.sh short 2>&1 | grep -E '^(PASS|FAIL) ' >"$results/campus.out" &
  campus_pid=$!
fi

if [ -n "$harness_pid" ]; then
  bash dv/top/run_top.sh >"$results/top.out" 2>&1 &
  top_pid=$!
  # resets, commits, monitors and interrupts, and the reconfiguration of target 3
  group_pids=""
  for group in control target3; do
    CONTROL_JOBS=${CONTROL_JOBS:-2} bash dv/top/run_control.sh "$group" 2>&1 |
      grep -E '^(PASS|FAIL) ' >"$results/$group.out" &
    group_pids="$group_pids $!"
  done
  wait "$top_pid" $group_pids
  cat "$results/top.out" "$results/control.out" "$results/target3.out"
fi
wait "$unit_pid"
cat "$results/unit.out"
if [ -n "$campus_pid" ]; then
  wait "$campus_pid"
  cat "$results/campus.out"
fi
if [ -n "$model_pid" ]; then
  # a failing self-check is judged by its own line; an exit status without one is a crash
  wait "$model_pid"
  status=$?
  if [ "$status" -ne 0 ]; then
    grep -q '^FAIL ' "$results/model.out" || echo "FAIL model_tests (exit status $status)" >>"$results/model.out"
  fi
  grep -E '^(PASS|FAIL) ' "$results/model.out"
fi

cat "$results"/{unit,top,control,target3,campus}.out 2>/dev/null >"$results/all"
grep -E '^(PASS|FAIL) ' "$results/model.out" >>"$results/all" 2>/dev/null
passed=$(grep -c '^PASS' "$results/all")
failed=0
known_count=0
while read -r status name rest; do
  [ "$status" = FAIL ] || continue
  reason=$(awk -F'\t' -v n="$name" '$1 == n { print $2 }' "$known" 2>/dev/null)
  if [ -n "$reason" ]; then
    echo "KNOWN $name: $reason"
    known_count=$((known_count + 1))
  else
    failed=$((failed + 1))
  fi
done <"$results/all"
echo "known failures: $known_count"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
