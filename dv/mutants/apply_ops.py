#!/usr/bin/env python3
"""Turns drawn lines into mutant rows with the first operator of a fixed list that applies."""
import os
import re
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    (" ? ", " ? ~"),
]

# the units without a testbench of their own take a top-level test of tests/cases
UNIT_TEST = {
    "fe": "top_fe_settings",
    "cdc": "cdc_p8",
    "cdg": "top_cdg_sets",
    "tr": "tr_p8",
    "eq": "top_eq_taps_scheduled",
    "eqa": "eqa_p8",
    "foe": "top_foe_offset_p1g",
    "cpr": "cpr_p8",
    "fs": "top_fs_quad_x0_y1",
    "dmap": "top_dmap_llr_qpsk_top",
    "ctl": "ctl_p8",
}


def split_assignment(code):
    """Returns (head, expression, tail): operators are applied to the expression only."""
    stripped = code.lstrip()
    if stripped.startswith(("if", "else if")):
        start = code.index("(")
        depth = 0
        for position in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                return code[:start], code[start:position + 1], code[position + 1:]
        return "", code, ""
    if stripped.startswith(("else", "case", "end")):
        return "", code, ""
    for token in (" <= ", " = "):
        position = code.find(token)
        if position >= 0:
            cut = position + len(token)
            return code[:cut], code[cut:], ""
    return "", code, ""


def mutate(text):
    head, expression, tail = split_assignment(text)
    for old, new in OPERATORS:
        position = expression.find(old)
        if position >= 0:
            return head + expression[:position] + new + expression[position + len(old):] + tail
    return None


def main():
    count, control_order, data_order, table = int(sys.argv[1]), sys.argv[2], sys.argv[3], sys.argv[4]
    rows = []
    if os.path.exists(table):
        rows = [line for line in open(table).read().splitlines() if line and not line.startswith("id\t")]
    seen = {(r.split("\t")[1], r.split("\t")[2]) for r in rows}
    next_id = len(rows) + 1
    quotas = [("control", control_order, count // 2), ("datapath", data_order, count - count // 2)]
    for kind, order, quota in quotas:
        taken = 0
        for entry in open(order).read().splitlines():
            if taken == quota:
                break
            path, line, text = entry.split(":", 2)
            if (path, line) in seen:
                continue
            text = text.rstrip()
            new = mutate(text)
            if new is None or new == text:
                continue
            unit = path.split("/")[1]
            rows.append("\t".join([f"m{next_id:02d}", path, line, kind, text.strip(), new.strip(), UNIT_TEST[unit]]))
            seen.add((path, line))
            next_id += 1
            taken += 1
    with open(table, "w") as handle:
        handle.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        handle.write("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
