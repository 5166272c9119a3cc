#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test there.
# Only rows of the units listed in dv/mutants/units.txt run. The test is a unit test of
# dv/unit or a top-level test of tests/cases. A mutant is killed when
# its test fails; a build error or a wall-clock time-out is reported and is no kill.
# A survivor is resolved only by a proof listed in dv/mutants/equivalent.tsv (run by
# make mutant-proofs) or by one of at most two waivers in dv/mutants/waivers.tsv.
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
units=dv/mutants/units.txt
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
jobs=${JOBS:-$(nproc)}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
# every copy sits at the same depth under the work folder, so a compiler cache keyed on
# relative paths shares the unchanged objects between mutants
export CCACHE_BASEDIR=$work

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/tests" "$copy/"
  if ! python3 "$root/dv/mutants/patch_line.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "$id LINE-GONE $file:$line"
    return
  fi
  # With COVERAGE=1 each mutant is built with the coverage instrumentation of the unit tests, so
  # that the compiler cache left by the tests serves every module that the mutant does not touch.
  local coverage_dir=""
  if [ "${COVERAGE:-0}" = 1 ]; then
    coverage_dir=$copy/coverage
    mkdir -p "$coverage_dir"
  fi
  local rc
  if [ -f "$copy/dv/unit/$test/tb.f" ]; then
    BUILD_DIR=$copy/build COVERAGE_DIR=$coverage_dir timeout 1500 bash "$copy/dv/scripts/run_unit.sh" "$test" \
      >"$copy/out.txt" 2>&1
    rc=$?
  else
    # A top-level test runs on a mutated copy of the harness. The objects of the harness that the
    # tests built are copied in first, so that only what the mutant changes is compiled, and with
    # COVERAGE=1 the copy is instrumented as the tests build it.
    local harness=$build/dv/top_metro_p8/obj
    mkdir -p "$copy/build/dv/top_metro_p8"
    [ -d "$harness" ] && cp -a "$harness" "$copy/build/dv/top_metro_p8/"
    BUILD_DIR=$copy/build COVERAGE_DIR=$coverage_dir COVERAGE_TOP=0 timeout "${MUTANT_TIMEOUT:-3000}" \
      bash "$copy/dv/top/run_top.sh" --one "$test" >"$copy/out.txt" 2>&1
    rc=$?
  fi
  if [ $rc -eq 124 ]; then
    echo "$id TIMEOUT $test"
  elif grep -q '(build\|(harness build' "$copy/out.txt"; then
    echo "$id NO-BUILD $test"
  elif grep -q '^FAIL' "$copy/out.txt"; then
    echo "$id KILLED $test"
  else
    echo "$id SURVIVED $test"
  fi
  rm -rf "$copy"
}
export -f run_one
build=${BUILD_DIR:-$root/build}
export root work build

tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  unit=$(echo "$file" | cut -d/ -f2)
  if grep -qx "$unit" "$units" 2>/dev/null; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort >"$work/results"

cat "$work/results"
killed=$(grep -c ' KILLED ' "$work/results")
total=$(wc -l <"$work/results")
bad=0
while read -r id status rest; do
  case $status in
    KILLED) ;;
    SURVIVED)
      if grep -q "^$id	" "$equivalent" 2>/dev/null; then
        echo "$id survived, proved equivalent: $(grep "^$id	" "$equivalent" | cut -f2)"
      elif grep -q "^$id	" "$waivers" 2>/dev/null; then
        echo "$id survived, waived: $(grep "^$id	" "$waivers" | cut -f2)"
      else
        bad=$((bad + 1))
      fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
done <"$work/results"
waived=$(tail -n +2 "$waivers" 2>/dev/null | grep -c .)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived waivers, at most 2 are allowed"
  bad=$((bad + 1))
fi
echo "mutants: $killed of $total killed, $bad unresolved"
[ "$total" -gt 0 ] && [ "$bad" -eq 0 ]
