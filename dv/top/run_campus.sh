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

# test lists: name, then the harness options
cases() {
  grep -hEv '^[[:space:]]*(#|$)' "$@"
}
for list in tests/cases/campus_quick.txt tests/cases/campus_short.txt tests/cases/campus_full.txt; do
  [ -f "$list" ] || { echo "FAIL top_campus_lists (no $list)"; rm -f "$results"; exit 1; }
done

if [ "$group" = short ]; then
  VARIANT=campus P=$P bash dv/top/run_top.sh --build-only || {
    echo "FAIL top_campus_build (harness build, see $build/build.log)"
    exit 1
  }
  campus_tests=$(cases tests/cases/campus_quick.txt tests/cases/campus_short.txt)
else
  VARIANT=campus P=$P bash dv/top/run_top.sh | sed -E 's/^(PASS|FAIL) top_/\1 top_campus_/' | tee "$results"
  campus_tests=$(cases tests/cases/campus_quick.txt tests/cases/campus_full.txt)
fi

run() {
  local name=$1
  shift
  timeout 2400 "$build/obj/sbr_tb" +verilator+rand+reset+2 "$@" +name="$name" </dev/null >"$build/$name.log" 2>&1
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
