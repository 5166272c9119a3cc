#!/usr/bin/env python3
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

GOAL = 90.0

root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
build = os.path.abspath(os.environ.get("BUILD_DIR", os.path.join(root, "build")))
coverage_dir = os.path.join(build, "coverage")
exclusion_file = os.path.join(root, "dv", "coverage", "exclusions.tsv")
cover_file = os.path.join(root, "dv", "coverage", "cover_points.tsv")
known_file = os.path.join(root, "dv", "tests", "known_failures.txt")

results = []


def report(ok, name, text):
    line = ("PASS " if ok else "FAIL ") + name + (" " + text if ok else " (" + text + ")")
    results.append((ok, name, line))


def read_table(path, columns):
    rows = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != columns or not all(f.strip() for f in fields):
                raise ValueError("%s line %d: expected %d filled columns" % (os.path.relpath(path, root), number, columns))
            rows.append(fields)
    return rows[1:]


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def line_ranges(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


# merge the files of every test
data = sorted(glob.glob(os.path.join(coverage_dir, "data", "*.dat")))
if not data:
    print("FAIL coverage (no coverage files in the build folder, run make test COVERAGE=1 first)")
    sys.exit(1)
merged = os.path.join(coverage_dir, "merged.dat")
merge = subprocess.run(["verilator_coverage", "--write", merged] + data, capture_output=True, text=True)
if merge.returncode != 0:
    print("FAIL coverage (verilator_coverage could not merge %d files: %s)" % (len(data), merge.stderr.strip()[:300]))
    sys.exit(1)

# points of the design, summed over instances
counts = defaultdict(int)
block_lines = {}
user_points = defaultdict(int)
unparsed = 0
with open(merged, errors="replace") as database:
    for line in database:
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            unparsed += 1
            continue
        point = parse_point(match.group(1))
        count = int(match.group(2))
        kind = point.get("page", "").split("/")[0]
        if kind == "v_user":
            user_points[point.get("o", "") + " " + point.get("h", "")] += count
            continue
        source = point.get("f", "")
        if not source.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        key = (source, int(point.get("l", 0)), point.get("n", ""), kind)
        counts[key] += count
        if kind == "v_line":
            block_lines[key] = line_ranges(point.get("S", point.get("l", "")))
if unparsed:
    print("FAIL coverage (%d lines of the merged database not understood)" % unparsed)
    sys.exit(1)

# exclusions, each with its reason
try:
    exclusions = read_table(exclusion_file, 4)
except (OSError, ValueError) as error:
    print("FAIL coverage (exclusions: %s)" % error)
    sys.exit(1)
excluded = set()
for source, line, kind, reason in exclusions:
    first, _, last = line.partition("-")
    first, last = int(first), int(last or first)
    hits = [k for k in counts
            if k[0] == source and first <= k[1] <= last and (kind == "any" or k[3] == "v_" + kind)]
    if not hits:
        report(False, "coverage_exclusions", "%s:%s %s matches no point" % (source, line, kind))
    excluded.update(hits)

# line and branch figures per unit
units = defaultdict(lambda: {"lines": {}, "branches": [0, 0]})
for key, count in counts.items():
    if key in excluded:
        continue
    unit = key[0].split("/")[1] if key[0].count("/") >= 2 else "top"
    if key[3] == "v_branch":
        units[unit]["branches"][0] += count > 0
        units[unit]["branches"][1] += 1
    else:
        for number in block_lines[key]:
            seen = units[unit]["lines"]
            seen[(key[0], number)] = seen.get((key[0], number), False) or count > 0


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# every unit with procedural code must have points; a unit of wiring alone has none
for folder in sorted(glob.glob(os.path.join(root, "rtl", "*", ""))):
    unit = os.path.basename(os.path.dirname(folder))
    sources = glob.glob(os.path.join(folder, "*.v"))
    procedural = any(re.search(r"\balways\b", open(f, errors="replace").read()) for f in sources)
    if procedural and unit not in units:
        report(False, "coverage_" + unit, "no coverage points from any test")

summary = []
for unit in sorted(units):
    lines = units[unit]["lines"]
    line_hit, line_total = sum(lines.values()), len(lines)
    branch_hit, branch_total = units[unit]["branches"]
    line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
    text = "lines %d of %d (%.1f %%), branches %d of %d (%.1f %%)" % (
        line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct)
    ok = line_pct >= GOAL and branch_pct >= GOAL
    report(ok, "coverage_" + unit, text + ("" if ok else ", goal %.0f %%" % GOAL))
    summary.append((unit, line_hit, line_total, branch_hit, branch_total))

# uncovered points for the reader
with open(os.path.join(coverage_dir, "uncovered.txt"), "w") as listing:
    for key in sorted(k for k, c in counts.items() if c == 0 and k not in excluded):
        listing.write("%s:%d %s\n" % (key[0], key[1], key[3][2:]))

# cover points of the test plan
try:
    cover_points = read_table(cover_file, 5)
except (OSError, ValueError) as error:
    print("FAIL coverage (cover points: %s)" % error)
    sys.exit(1)
for name, source, pattern, needed, description in cover_points:
    needed = int(needed)
    if source == "none":
        report(False, "cover_" + name, "no test measures it")
    elif source == "point":
        matching = [c for k, c in user_points.items() if k.split(" ")[0] == pattern]
        if not matching:
            report(False, "cover_" + name, "no cover point %s in the database" % pattern)
        else:
            hit = sum(c > 0 for c in matching)
            total = sum(matching)
            report(total >= needed, "cover_" + name, "%s hit %d times" % (pattern, total))
    elif source.startswith("log:"):
        logs = sorted(glob.glob(os.path.join(build, source[4:])))
        if not logs:
            report(False, "cover_" + name, "no log %s" % source[4:])
            continue
        missing = []
        for expression in pattern.split(" & "):
            found = 0
            for log in logs:
                with open(log, errors="replace") as text:
                    found += sum(1 for line in text if re.search(expression, line))
            if found < needed:
                missing.append("%s seen %d times" % (expression, found))
        text = "in %d logs" % len(logs)
        report(not missing, "cover_" + name, text if not missing else "; ".join(missing) + " " + text)
    else:
        report(False, "cover_" + name, "unknown source %s" % source)

# tally against the known failures
known = {}
if os.path.exists(known_file):
    with open(known_file) as table:
        for line in table:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 2:
                known[fields[0]] = fields[1]
failed = known_count = 0
for ok, name, line in results:
    print(line)
for ok, name, line in results:
    if ok:
        continue
    if name in known:
        print("KNOWN %s: %s" % (name, known[name]))
        known_count += 1
    else:
        failed += 1
total_lines = sum(s[1] for s in summary), sum(s[2] for s in summary)
total_branches = sum(s[3] for s in summary), sum(s[4] for s in summary)
print("coverage: RTL lines %.1f %%, branches %.1f %%, %d test files, %d exclusions" % (
    percent(*total_lines), percent(*total_branches), len(data), len(exclusions)))
print("known failures: %d" % known_count)
print("%d passed, %d failed" % (sum(1 for r in results if r[0]), failed))
sys.exit(1 if failed else 0)
