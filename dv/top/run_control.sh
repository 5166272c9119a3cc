#!/usr/bin/env bash
# Build the top-level harness and run one group of control tests, two at a time.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
group=${1:-target3}
P=${P:-8}
variant=${VARIANT:-metro}
# the P = 64 acquisition groups share the harness builds of run_p64.sh
case $group in
  target4_p64) P=64 variant=metro ;;
  target4_campus_p64) P=64 variant=campus ;;
esac
[ "$P" = 64 ] && export OPT_FAST=${OPT_FAST:--O0}
build=${BUILD_DIR:-$root/build}/dv/top_${variant}_p${P}

list=tests/cases/$group.txt
case $group in
  control | target1 | target3 | target4 | target4_p64 | target4_campus_p64 | sweep | slips) ;;
  outage)
    # 32,800 frames of 4096 / P cycles each take about two hours of processor time at P = 8
    : "${TEST_TIMEOUT:=28800}" ;;
  *)
    echo "unknown group $group (control, target1, target3, target4, target4_p64, target4_campus_p64, sweep, slips, outage)"
    exit 2 ;;
esac

if [ -n "${HARNESS_STATUS:-}" ]; then
  harness_ok=$HARNESS_STATUS
else
  # BUILD_WRAP runs the build under a job slot where the machine needs one (P = 64 builds take
  # several GB)
  mkdir -p "$build"
  P=$P VARIANT=$variant ${BUILD_WRAP:-} bash dv/top/run_top.sh --build-only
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
case $group in
  target4*)
    # worst first frame and TRACK of each point, a point being the test name without its seed suffix
    grep -Ev '^[[:space:]]*(#|$)' "$list" | while read -r name options; do
      count=$(awk '/^RESULT acquisition_symbols/ { print $3 }' "$build/$name.log" 2>/dev/null | tail -1)
      track=$(awk '/^RESULT track_symbols/ { print $3 }' "$build/$name.log" 2>/dev/null | tail -1)
      echo "${name%_s[0-9]*} ${count:-none} ${track:-none} $options"
    done | awk '
      /\+test=acquisition/ {
        point = $1
        if (!(point in worst)) {
          order[++n] = point
          worst[point] = 0
          worst_track[point] = 0
          runs[point] = 0
          scan[point] = ($0 ~ /\+scan=1/)
        }
        runs[point]++
        if ($2 == "none") {
          missing[point]++
        } else if ($2 + 0 > worst[point]) {
          worst[point] = $2 + 0
        }
        if ($3 == "none") {
          missing_track[point]++
        } else if ($3 + 0 > worst_track[point]) {
          worst_track[point] = $3 + 0
        }
      }
      END {
        for (i = 1; i <= n; i++) {
          p = order[i]
          limit = scan[p] ? 2097152 : 262144
          note = missing[p] ? sprintf(", %d runs without a count", missing[p]) : ""
          printf "INFO worst acquisition %s %d symbols over %d runs (limit %d)%s\n", p, worst[p], runs[p], limit, note
          note = missing_track[p] ? sprintf(", %d runs without a count", missing_track[p]) : ""
          printf "INFO worst TRACK %s %d symbols over %d runs (limit %d)%s\n", p, worst_track[p], runs[p], limit, note
          kind = scan[p] ? "with the blind scan" : "with known dispersion"
          if (!(kind in all) || worst[p] > all[kind]) all[kind] = worst[p]
          if (!(kind in all_track) || worst_track[p] > all_track[kind]) all_track[kind] = worst_track[p]
        }
        if ("with known dispersion" in all)
          printf "INFO worst acquisition with known dispersion %d symbols, TRACK %d symbols (limit 262144)\n",
            all["with known dispersion"], all_track["with known dispersion"]
        if ("with the blind scan" in all)
          printf "INFO worst acquisition with the blind scan %d symbols, TRACK %d symbols (limit 2097152)\n",
            all["with the blind scan"], all_track["with the blind scan"]
      }'
    ;;
esac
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
