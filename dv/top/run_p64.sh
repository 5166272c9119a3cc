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
    +name="$name" </dev/null >"$build/$name.log" 2>&1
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

  # test lists, renamed for campus
  local lists=tests/cases/p64.txt
  [ "$variant" = metro ] && lists="$lists tests/cases/p64_metro.txt"
  local runs list
  for list in $lists; do
    [ -f "$list" ] || { echo "FAIL ${prefix}_lists (no $list)" | tee -a "$results"; return; }
  done
  # shellcheck disable=SC2086
  runs=$(grep -hEv '^[[:space:]]*(#|$)' $lists | sed "s/^top_p64_/${prefix}_/")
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
  ber_tests=$(echo "$runs" | awk '$1 ~ /_(awgn|ppm)_/ && $1 !~ /_model/ { print $1 }')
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
