#!/usr/bin/env bash
# Run the top-level tests on the campus build under top_campus_ names, add the campus tests and
# tally the results against dv/tests/known_failures.txt. With "short" only the build and the
# quick campus group run, as make test does.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
group=${1:-all}
P=${P:-8}
build=${BUILD_DIR:-$root/build}/dv/top_campus_p${P}
known=dv/tests/known_failures.txt
results=$(mktemp)

# name, then the harness options; the first list is also the short group of make test
quick_tests="top_campus_regmap +test=campus_registers +seed=3 +verilator+seed+31
top_campus_cd_p500 +test=dispersion +cd=500 +seed=22 +chain=1 +verilator+seed+35
top_campus_cd_p1000 +test=dispersion +cd=1000 +seed=24 +chain=1 +verilator+seed+39
top_campus_mod_switch +test=mod_switch +seed=5 +verilator+seed+5
top_campus_taps_step +test=taps_step +seed=6 +track_steps=1 +verilator+seed+6"
more_tests="top_campus_cd_0 +test=dispersion +cd=0 +seed=21 +chain=1 +verilator+seed+33
top_campus_cd_m500 +test=dispersion +cd=-500 +seed=23 +chain=1 +verilator+seed+37
top_campus_cd_m1000 +test=dispersion +cd=-1000 +seed=25 +chain=1 +verilator+seed+41
top_campus_cd_16qam_m500 +test=dispersion +mod=1 +cd=-500 +seed=27 +chain=1 +verilator+seed+45
top_campus_cd_16qam_p1000 +test=dispersion +mod=1 +cd=1000 +seed=26 +chain=1 +verilator+seed+43"

if [ "$group" = short ]; then
  VARIANT=campus P=$P bash dv/top/run_top.sh --build-only || {
    echo "FAIL top_campus_build (harness build, see $build/build.log)"
    exit 1
  }
  campus_tests="$quick_tests
top_campus_latency +test=latency +seed=9 +verilator+seed+29"
else
  VARIANT=campus P=$P bash dv/top/run_top.sh | sed -E 's/^(PASS|FAIL) top_/\1 top_campus_/' | tee "$results"
  campus_tests="$quick_tests
$more_tests"
fi

run() {
  local name=$1
  shift
  timeout 2400 "$build/obj/sbr_tb" +verilator+rand+reset+2 "$@" +name="$name" >"$build/$name.log" 2>&1
}

# at most CAMPUS_JOBS processes at once
if [ -x "$build/obj/sbr_tb" ]; then
  while read -r name options; do
    while [ "$(jobs -rp | wc -l)" -ge "${CAMPUS_JOBS:-6}" ]; do wait -n; done
    # shellcheck disable=SC2086
    run "$name" $options &
  done <<<"$campus_tests"
  wait
fi
while read -r name _; do
  line=$(grep -E "^(PASS|FAIL) $name( |$)" "$build/$name.log" 2>/dev/null | tail -1)
  echo "${line:-FAIL $name (no result, see $build/$name.log)}"
done <<<"$campus_tests" | tee -a "$results"

if [ "$group" = short ]; then
  ! grep -q '^FAIL' "$results"
  status=$?
  rm -f "$results"
  exit $status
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
