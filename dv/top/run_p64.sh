#!/usr/bin/env bash
# Build the top-level harness at P = 64 for each variant given (metro by default) and run the model,
# BER and loop tests, P64_JOBS (2) at a time, then tally the failures against
# dv/tests/known_failures.txt. P64_TESTS selects tests by name.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
known=dv/tests/known_failures.txt
budget=262144
# the generated model is about 16 times the size of the P = 8 one, so it is compiled without
# optimization unless OPT_FAST says otherwise
export OPT_FAST=${OPT_FAST:--O0}

run() {
  local name=$1
  shift
  local start=$SECONDS
  local seed
  seed=$(printf '%s\n' "$@" | sed -n 's/^+seed=//p')
  timeout "${TEST_TIMEOUT:-5400}" "$build/obj/sbr_tb" +verilator+rand+reset+2 +verilator+seed+"${seed:-1}" "$@" \
    +name="$name" >"$build/$name.log" 2>&1
  # the model test prints one line per unit
  local lines
  lines=$(grep -E "^(PASS|FAIL) $name(_[a-z]+)?( |$)" "$build/$name.log")
  echo "${lines:-FAIL $name (no result, see $build/$name.log)}" | sed "s/\$/ [$((SECONDS - start)) s]/" |
    tee -a "$results"
}

run_variant() {
  variant=$1
  build=${BUILD_DIR:-$root/build}/dv/top_${variant}_p64
  results=$build/p64.results
  prefix=top_p64
  [ "$variant" = campus ] && prefix=top_campus_p64
  mkdir -p "$build"
  : >"$results"

  # name, then the harness options; acquisition takes longer than its budget at P = 64, so the BER
  # tests get 2^20 symbols for it and the first frame is checked against the budget separately
  local runs="${prefix}_model +test=model +seed=2 +cycles=14000
${prefix}_model_ppm_p200 +test=model +seed=12 +ppm=200 +cycles=14000
${prefix}_model_ppm_m200 +test=model +seed=13 +ppm=-200 +cycles=14000
${prefix}_model_chain_qpsk +test=model_chain +mod=0 +seed=7 +frames=4 +cycles=14000
${prefix}_model_chain_16qam +test=model_chain +mod=1 +seed=8 +frames=4 +cycles=14000
${prefix}_model_chain_ppm_p200 +test=model_chain +mod=0 +seed=7 +ppm=200 +frames=4 +cycles=14000
${prefix}_awgn_qpsk +test=awgn_qpsk +seed=3 +frames=8 +acq_symbols=1048576
${prefix}_awgn_16qam +test=awgn_16qam +seed=4 +frames=8 +acq_symbols=1048576
${prefix}_ppm_p200 +test=link +ppm=200 +esn0=12 +seed=19 +frames=8 +acq_symbols=1048576 +max_penalty=0.7
${prefix}_ppm_m200 +test=link +ppm=-200 +esn0=12 +seed=20 +frames=8 +acq_symbols=1048576 +max_penalty=0.7"
  if [ "$variant" = metro ]; then
    runs="$runs
${prefix}_loops_p200 +test=loops +seed=31 +ppm=200 +freq=2e9 +linewidth=200e3 +hold_symbols=524288
${prefix}_loops_m200 +test=loops +seed=32 +ppm=-200 +freq=-2e9 +linewidth=200e3 +hold_symbols=524288"
  fi
  [ -n "${P64_TESTS:-}" ] && runs=$(echo "$runs" | grep -E "^(${P64_TESTS// /|}) ")

  local begin=$SECONDS
  VARIANT=$variant P=64 bash dv/top/run_top.sh --build-only || {
    echo "FAIL ${prefix}_build (see $build/build.log)" | tee -a "$results"
    return
  }
  echo "INFO $variant build $((SECONDS - begin)) s"

  begin=$SECONDS
  local name options
  while read -r name options; do
    [ -z "$name" ] && continue
    while [ "$(jobs -rp | wc -l)" -ge "${P64_JOBS:-2}" ]; do wait -n; done
    # shellcheck disable=SC2086
    run "$name" $options &
  done <<<"$runs"
  wait
  echo "INFO $variant tests $((SECONDS - begin)) s"

  # first frame of every BER test against the acquisition budget
  local ber_tests worst
  ber_tests=$(echo "$runs" | awk '$1 ~ /_(awgn|ppm)_/ { print $1 }')
  [ -z "$ber_tests" ] && return
  worst=$(for name in $ber_tests; do grep -h '^INFO first frame at' "$build/$name.log"; done 2>/dev/null |
    awk '{ if ($5 > w) w = $5 } END { print w + 0 }')
  if [ "$worst" -eq 0 ]; then
    echo "FAIL ${prefix}_acquisition (no first frame logged)" | tee -a "$results"
  elif [ "$worst" -gt "$budget" ]; then
    echo "FAIL ${prefix}_acquisition (first frame after $worst symbols, limit $budget)" | tee -a "$results"
  else
    echo "PASS ${prefix}_acquisition (worst $worst symbols)" | tee -a "$results"
  fi
}

for variant in "${@:-metro}"; do
  run_variant "$variant"
done

passed=0
failed=0
for variant in "${@:-metro}"; do
  results=${BUILD_DIR:-$root/build}/dv/top_${variant}_p64/p64.results
  passed=$((passed + $(grep -c '^PASS' "$results")))
  while read -r result name _; do
    [ "$result" = FAIL ] || continue
    reason=$(awk -F'\t' -v n="$name" '$1 == n { print $2 }' "$known")
    if [ -n "$reason" ]; then
      echo "KNOWN $name: $reason"
    else
      failed=$((failed + 1))
    fi
  done <"$results"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
