"""SNR penalty at BER 1e-2 of measured BER curves against theory and against each other.

  penalty.py float --mod 0 --esn0 6.8,7.3,7.8      run the float receiver on channel records
  penalty.py compare --mod 0 --rtl rtl.csv --float float.csv

A curve file holds one "esn0,ber" line per point (further columns are ignored).
"""

import argparse
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)

import rx_float  # noqa: E402
import theory  # noqa: E402

TARGET = 1e-2


def read_curve(path):
    points = []
    with open(path) as f:
        for line in f:
            fields = line.strip().split(",")
            if len(fields) >= 2 and not line.startswith("#"):
                points.append((float(fields[0]), float(fields[1])))
    points.sort()
    return np.array([p[0] for p in points]), np.array([p[1] for p in points])


def chgen_binary(build):
    exe = os.path.join(build, "chgen")
    if not os.path.exists(exe):
        src = [os.path.join(ROOT, "dv/top/channel", f) for f in ("chgen.cpp", "channel.cpp", "frame.cpp", "fft.cpp")]
        subprocess.run(["g++", "-std=c++17", "-O2", "-o", exe] + src, check=True)
    return exe


def report(name, mod, esn0, ber):
    ref = theory.esn0_at(mod, TARGET)
    for s, b in zip(esn0, ber):
        print(f"{name} point {s:.3f} dB BER {b:.4e} penalty {theory.penalty_db(mod, s, b):+.3f} dB")
    x = theory.curve_esn0_at(esn0, ber, TARGET) if len(esn0) > 1 else None
    if x is None:
        pen = [theory.penalty_db(mod, s, b) for s, b in zip(esn0, ber)]
        x = ref + float(np.mean(pen))
        print(f"{name} does not cross BER 1e-2; mean point penalty used")
    print(f"{name} Es/N0 at BER 1e-2: {x:.3f} dB, penalty against theory {x - ref:+.3f} dB")
    return x


def cmd_float(args):
    build = args.build
    os.makedirs(build, exist_ok=True)
    exe = chgen_binary(build)
    rows = []
    for s in [float(v) for v in args.esn0.split(",")]:
        prefix = os.path.join(build, f"curve_m{args.mod}_{s:.2f}")
        cmd = [exe, f"symbols={args.symbols}", f"mod={args.mod}", f"esn0={s}", f"seed={args.seed}", f"out={prefix}"]
        if args.cd:
            cmd.append(f"cd={args.cd}")
        subprocess.run(cmd, check=True)
        result = rx_float.run(prefix)
        if "error" in result:
            print(f"float point {s:.3f} dB failed: {result['error']}")
            continue
        rows.append((s, result["ber"], result["bits"]))
        for ext in (".adc", ".frames", ".txt"):
            os.remove(prefix + ext)
    if args.out:
        with open(args.out, "w") as f:
            for s, b, n in rows:
                f.write(f"{s},{b},{n}\n")
    if rows:
        report("float", args.mod, np.array([r[0] for r in rows]), np.array([r[1] for r in rows]))
    return 0 if rows else 1


def cmd_compare(args):
    xr = report("rtl", args.mod, *read_curve(args.rtl))
    xf = report("float", args.mod, *read_curve(args.float))
    print(f"rtl against float model: {xr - xf:+.3f} dB")
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = ap.add_subparsers(dest="cmd", required=True)
    f = sub.add_parser("float")
    f.add_argument("--mod", type=int, default=0)
    f.add_argument("--esn0", required=True)
    f.add_argument("--symbols", type=int, default=1 << 19)
    f.add_argument("--seed", type=int, default=1)
    f.add_argument("--cd", type=float, default=0.0)
    f.add_argument("--out")
    f.add_argument("--build", default=os.path.join(ROOT, "build/dv/float"))
    c = sub.add_parser("compare")
    c.add_argument("--mod", type=int, default=0)
    c.add_argument("--rtl", required=True)
    c.add_argument("--float", required=True)
    args = ap.parse_args()
    return cmd_float(args) if args.cmd == "float" else cmd_compare(args)


if __name__ == "__main__":
    sys.exit(main())
