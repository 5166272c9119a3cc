#!/usr/bin/env bash
# Prove one mutant of the table equivalent to the original RTL with eqy.
# Usage: bash dv/mutants/eqy/run_eqy.sh <mutant id>
# The gold tree is a copy of rtl/, the gate tree the same copy with the table row applied;
# the row's .eqy file in this folder names both with paths relative to the work folder.
set -u
cd "$(dirname "$0")/../../.." || exit 2
root=$(pwd)
id=$1
config=$root/dv/mutants/eqy/$id.eqy
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
if [ -z "$row" ] || [ ! -f "$config" ]; then
  echo "FAIL $id (no table row or no $id.eqy)"
  exit 1
fi
IFS=$'\t' read -r _ file line _ old new _ <<<"$row"

work=${BUILD_DIR:-$root/build}/mut/eqy/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
if ! python3 dv/mutants/patch_line.py "$work/gate/$file" "$line" "$old" "$new"; then
  echo "FAIL $id (mutant line not found in $file)"
  exit 1
fi
if cmp -s "$work/gold/$file" "$work/gate/$file"; then
  echo "FAIL $id (gate copy is unchanged)"
  exit 1
fi

# abc hangs with a long temporary path
export TMPDIR=/tmp
cp "$config" "$work/"
cd "$work" || exit 2
eqy -f -j 2 "$id.eqy" >eqy.log 2>&1
if [ -f "$id/PASS" ]; then
  echo "EQUIVALENT $id"
  exit 0
fi
echo "FAIL $id (not proven, see $work/eqy.log)"
exit 1
