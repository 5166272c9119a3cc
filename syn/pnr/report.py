#!/usr/bin/env python3
"""Usage: syn/pnr/report.py TOP [TOP ...]  (for example sbr_fs_lane sbr_ctl)

A missing report or section fails, and so does a DRC or antenna violation, an open net or a
negative setup or hold slack at either corner. The run time is the sum of the flow steps'
wall-clock times and the memory the largest peak of a step.
"""
import json
import os
import re
import sys

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"no report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def find(pattern, text, what, path):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"no {what} in {path}")
    return match.group(1)


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"no {key} in {path}")
    return data[key]


def effort(logs):
    """Wall-clock time summed over the flow steps and the largest peak memory of any step."""
    if not os.path.isdir(logs):
        raise Missing(f"no log folder {logs}")
    seconds = 0.0
    peak = 0
    steps = 0
    for name in sorted(os.listdir(logs)):
        if not name.endswith(".log") or name.endswith(".tmp.log"):
            continue
        path = os.path.join(logs, name)
        match = re.search(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          read(path), re.MULTILINE)
        if not match:
            raise Missing(f"no elapsed time in {path}")
        value = 0.0
        for part in match.group(1).split(":"):
            value = value * 60 + float(part)
        seconds += value
        peak = max(peak, int(match.group(2)))
        steps += 1
    if not steps:
        raise Missing(f"no step logs in {logs}")
    return seconds, peak


def summarize(work, top):
    logs = os.path.join(work, "logs", "asap7", f"{top}_p8", "base")
    reports = os.path.join(work, "reports", "asap7", f"{top}_p8", "base")
    row = {"top": top}

    path = os.path.join(reports, "synth_stat.txt")
    row["synth_cells"] = int(find(r"^\s*(\d+)\s+\S+\s+cells\s*$", read(path), "cell count", path))

    # cell usage table of the final report
    path = os.path.join(logs, "6_report.log")
    text = read(path)
    total = int(find(r"^\s*Total\s+(\d+)", text, "cell usage total", path))
    fill = int(find(r"^\s*Fill cell\s+(\d+)", text, "fill cell count", path))
    row["cells"] = total - fill
    row["flops"] = int(find(r"^\s*Sequential cell\s+(\d+)", text, "sequential cell count", path))

    path = os.path.join(logs, "5_2_route.json")
    row["drc"] = int(metric(path, "detailedroute__route__drc_errors"))
    row["antenna"] = int(metric(path, "detailedroute__antenna__violating__nets"))
    row["antenna"] += int(metric(path, "detailedroute__antenna__violating__pins"))

    # violations left after each iteration of the detailed router
    path = os.path.join(logs, "5_2_route.log")
    row["iterations"] = [int(count) for count in
                         re.findall(r"Number of violations = (\d+)\.", read(path))]
    if not row["iterations"]:
        raise Missing(f"no router iteration in {path}")

    path = os.path.join(reports, "6_corners.rpt")
    text = read(path)
    row["routed"] = find(r"^routed (\d)$", text, "routing state", path) == "1"
    for corner in CORNERS:
        for check, name in (("max", "setup"), ("min", "hold")):
            value = find(rf"^corner {corner} {check} worst slack (-?[\d.]+)$", text,
                         f"{corner} {name} slack", path)
            row[f"{name}_{corner}"] = float(value)
    row["seconds"], row["peak_kb"] = effort(logs)
    return row


def main():
    tops = sys.argv[1:]
    if not tops:
        print(__doc__.strip())
        return 2
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    work = os.path.join(os.environ.get("BUILD_DIR", os.path.join(root, "build")), "syn", "pnr")

    status = 0
    print(f"{'top':24} {'synth':>7} {'cells':>7} {'flops':>6} {'drc':>4} {'ant':>4} {'nets':>5} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'min':>5} {'GB':>5}  "
          f"router violations")
    for top in tops:
        try:
            row = summarize(work, top)
        except (Missing, ValueError) as error:
            print(f"FAIL {top} ({error})")
            status = 1
            continue
        slacks = [row[f"{name}_{corner}"] for corner in CORNERS for name in ("setup", "hold")]
        print(f"{top:24} {row['synth_cells']:7d} {row['cells']:7d} {row['flops']:6d} "
              f"{row['drc']:4d} {row['antenna']:4d} {'all' if row['routed'] else 'open':>5} "
              f"{row['setup_WC']:9.2f} {row['hold_WC']:8.2f} "
              f"{row['setup_BC']:9.2f} {row['hold_BC']:8.2f} "
              f"{row['seconds'] / 60:5.0f} {row['peak_kb'] / 1048576:5.1f}  "
              f"{' '.join(str(count) for count in row['iterations'])}")
        faults = []
        if row["drc"]:
            faults.append(f"{row['drc']} DRC violations")
        if row["antenna"]:
            faults.append(f"{row['antenna']} antenna violations")
        if not row["routed"]:
            faults.append("open nets")
        if min(slacks) < 0:
            faults.append("negative slack")
        if faults:
            print(f"FAIL {top} ({', '.join(faults)})")
            status = 1
        else:
            print(f"PASS {top}")
    return status


if __name__ == "__main__":
    sys.exit(main())
