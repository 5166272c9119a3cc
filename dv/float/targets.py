"""Requirement targets 1 and 2: RTL BER curves over 2^20 symbols against theory and the float receiver.

  targets.py target1      DP-QPSK and DP-16QAM in AWGN, RTL and float receiver on the same records, and
                          DP-16QAM with Y 45 degrees behind X at theory + 0.2 dB, BER 1e-2 or less
  targets.py target2      DP-16QAM with all impairments together, against the float AWGN-only curve

For target2, --level sets the ADC level in codes RMS per component of the RTL runs and of the AWGN-only
records (32 by default), and --offsets picks the points in dB from the theoretical Es/N0 at BER 1e-2.

The harness is built by dv/top/run_top.sh --build-only into BUILD_DIR. JOBS simulations run at once.
VARIANT=campus runs the campus harness against the campus float receiver (31 taps, no compensator).
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)

import theory  # noqa: E402

TARGET = 1e-2
OFFSETS = (-0.5, -0.25, 0.0, 0.25, 0.5)
SEEDS = {0: 3, 1: 4}
# dispersion at the range edge of the variant, then the other impairments of target 2
CD_EDGE = {"metro": 5000, "campus": 1000}
IMPAIRMENTS = ("+linewidth=200e3", "+freq=2e9", "+ppm=200", "+sop=50e3")
NAMES = {0: "DP-QPSK", 1: "DP-16QAM"}
# static phase of Y behind X in degrees, which puts both polarizations 22.5 degrees off the axes
POL_PHASE = 45
TAGS = {0: "qpsk", 1: "16qam"}


def result_name(mod):
    prefix = "target1_campus_" if os.environ.get("VARIANT", "metro") == "campus" else "target1_"
    return prefix + TAGS[mod]


def build_dir():
    base = os.environ.get("BUILD_DIR", os.path.join(ROOT, "build"))
    if not os.path.isabs(base):
        base = os.path.join(ROOT, base)
    return base, os.path.join(base, "dv", f"top_{os.environ.get('VARIANT', 'metro')}_p{os.environ.get('P', '8')}")


def build_harness(base):
    env = dict(os.environ, BUILD_DIR=base)
    r = subprocess.run(["bash", os.path.join(ROOT, "dv/top/run_top.sh"), "--build-only"], env=env)
    return r.returncode == 0


def simulate(top, name, mod, esn0, frames, extra, record=None, record_only=False):
    """Runs one link on the harness; returns (result dict or None, seconds, log path)."""
    log = os.path.join(top, name + ".log")
    cmd = [os.path.join(top, "obj", "sbr_tb"), "+verilator+rand+reset+2", f"+verilator+seed+{SEEDS[mod] + 1}",
           "+test=link", f"+name={name}", f"+mod={mod}", f"+esn0={esn0:.3f}", f"+frames={frames}",
           f"+seed={SEEDS[mod]}"] + list(extra)
    if record:
        cmd.append(f"+record={record}")
    if record_only:
        cmd.append("+record_only=1")
    start = time.time()
    with open(log, "w") as f:
        subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    text = open(log).read()
    m = re.search(r"^RESULT esn0 \S+ ber (\S+) bits (\d+) errors (\d+)", text, re.M)
    if m is None:
        fail = re.search(r"^FAIL \S+ \((.*)\)$", text, re.M)
        return {"error": fail.group(1) if fail else "no result"}, seconds, log
    return {"ber": float(m.group(1)), "bits": int(m.group(2)), "errors": int(m.group(3))}, seconds, log


def float_receiver(record):
    variant = os.environ.get("VARIANT", "metro")
    r = subprocess.run([sys.executable, os.path.join(HERE, "rx_float.py"), "--variant", variant, record],
                       capture_output=True, text=True)
    m = re.search(r"^ber (\S+) errors (\d+) bits (\d+)", r.stdout, re.M)
    for ext in (".adc", ".frames", ".txt"):
        if os.path.exists(record + ext):
            os.remove(record + ext)
    if m is None:
        return {"error": r.stdout.strip() or r.stderr.strip()[-200:]}
    return {"ber": float(m.group(1)), "errors": int(m.group(2)), "bits": int(m.group(3))}


def crossing(mod, esn0, ber):
    """Es/N0 at BER 1e-2 of a curve, or theory plus the mean point penalty when it does not cross."""
    good = [(s, b) for s, b in zip(esn0, ber) if b is not None and b > 0]
    if not good:
        return None, "no point"
    s, b = np.array([g[0] for g in good]), np.array([g[1] for g in good])
    x = theory.curve_esn0_at(s, b, TARGET) if len(s) > 1 else None
    if x is not None:
        return x, "interpolated"
    pen = [theory.penalty_db(mod, si, bi) for si, bi in zip(s, b)]
    return theory.esn0_at(mod, TARGET) + float(np.mean(pen)), "mean point penalty (curve does not cross 1e-2)"


def penalty_against(mod, esn0, ber_rtl, ber_ref):
    """SNR penalty of one RTL point against a reference point at the same Es/N0."""
    if not ber_rtl or not ber_ref:
        return None
    return theory.esn0_at(mod, ber_ref) - theory.esn0_at(mod, ber_rtl)


def level_options(args):
    return () if args.level == 32 else (f"+rms_codes={args.level:g}",)


def level_tag(args):
    return "" if args.level == 32 else f"_level{args.level:g}"


def fmt(v, spec):
    return "-" if v is None else format(v, spec)


def run_points(top, jobs, tasks):
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(t[1]): t[0] for t in tasks}
        for fut in concurrent.futures.as_completed(futures):
            results[futures[fut]] = fut.result()
    return results


def target1(args, top):
    work = os.path.join(top, "target1")
    os.makedirs(work, exist_ok=True)
    tasks = []
    for mod in args.mods:
        ref = theory.esn0_at(mod, TARGET)
        for off in OFFSETS:
            esn0 = round(ref + off, 3)
            name = f"target1_m{mod}_{esn0:.2f}"
            record = os.path.join(work, name)

            def job(mod=mod, esn0=esn0, name=name, record=record):
                rtl, seconds, log = simulate(top, name, mod, esn0, args.frames, (), record=record)
                flt = float_receiver(record) if "error" not in rtl else {"error": "no record"}
                return mod, esn0, rtl, flt, seconds, log

            tasks.append(((mod, esn0), job))
    if 1 in args.mods:
        esn0 = round(theory.esn0_at(1, TARGET) + 0.2, 2)
        name = f"target1_m1_pol{POL_PHASE}_{esn0:.2f}"
        record = os.path.join(work, name)

        def pol_job(esn0=esn0, name=name, record=record):
            rtl, seconds, log = simulate(top, name, 1, esn0, args.frames, (f"+pol_phase_deg={POL_PHASE}",), record=record)
            flt = float_receiver(record) if "error" not in rtl else {"error": "no record"}
            return esn0, rtl, flt, seconds, log

        tasks.append((("pol", esn0), pol_job))
    results = run_points(top, args.jobs, tasks)
    pol_rows = [results.pop(k) for k in [k for k in results if k[0] == "pol"]]

    ok = True
    for mod in args.mods:
        ref = theory.esn0_at(mod, TARGET)
        rows = sorted(v for k, v in results.items() if k[0] == mod)
        print(f"{NAMES[mod]}, {args.frames} frames per point, theory Es/N0 at BER 1e-2 {ref:.3f} dB")
        print("  Es/N0 dB   RTL BER     float BER   RTL-theory  RTL-float  float-theory  wall s")
        for _, esn0, rtl, flt, seconds, log in rows:
            rb = rtl.get("ber")
            fb = flt.get("ber")
            note = "" if rb is not None else f"  RTL: {rtl['error']} ({log})"
            if fb is None and rb is not None:
                note = f"  float: {flt['error']}"
            print(f"  {esn0:8.3f}  {fmt(rb, '10.4e')}  {fmt(fb, '10.4e')}  "
                  f"{fmt(theory.penalty_db(mod, esn0, rb) if rb else None, '+10.3f')}  "
                  f"{fmt(penalty_against(mod, esn0, rb, fb), '+9.3f')}  "
                  f"{fmt(theory.penalty_db(mod, esn0, fb) if fb else None, '+12.3f')}  {seconds:6.0f}{note}")
        xr, how_r = crossing(mod, [r[1] for r in rows], [r[2].get("ber") for r in rows])
        xf, how_f = crossing(mod, [r[1] for r in rows], [r[3].get("ber") for r in rows])
        if xr is None or xf is None:
            print(f"FAIL {result_name(mod)} (no RTL or float point measured)")
            ok = False
            continue
        pt, pf = xr - ref, xr - xf
        print(f"  at BER 1e-2: RTL {xr:.3f} dB ({how_r}), float {xf:.3f} dB ({how_f})")
        verdict = "PASS" if pt <= 0.2 and pf <= 0.1 else "FAIL"
        ok = ok and verdict == "PASS"
        print(f"{verdict} {result_name(mod)} (penalty {pt:+.3f} dB against theory, limit 0.2 dB; "
              f"{pf:+.3f} dB against the float receiver, limit 0.1 dB)")
    for esn0, rtl, flt, seconds, log in pol_rows:
        rb, fb = rtl.get("ber"), flt.get("ber")
        print(f"{NAMES[1]} with Y {POL_PHASE} degrees behind X, {args.frames} frames, Es/N0 {esn0:.2f} dB "
              f"(theory BER {theory.ber(1, esn0):.4e}): RTL {fmt(rb, '.4e')}, float {fmt(fb, '.4e')}, {seconds:.0f} s")
        if rb is None:
            print(f"FAIL {result_name(1)}_pol{POL_PHASE} (RTL: {rtl['error']}, {log})")
            ok = False
            continue
        verdict = "PASS" if rb <= TARGET else "FAIL"
        ok = ok and verdict == "PASS"
        print(f"{verdict} {result_name(1)}_pol{POL_PHASE} (BER {rb:.4e} over {rtl['bits']} bits at {esn0:.2f} dB, "
              f"limit {TARGET:.0e})")
    return 0 if ok else 1


def target2(args, top):
    work = os.path.join(top, "target2")
    os.makedirs(work, exist_ok=True)
    mod = 1
    cd = CD_EDGE[os.environ.get("VARIANT", "metro")]
    level = level_options(args)
    combined = (f"+cd={cd}",) + IMPAIRMENTS + level
    ref = theory.esn0_at(mod, TARGET)
    tasks = []
    for off in args.offsets:
        esn0 = round(ref + off, 3)
        name = f"target2{level_tag(args)}_{esn0:.2f}"
        record = os.path.join(work, name + "_awgn")

        def rtl_job(esn0=esn0, name=name):
            return simulate(top, name, mod, esn0, args.frames, combined)

        def float_job(esn0=esn0, name=name, record=record):
            simulate(top, name + "_awgn", mod, esn0, args.frames, level, record=record, record_only=True)
            return float_receiver(record)

        tasks.append((("rtl", esn0), rtl_job))
        tasks.append((("float", esn0), float_job))
    results = run_points(top, args.jobs, tasks)

    points = sorted({k[1] for k in results})
    print(f"{NAMES[mod]} with dispersion {cd:,} ps/nm (loaded), 200 kHz linewidth, 2 GHz offset, 200 ppm, "
          f"50 krad/s SOP rotation, {args.frames} frames per point, ADC level {args.level:g} codes RMS")
    print("  Es/N0 dB   RTL BER     float AWGN  RTL-theory  RTL-float  wall s")
    rtl_ber, flt_ber = [], []
    for esn0 in points:
        rtl, seconds, log = results[("rtl", esn0)]
        flt = results[("float", esn0)]
        rb, fb = rtl.get("ber"), flt.get("ber")
        rtl_ber.append(rb)
        flt_ber.append(fb)
        note = "" if rb is not None else f"  RTL: {rtl['error']} ({log})"
        if fb is None:
            note += f"  float: {flt['error']}"
        print(f"  {esn0:8.3f}  {fmt(rb, '10.4e')}  {fmt(fb, '10.4e')}  "
              f"{fmt(theory.penalty_db(mod, esn0, rb) if rb else None, '+10.3f')}  "
              f"{fmt(penalty_against(mod, esn0, rb, fb), '+9.3f')}  {seconds:6.0f}{note}")
    xr, how_r = crossing(mod, points, rtl_ber)
    xf, how_f = crossing(mod, points, flt_ber)
    result = "target2" + level_tag(args)
    if xr is None or xf is None:
        print(f"FAIL {result} (no RTL or float point measured)")
        return 1
    pen = xr - xf
    print(f"  at BER 1e-2: RTL {xr:.3f} dB ({how_r}), float AWGN-only {xf:.3f} dB ({how_f})")
    verdict = "PASS" if pen <= 0.5 else "FAIL"
    print(f"{verdict} {result} (penalty {pen:+.3f} dB against the float AWGN-only result, limit 0.5 dB)")
    return 0 if verdict == "PASS" else 1


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("target", choices=("target1", "target2"))
    ap.add_argument("--frames", type=int, default=256)
    ap.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    ap.add_argument("--mods", default="0,1", help="target1 only: 0 QPSK, 1 16QAM")
    ap.add_argument("--no-build", action="store_true")
    ap.add_argument("--level", type=float, default=32.0, help="target2 only: ADC codes RMS per component")
    ap.add_argument("--offsets", default=",".join(str(o) for o in OFFSETS),
                    help="target2 only: points in dB from the theoretical Es/N0 at BER 1e-2")
    args = ap.parse_args()
    args.mods = [int(m) for m in args.mods.split(",")]
    args.offsets = [float(o) for o in args.offsets.split(",")]
    base, top = build_dir()
    if not args.no_build and not build_harness(base):
        print(f"FAIL {args.target} (harness build, see {top}/build.log)")
        return 1
    start = time.time()
    rc = target1(args, top) if args.target == "target1" else target2(args, top)
    print(f"INFO {args.target} wall time {time.time() - start:.0f} s with {args.jobs} jobs")
    return rc


if __name__ == "__main__":
    sys.exit(main())
