#!/usr/bin/env python3
"""Replaces the old text with the new text on one line of a file; fails if the old text is gone."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if line > len(lines) or old not in lines[line - 1]:
    sys.exit(1)
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
