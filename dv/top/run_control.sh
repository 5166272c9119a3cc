#!/usr/bin/env bash
# Build the top-level harness and run one group of control tests, two at a time.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
group=${1:-target3}
P=${P:-8}
variant=${VARIANT:-metro}
build=${BUILD_DIR:-$root/build}/dv/top_${variant}_p${P}

list=tests/cases/$group.txt
case $group in
  control | target3 | target4 | sweep | slips) ;;
  outage)
    # 32,800 frames of 4096 / P cycles each take about two hours of processor time at P = 8
    : "${TEST_TIMEOUT:=28800}" ;;
  *)
    echo "unknown group $group (control, target3, target4, sweep, slips, outage)"
    exit 2 ;;
esac

if [ -n "${HARNESS_STATUS:-}" ]; then
  harness_ok=$HARNESS_STATUS
else
  bash dv/top/run_top.sh --build-only
  harness_ok=$?
fi
if [ "$harness_ok" -ne 0 ]; then
  echo "FAIL $group (harness build, see $build/build.log)"
  exit 1
fi

run() {
  local name=$1
  shift
  local begin=$SECONDS
  # the random initial state follows the test seed, so that a failure can be repeated
  local seed
  seed=$(printf '%s\n' "$@" | sed -n 's/^+seed=//p')
  timeout "${TEST_TIMEOUT:-7200}" "$build/obj/sbr_tb" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" "$@" \
    +name="$name" ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/$name} </dev/null >"$build/$name.log" 2>&1
  line=$(grep -E "^(PASS|FAIL) $name( |$)" "$build/$name.log" | tail -1)
  echo "${line:-FAIL $name (no result, see $build/$name.log)} [$((SECONDS - begin)) s]" | tee -a "$results"
}

results=$build/$group.results
: >"$results"

begin=$SECONDS
while read -r name options; do
  while [ "$(jobs -rp | wc -l)" -ge "${CONTROL_JOBS:-2}" ]; do wait -n; done
  # shellcheck disable=SC2086
  run "$name" $options &
done < <(grep -Ev '^[[:space:]]*(#|$)' "$list")
wait
[ -s "$results" ] || echo "FAIL $group (no tests in $list)" | tee -a "$results"
echo "INFO $group wall time $((SECONDS - begin)) s"
if [ "$group" = target4 ]; then
  worst() {
    cat "$build"/"$1"*.log | awk '/^RESULT acquisition_symbols/ { if ($3 > w) w = $3 } END { print w + 0 }'
  }
  echo "INFO worst acquisition with known dispersion $(worst top_acq_m) symbols (limit 262144)"
  echo "INFO worst acquisition with the blind scan $(worst top_acq_scan) symbols (limit 2097152)"
fi
if [ "$group" = slips ]; then
  total() {
    cat "$build"/top_slips_*.log | awk -v key="$1" '$1 == "RESULT" && $2 == key { s += $3 } END { print s + 0 }'
  }
  frames=$(total slip_frames)
  slips=$(total slip_count)
  echo "INFO false slips $slips in $frames frames (DP-QPSK at 7.3 dB, counted on both polarizations)"
  # one-sided 95% Poisson bound: the mean whose probability of k or fewer counts is 0.05
  [ "$frames" -gt 0 ] && awk -v n="$frames" -v k="$slips" 'BEGIN {
    lo = 0; hi = k + 50
    for (step = 0; step < 100; step++) {
      m = (lo + hi) / 2; term = exp(-m); cdf = term
      for (i = 1; i <= k; i++) { term *= m / i; cdf += term }
      if (cdf > 0.05) lo = m; else hi = m
    }
    printf "INFO false-slip rate %.2e per frame, below %.2e at 95%% confidence\n", k / n, hi / n
  }'
fi
! grep -q '^FAIL' "$results"
