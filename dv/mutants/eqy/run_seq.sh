#!/usr/bin/env bash
# Prove a reset-value mutant equivalent from reset with SymbiYosys (k-induction).
# Usage: bash dv/mutants/eqy/run_seq.sh <mutant id>
# eqy compares registers one by one, so a changed reset value that is never observed fails
# there. Here both copies power up in one state and start with a cycle of reset, and the
# mutant's .seq file gives the module, the flip-flops that may differ and the invariant
# that bounds the difference.
set -u
cd "$(dirname "$0")/../../.." || exit 2
root=$(pwd)
id=$1
spec=${SEQ_SPEC:-$root/dv/mutants/eqy/$id.seq}
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
if [ -z "$row" ] || [ ! -f "$spec" ]; then
  echo "FAIL $id (no table row or no $id.seq)"
  exit 1
fi
IFS=$'\t' read -r _ file line _ old new _ <<<"$row"
top=$(awk '$1 == "top" {print $2}' "$spec")
depth=$(awk '$1 == "depth" {print $2}' "$spec")
engine=$(awk '$1 == "engine" {$1 = ""; print substr($0, 2)}' "$spec")

work=${BUILD_DIR:-$root/build}/mut/seq/$id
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

export TMPDIR=/tmp
cd "$work" || exit 2
unit_dir=rtl/$(echo "$file" | cut -d/ -f2)/
sources=$(grep -hv '^[-+]' "$root/rtl/common.f" "$root/rtl/core.f" | grep "^rtl/common/\|^$unit_dir")
read_side() {
  local side=$1
  for source in $sources; do
    echo "read_verilog -sv -I$side/rtl/include -I$side/rtl/common $side/$source"
  done
  echo "hierarchy -top $top"
  echo "proc"
  echo "flatten"
  echo "opt_clean"
  echo "memory_map"
  echo "opt_clean"
}
{
  read_side gold
  echo "write_json plain.json"
  echo "expose -dff"
  echo "write_json exposed.json"
} >ports.ys
yosys -q ports.ys >ports.log 2>&1 || { echo "FAIL $id (read, see $work/ports.log)"; exit 1; }
python3 "$root/dv/mutants/eqy/seq_miter.py" plain.json exposed.json "$spec" >miter.sv ||
  { echo "FAIL $id (miter)"; exit 1; }

{
  echo "[options]"
  echo "mode prove"
  echo "depth ${depth:-2}"
  echo
  echo "[engines]"
  echo "${engine:-smtbmc yices}"
  echo
  echo "[script]"
  for side in gold gate; do
    read_side $side
    echo "expose -dff"
    echo "rename $top $side"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "read_verilog -formal miter.sv"
  echo "prep -top miter"
  echo "flatten"
  echo
  echo "[files]"
  echo "gold"
  echo "gate"
  echo "miter.sv"
} >"$id.sby"
if sby -f "$id.sby" >sby.log 2>&1 && grep -q "DONE (PASS" sby.log; then
  echo "EQUIVALENT $id (from reset)"
  exit 0
fi
echo "FAIL $id (not proven, see $work/sby.log)"
exit 1
