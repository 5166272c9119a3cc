#!/usr/bin/env bash
# Run every unit test (dv/unit/*/tb.f) and every top-level test, then print the tally.
# A failing test listed in dv/tests/known_failures.txt is reported as a known failure
# with its reason and does not fail the run; it stays listed in the README's known issues.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
jobs=${JOBS:-$(nproc)}
known=dv/tests/known_failures.txt
results=$(mktemp)
ls dv/unit/*/tb.f 2>/dev/null | xargs -r -n1 dirname | xargs -r -n1 basename |
  xargs -r -P "$jobs" -n1 bash dv/scripts/run_unit.sh | tee "$results"
if [ -x dv/top/run_top.sh ]; then
  bash dv/top/run_top.sh | tee -a "$results"
fi
# resets, commits, monitors and interrupts, and the reconfiguration of target 3
for group in control target3; do
  CONTROL_JOBS=${CONTROL_JOBS:-4} bash dv/top/run_control.sh "$group" | grep -E '^(PASS|FAIL) ' | tee -a "$results"
done
# the campus build and its short group
bash dv/top/run_campus.sh short | grep -E '^(PASS|FAIL) ' | tee -a "$results"
if [ -x dv/model/run_model_tests.sh ]; then
  bash dv/model/run_model_tests.sh | tee -a "$results"
fi

passed=$(grep -c '^PASS' "$results")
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
done <"$results"
rm -f "$results"
echo "known failures: $known_count"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
