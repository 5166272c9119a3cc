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

UNIT_TEST = {
    "fe": "fe_p8",
    "cdc": "cdc_p8",
    "cdg": "cdg_p8",
    "tr": "tr_p8",
    "eq": "eq_p8",
    "eqa": "eqa_p8",
    "foe": "foe_p8",
    "cpr": "cpr_p8",
    "fs": "fs_p8",
    "dmap": "dmap_p8",
    "ctl": "ctl_p8",
}


def split_assignment(code):
    stripped = code.lstrip()
    if stripped.startswith(("if", "else", "case", "end")):
        return "", code
    for token in (" <= ", " = "):
        position = code.find(token)
        if position >= 0:
            cut = position + len(token)
            return code[:cut], code[cut:]
    return "", code


def mutate(text):
    prefix, expression = split_assignment(text)
    for old, new in OPERATORS:
        position = expression.find(old)
        if position >= 0:
            return prefix + expression[:position] + new + expression[position + len(old):]
    return None


def main():
    drawn, control, table = sys.argv[1:4]
    control_lines = set(open(control).read().splitlines())
    rows = []
    if os.path.exists(table):
        rows = [line for line in open(table).read().splitlines() if line and not line.startswith("id\t")]
    next_id = len(rows) + 1
    seen = {(r.split("\t")[1], r.split("\t")[2]) for r in rows}
    for entry in open(drawn).read().splitlines():
        path, line, text = entry.split(":", 2)
        if (path, line) in seen:
            continue
        text = text.rstrip()
        new = mutate(text)
        if new is None or new == text:
            continue
        unit = path.split("/")[1]
        kind = "control" if entry in control_lines else "datapath"
        rows.append("\t".join([f"m{next_id:02d}", path, line, kind, text.strip(), new.strip(), UNIT_TEST[unit]]))
        next_id += 1
    with open(table, "w") as handle:
        handle.write("id\tfile\tline\tkind\told\tnew\ttest\n")
        handle.write("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
