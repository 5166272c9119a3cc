#!/usr/bin/env bash
# Run every unit test (dv/unit/*/tb.f) and every top-level test, then print the tally.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
jobs=${JOBS:-$(nproc)}
results=$(mktemp)
ls dv/unit/*/tb.f 2>/dev/null | xargs -r -n1 dirname | xargs -r -n1 basename |
  xargs -r -P "$jobs" -n1 bash dv/scripts/run_unit.sh | tee "$results"
if [ -x dv/top/run_top.sh ]; then
  bash dv/top/run_top.sh | tee -a "$results"
fi
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
rm -f "$results"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
