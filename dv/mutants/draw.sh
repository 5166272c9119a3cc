#!/usr/bin/env bash
# Draw mutant lines with shuf: half from control logic, half from datapath logic,
# across every unit, and give each line the first operator of the fixed list that
# applies. Appends rows to dv/mutants/mutants.tsv; rows already drawn are kept.
set -eu
cd "$(dirname "$0")/../.."
count=${1:-30}
seed=${2:-sambar}
table=dv/mutants/mutants.tsv
pool=$(mktemp -d)

# candidate lines: logic statements of unit RTL, no declarations or comments
for file in $(ls rtl/*/sbr_*.v | grep -v '^rtl/common/\|^rtl/top/'); do
  grep -nE '(<=|=).*(==|!=|<|>|\+|-|&&|\|\||~|\?|1.b[01])' "$file" |
    grep -vE '^\s*[0-9]+:\s*(//|localparam|parameter|input|output|wire \[|reg |integer|assign [a-z_]+ = \{)' |
    grep -vE ':\s*(assign\s+[a-z_0-9]+\s*=\s*[a-z_0-9]+;)\s*$' |
    grep -vE ':\s*for \(' |
    sed "s|^|$file:|"
done >"$pool/all"

# control logic: the control unit and lines on valid, state, counters, pointers and handshakes
grep -E '^rtl/ctl/|valid|state|count|ptr|pend|ack|load|lock|swap|_en\b|busy|done|phase_acc|wr_|rd_' "$pool/all" >"$pool/control" || true
grep -vxF -f "$pool/control" "$pool/all" >"$pool/data" || true

# each pool in shuffled order; the first lines that take an operator fill its half
shuf --random-source=<(yes "$seed") "$pool/control" >"$pool/control_order"
shuf --random-source=<(yes "$seed") "$pool/data" >"$pool/data_order"

python3 dv/mutants/apply_ops.py "$count" "$pool/control_order" "$pool/data_order" "$table"
rm -rf "$pool"
