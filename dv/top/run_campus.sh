#!/usr/bin/env bash
# Run the top-level tests on the campus build under top_campus_ names, add the campus tests and
# tally the results against dv/tests/known_failures.txt.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
P=${P:-8}
build=${BUILD_DIR:-$root/build}/dv/top_campus_p${P}
known=dv/tests/known_failures.txt
results=$(mktemp)

VARIANT=campus P=$P bash dv/top/run_top.sh | sed -E 's/^(PASS|FAIL) top_/\1 top_campus_/' | tee "$results"

run() {
  local name=$1
  shift
  timeout 2400 "$build/obj/sbr_tb" +verilator+rand+reset+2 "$@" +name="$name" >"$build/$name.log" 2>&1
}

campus_tests="top_campus_regmap top_campus_cd_0 top_campus_cd_p500 top_campus_cd_m500 top_campus_cd_p1000 top_campus_cd_m1000"
if [ -x "$build/obj/sbr_tb" ]; then
  run top_campus_regmap +test=campus_registers +seed=3 +verilator+seed+31 &
  run top_campus_cd_0 +test=dispersion +cd=0 +seed=21 +verilator+seed+33 &
  run top_campus_cd_p500 +test=dispersion +cd=500 +seed=22 +verilator+seed+35 &
  run top_campus_cd_m500 +test=dispersion +cd=-500 +seed=23 +verilator+seed+37 &
  run top_campus_cd_p1000 +test=dispersion +cd=1000 +seed=24 +verilator+seed+39 &
  run top_campus_cd_m1000 +test=dispersion +cd=-1000 +seed=25 +verilator+seed+41 &
  wait
fi
for t in $campus_tests; do
  line=$(grep -E "^(PASS|FAIL) $t( |$)" "$build/$t.log" 2>/dev/null | tail -1)
  echo "${line:-FAIL $t (no result, see $build/$t.log)}"
done | tee -a "$results"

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
