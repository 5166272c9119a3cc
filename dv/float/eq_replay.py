"""Equalizer output error against least squares on a stream dump, and a float64 replay of DD adaptation.

  eq_replay.py PREFIX [--ntaps 31] [--steps 8,9] [--grids 1,2,0]

PREFIX is a harness run written with +record and +dump_streams=PREFIX.streams. The replay starts
from the least-squares taps and steps them with one error in eight symbols, the DD loop delay and
gain, on the dumped input and decisions. A grid of g puts the taps on g times the equalizer grid
of 256 per unit gain from input to output units, and 0 leaves them unrounded.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import rx_float as rx  # noqa: E402
import stages  # noqa: E402

LOOP_DELAY = 51
GAIN_PERIOD = 1024


def error_power(v, s, chunk=512):
    """Mean squared error against s after a complex gain per chunk, relative to the symbol energy."""
    n = len(v) // chunk * chunk
    v, s = v[:n].reshape(-1, chunk), s[:n].reshape(-1, chunk)
    g = np.sum(v * np.conj(s), axis=1) / np.sum(np.abs(s) ** 2, axis=1)
    return np.mean(np.abs(v / g[:, None] - s) ** 2) / np.mean(np.abs(s) ** 2)


def replay(rows, decisions, h, step, grid):
    """Output at the error symbols of the DD loop, in output units (512 per unit)."""
    scale = 256 * max(grid, 1)
    taps = h * 512 * 64
    pending = []
    out = np.zeros(decisions.shape, dtype=complex)
    gain, power, count = 1.0, 0.0, 0
    for i in range(len(rows)):
        if len(pending) > LOOP_DELAY:
            taps = taps - pending.pop(0)
        used = taps
        if grid:
            q = taps * scale / 256
            used = (np.floor(q.real + 0.5) + 1j * np.floor(q.imag + 0.5)) * 256 / scale
        y = np.round(rows[i] @ used / 64.0)
        out[i] = y
        e = 4.0 * (np.round(y * gain) - decisions[i])
        pending.append(np.outer(np.conj(rows[i]), e) * 2.0 ** -(step + 14))
        power += np.sum(np.abs(e / 2048.0) ** 2) / 2
        count += 1
        if count == GAIN_PERIOD:
            gain, power, count = 1.0 - power / count, 0.0, 0
    return out


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("prefix")
    ap.add_argument("--ntaps", type=int, default=31)
    ap.add_argument("--steps", default="8,9")
    ap.add_argument("--grids", default="1,2,0")
    ap.add_argument("--segments", type=int, default=8)
    args = ap.parse_args()
    ntaps = args.ntaps
    p = int(os.environ.get("P", "8"))

    _, frames, meta = rx.load(args.prefix)
    tx, _ = stages.transmitted(frames, meta)
    st = stages.read_indexed_streams(args.prefix + ".streams", p)
    in_base, in_x, in_y = st[0]
    eq_base, eq_x, eq_y = st[1]
    fb_base, fb_x, fb_y = st[3]

    # output J filters input samples 2J + 1 (tap 0) down to 2J + 2 - NTAPS
    first = max(in_base + ntaps, eq_base, fb_base) + 2048
    last = min(in_base + len(in_x) // 2 - 4, eq_base + len(eq_x), fb_base + len(fb_x)) - 2048
    index = np.arange(first, last)
    target = []
    for v in (eq_x, eq_y):
        lag, pol, _ = stages.lag_of(v, tx)
        target.append(tx[pol, index - eq_base - lag])
    target = np.stack(target, axis=1)

    def rows_of(js):
        k = 2 * (js - in_base)[:, None] + 1 - np.arange(ntaps)[None, :]
        return np.concatenate([in_x[k], in_y[k]], axis=1)

    # least squares over the same window
    block = 1 << 16
    r = np.zeros((2 * ntaps, 2 * ntaps), dtype=complex)
    q = np.zeros((2 * ntaps, 2), dtype=complex)
    for a in range(0, len(index), block):
        rows = rows_of(index[a : a + block])
        r += rows.conj().T @ rows
        q += rows.conj().T @ target[a : a + block]
    h = np.linalg.solve(r, q)
    ls = np.concatenate([rows_of(index[a : a + block]) @ h for a in range(0, len(index), block)])
    rtl = np.stack([eq_x[index - eq_base], eq_y[index - eq_base]], axis=1)
    print(f"least-squares centre tap {np.max(np.abs(h)) * 512 * 64:.1f} on the grid of 256 per unit gain")

    # RTL output against least squares, over the run and per segment
    size = len(index) // args.segments
    for pol, name in enumerate("XY"):
        base = error_power(ls[:, pol], target[:, pol])
        whole = error_power(rtl[:, pol], target[:, pol]) / base - 1
        parts = [error_power(rtl[i * size : (i + 1) * size, pol], target[i * size : (i + 1) * size, pol])
                 / error_power(ls[i * size : (i + 1) * size, pol], target[i * size : (i + 1) * size, pol]) - 1
                 for i in range(args.segments)]
        print(f"RTL {name}: {100 * whole:.2f} % above least squares, per segment "
              + " ".join(f"{100 * x:.2f}" for x in parts))

    # replay at the error symbols
    errors = index % 8 == 0
    rows = rows_of(index[errors])
    decisions = np.stack([fb_x[index[errors] - fb_base], fb_y[index[errors] - fb_base]], axis=1)
    sent = target[errors]
    ls_errors = rows @ h
    for step in [int(s) for s in args.steps.split(",") if s]:
        for grid in [int(g) for g in args.grids.split(",")]:
            y = replay(rows, decisions, h, step, grid)
            half = len(y) // 2
            excess = [error_power(y[half:, k], sent[half:, k]) / error_power(ls_errors[half:, k], sent[half:, k]) - 1
                      for k in range(2)]
            label = f"grid {grid}" if grid else "unrounded"
            print(f"replay step {step} {label}: {100 * excess[0]:.2f} % and {100 * excess[1]:.2f} % above least "
                  "squares over the second half")
    return 0


if __name__ == "__main__":
    sys.exit(main())
