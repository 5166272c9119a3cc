#!/usr/bin/env python3
"""Replaces the old text with the new text on the drawn line, or on the nearest line within
40 lines that holds exactly that text, so that edits above it do not lose the mutant.
Fails when the old text is gone."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
candidates = [i for i in range(max(0, line - 41), min(len(lines), line + 40)) if lines[i].strip() == old]
if not candidates:
    sys.exit(1)
target = min(candidates, key=lambda i: abs(i - (line - 1)))
lines[target] = lines[target].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
