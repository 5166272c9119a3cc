#!/usr/bin/env bash
# Run every proof of dv/formal (each .sby file, all its prove and cover tasks) and print one
# PASS or FAIL line per task. An undecided proof, a time-out or a missing tool is a failure.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
export TMPDIR=/tmp
work=${BUILD_DIR:-$root/build}/formal
mkdir -p "$work"
limit=${FORMAL_TIMEOUT:-1800}

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL formal ($tool not found)"
    exit 1
  fi
done

status=0
for spec in dv/formal/*.sby; do
  name=$(basename "$spec" .sby)
  # every task of the file, each named after its group (prove or cover)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/{s/ .*//;p}}' "$spec")
  for task in $tasks; do
    group=${task%%_*}
    begin=$SECONDS
    timeout "$limit" sby -f -d "$work/${name}_$task" "$spec" "$task" >"$work/${name}_$task.log" 2>&1
    rc=$?
    seconds=$((SECONDS - begin))
    done_line=$(grep -o 'DONE ([A-Z]*' "$work/${name}_$task.log" | tail -1 | sed 's/DONE (//')
    engine=$(sed -n "s/^$group: \(abc\|smtbmc\) /\1 /p" "$spec")
    depth=$(sed -n "s/^$group: depth //p" "$spec")
    case $group in
      prove) kind="unbounded, $engine${depth:+, induction depth $depth}" ;;
      cover) kind="depth $depth, $engine" ;;
    esac
    if [ $rc -eq 124 ]; then
      echo "FAIL formal_${name}_$task (no result within $limit s, see $work/${name}_$task.log)"
      status=1
    elif [ "$done_line" = PASS ] && [ $rc -eq 0 ]; then
      echo "PASS formal_${name}_$task ($kind, $seconds s)"
    else
      failed=$(grep -oE '(failed assertion|unreached cover statement) [^ ]* at [^ ]*' "$work/${name}_$task.log" | head -3 | tr '\n' ';')
      echo "FAIL formal_${name}_$task (${done_line:-no result}, $kind${failed:+, $failed} see $work/${name}_$task.log)"
      status=1
    fi
  done
done
exit $status
