#!/usr/bin/env bash
# Build the top-level harness and run one group of control tests, two at a time.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
group=${1:-target3}
P=${P:-8}
variant=${VARIANT:-metro}
build=${BUILD_DIR:-$root/build}/dv/top_${variant}_p${P}

case $group in
  control)
    runs="top_reset_traffic:+test=reset_traffic:+seed=1
top_soft_reset:+test=soft_reset:+seed=2
top_commit_corners:+test=commit_corners:+seed=3
top_monitors:+test=monitors:+seed=8
top_interrupts:+test=interrupts:+seed=9
top_monitors_neg:+test=monitors:+seed=25:+freq=-1.5e9:+ppm=-150:+cd=-2000
top_long_cycle_swap:+test=long_cycle_swap:+seed=21
top_divergence:+test=divergence:+seed=22
top_divergence_window1:+test=divergence:+seed=29:+div_window=1
top_long_cycle_swap_cd:+test=long_cycle_swap:+seed=30:+cd=2000:+swing=50:+hits=6
top_irq_sources:+test=irq_sources:+seed=23
top_irq_pol_skew:+test=irq_pol_skew:+seed=7
top_irq_slip:+test=irq_slip:+seed=28
top_adc_drops:+test=adc_drops:+seed=24
top_adc_drops_acq:+test=adc_drops_acq:+seed=31
top_settle_outage_relock:+test=adc_drops_acq:+seed=31:+percent=0:+relock=1
top_commit_outage_jump:+test=commit_long_outage:+seed=32:+outage_frames=16:+jump_frames=32800" ;;
  target3)
    runs="top_mod_switch:+test=mod_switch:+seed=5
top_taps_step:+test=taps_step:+seed=6
top_cd_change:+test=cd_change:+seed=7" ;;
  target4)
    runs=""
    seed=10
    for mod in 0 1; do
      for cd in 0 2500 -2500 5000 -5000; do
        name=top_acq_m${mod}_cd${cd}
        runs="$runs$name:+test=acquisition:+mod=$mod:+cd=$cd:+seed=$seed
"
        seed=$((seed + 1))
      done
    done
    for cd in -3700 1200 4900; do
      runs="${runs}top_acq_scan_cd$cd:+test=acquisition:+scan=1:+cd=$cd:+seed=$seed
"
      seed=$((seed + 1))
    done
    runs="${runs}top_relock:+test=relock:+seed=4" ;;
  sweep)
    # about 200 dispersion steps at 800 cycles each, too long for the test suite
    runs="top_cd_sweep:+test=cd_sweep:+seed=26
top_cd_sweep_down:+test=cd_sweep:+seed=27:+from=5000:+to=-5000:+ppm=-120" ;;
  outage)
    # 32,800 frames of 4096 / P cycles each take about two hours of processor time at P = 8
    : "${TEST_TIMEOUT:=28800}"
    runs="top_commit_long_outage:+test=commit_long_outage:+seed=33" ;;
  *)
    echo "unknown group $group (control, target3, target4, sweep, outage)"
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
    +name="$name" ${COVERAGE_DIR:++verilator+coverage+file+$COVERAGE_DIR/$name} >"$build/$name.log" 2>&1
  line=$(grep -E "^(PASS|FAIL) $name( |$)" "$build/$name.log" | tail -1)
  echo "${line:-FAIL $name (no result, see $build/$name.log)} [$((SECONDS - begin)) s]" | tee -a "$results"
}

results=$build/$group.results
: >"$results"

begin=$SECONDS
while read -r spec; do
  [ -z "$spec" ] && continue
  while [ "$(jobs -rp | wc -l)" -ge "${CONTROL_JOBS:-2}" ]; do wait -n; done
  run $(echo "$spec" | tr ':' ' ') &
done <<<"$runs"
wait
echo "INFO $group wall time $((SECONDS - begin)) s"
if [ "$group" = target4 ]; then
  worst() {
    cat "$build"/"$1"*.log | awk '/^RESULT acquisition_symbols/ { if ($3 > w) w = $3 } END { print w + 0 }'
  }
  echo "INFO worst acquisition with known dispersion $(worst top_acq_m) symbols (limit 262144)"
  echo "INFO worst acquisition with the blind scan $(worst top_acq_scan) symbols (limit 2097152)"
fi
! grep -q '^FAIL' "$results"
