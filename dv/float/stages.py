"""SNR penalty of each receiver stage at BER 1e-2, float receiver and RTL, on the same channel records.

  stages.py run [--mods 0,1]       records and stream dumps from the harness at the target 1 points
  stages.py PREFIX ...             the breakdown of records written before

Every stage is measured against the transmitted symbols, cumulatively from an ideal receiver.
"""

import argparse
import concurrent.futures
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import rx_float as rx  # noqa: E402
import theory  # noqa: E402

CHUNK = 512
STAGES = ("ideal", "timing", "equalizer", "carrier phase", "decisions")


# transmitted symbols


def frame_symbols(number, mod, bits, pol):
    qam = 1.0 / np.sqrt(10.0)
    known = (lambda s: (np.sign(s.real) + 1j * np.sign(s.imag)) * 3 * qam) if mod else (lambda s: s)
    out = np.zeros(rx.FRAME_LEN, dtype=complex)
    out[: rx.TRAIN_LEN] = known(rx.TRAINING[pol])
    out[rx.PILOT_POS] = known(rx.expected_pilots(pol, number))
    if mod == 0:
        b = bits[: 2 * rx.DATA_LEN].reshape(-1, 2).astype(float)
        out[rx.DATA_POS] = ((1 - 2 * b[:, 0]) + 1j * (1 - 2 * b[:, 1])) / np.sqrt(2.0)
    else:
        b = bits[: 4 * rx.DATA_LEN].reshape(-1, 4).astype(float)
        out[rx.DATA_POS] = ((1 - 2 * b[:, 0]) * (3 - 2 * b[:, 2]) + 1j * (1 - 2 * b[:, 1]) * (3 - 2 * b[:, 3])) * qam
    return out


def transmitted(frames, meta):
    """Symbols of both polarizations from the first sent one, and a mask of the data symbols."""
    start = int(meta["start_position"])
    tx = np.stack([np.concatenate([frame_symbols(int(f["number"]), int(f["mod"]), f["bits"][p], p) for f in frames])
                   for p in range(2)])[:, start:]
    data = np.tile(rx.KIND == 2, len(frames))[start:]
    return tx, data


# alignment and measurement


def lag_of(v, s, span=1 << 15):
    """Lag L that lines v[k] up with s[k - L], the polarization of s that v carries, and the peak."""
    mid = len(v) // 2
    seg = v[mid : mid + span]
    best = (0.0, 0, 0)
    for p in range(2):
        size = 1 << int(np.ceil(np.log2(len(s[p]) + span)))
        corr = np.fft.ifft(np.fft.fft(s[p], size) * np.conj(np.fft.fft(seg, size)))
        k = int(np.argmax(np.abs(corr)))
        best = max(best, (float(np.abs(corr[k])), p, mid - k))
    return best[2], best[1], best[0]


def errors(v, s, data, mod, quadrant_only):
    """Bit errors over data symbols, after a gain per chunk of known symbols; with quadrant_only the
    phase of that gain is rounded to a multiple of 90 degrees, so the phase error of the stage stays."""
    n = len(v) // CHUNK * CHUNK
    v, s, data = v[:n].reshape(-1, CHUNK), s[:n].reshape(-1, CHUNK), data[:n].reshape(-1, CHUNK)
    gain = np.sum(v * np.conj(s), axis=1) / np.sum(np.abs(s) ** 2, axis=1)
    if quadrant_only:
        turn = np.exp(0.5j * np.pi * np.round(np.angle(gain) / (0.5 * np.pi)))
        gain = np.sum((v * np.conj(s * turn[:, None])).real, axis=1) / np.sum(np.abs(s) ** 2, axis=1) * turn
    u = (v / gain[:, None])[data]
    rx_bits = rx.decide_bits(u, mod)
    tx_bits = rx.decide_bits(s[data], mod)
    return int(np.sum(rx_bits != tx_bits)), rx_bits.size


def stage_errors(streams, tx, data, mod, first, last, quadrant_only=False):
    """streams: two symbol streams with their first transmitted-symbol index (None where unknown)."""
    errs = bits = 0
    for v in streams:
        lag, p, _ = lag_of(v, tx)
        lo, hi = max(first, -lag), min(last, len(v) - lag)
        e, b = errors(v[lo + lag : hi + lag], tx[p, lo:hi], data[lo:hi], mod, quadrant_only)
        errs, bits = errs + e, bits + b
    return errs, bits


# least-squares equalizer fitted with the transmitted symbols


def sample_lag(z, s):
    """Sample offset D with symbol k at sample 2k + D, from the on-time phase of the stream."""
    best = (0.0, 0)
    for phase in range(2):
        lag, _, peak = lag_of(z[phase::2], s)
        best = max(best, (peak, phase + 2 * lag))
    return best[1]


def least_squares(zx, zy, tx, ntaps, first, last, block=1 << 16):
    """Output of the best 2x2 T/2 equalizer of ntaps taps for symbols first .. last - 1."""
    lag = sample_lag(zx, tx)
    c = (ntaps - 1) // 2
    first = max(first, (c - lag) // 2 + 1)
    last = min(last, (min(len(zx), len(zy)) - lag - ntaps) // 2)

    def regressors(k0, k1):
        base = 2 * np.arange(k0, k1) + lag - c
        idx = base[:, None] + np.arange(ntaps)[None, :]
        return np.concatenate([zx[idx], zy[idx]], axis=1)

    r = np.zeros((2 * ntaps, 2 * ntaps), dtype=complex)
    q = np.zeros((2 * ntaps, 2), dtype=complex)
    for k0 in range(first, last, block):
        a = regressors(k0, min(last, k0 + block))
        r += a.conj().T @ a
        q += a.conj().T @ tx[:, k0 : k0 + len(a)].T
    h = np.linalg.solve(r, q)
    out = np.concatenate([regressors(k0, min(last, k0 + block)) @ h for k0 in range(first, last, block)])
    return out.T


# the float receiver, tapped after each stage


def float_stages(prefix, variant, tx, data, mod, first, last):
    adc, frames, meta = rx.load(prefix)
    config = rx.VARIANTS[variant]
    x, y = rx.front_end(adc)
    if config["compensate"]:
        x, y = rx.dispersion(x, meta.get("cd", 0.0)), rx.dispersion(y, meta.get("cd", 0.0))
    counts = {}
    ideal = least_squares(x, y, tx, config["ntaps"], first, last)
    counts["ideal"] = stage_errors(list(ideal), tx, data, mod, first, last)
    zx, zy, _ = rx.timing(x, y)
    timed = least_squares(zx, zy, tx, config["ntaps"], first, last)
    counts["timing"] = stage_errors(list(timed), tx, data, mod, first, last)
    v, equalized, dd_start = rx.receive(zx, zy, mod, ntaps=config["ntaps"], equalized=True)
    counts["equalizer"] = stage_errors(list(equalized), tx, data, mod, first, last)
    counts["carrier phase"] = stage_errors(list(v), tx, data, mod, first, last, quadrant_only=True)
    result = rx.measure(v, dd_start + (1 << 16), mod, frames)
    counts["decisions"] = (result["errors"], result["bits"]) if "errors" in result else None
    return counts


# the RTL, from the harness stream dump


def read_indexed_streams(path, p):
    """Each tapped bus as (index of its first symbol, X, Y); the input bus holds two samples a symbol."""
    width = p + 1
    sizes = {0: 8 * width, 1: 4 * width, 2: 4 * width, 3: 4 * width}
    raw = open(path, "rb").read()
    beats = {k: ([], []) for k in sizes}
    at = 0
    while at < len(raw):
        kind = raw[at]
        index = int.from_bytes(raw[at + 1 : at + 5], "little")
        values = np.frombuffer(raw, dtype="<i2", count=sizes[kind], offset=at + 5)
        beats[kind][0].append(index)
        beats[kind][1].append(values.reshape(4, -1))
        at += 5 + 2 * sizes[kind]
    streams = {}
    for kind, (index, values) in beats.items():
        index = np.array(index, dtype=np.int64)
        lanes = values[0].shape[1]
        base = index.min()
        out = np.zeros((4, (index.max() - base) * lanes // width + lanes))
        for i, v in zip(index, values):
            at = (i - base) * lanes // width
            out[:, at : at + lanes] = v
        streams[kind] = (base, out[0] + 1j * out[1], out[2] + 1j * out[3])
    return streams


def read_streams(path, p):
    return {kind: bus[1:] for kind, bus in read_indexed_streams(path, p).items()}


def rtl_stages(prefix, variant, tx, data, mod, first, last, p):
    streams = read_streams(prefix + ".streams", p)
    counts = {}
    timed = least_squares(*streams[0], tx, rx.VARIANTS[variant]["ntaps"], first, last)
    counts["timing"] = stage_errors(list(timed), tx, data, mod, first, last)
    counts["equalizer"] = stage_errors(list(streams[1]), tx, data, mod, first, last)
    counts["carrier phase"] = stage_errors(list(streams[2]), tx, data, mod, first, last, quadrant_only=True)
    return counts


def rtl_range(prefix, tx, p):
    if not os.path.exists(prefix + ".streams"):
        return None
    streams = read_streams(prefix + ".streams", p)
    out = []
    for v in streams[1]:
        lag, _, _ = lag_of(v, tx)
        out.append((-lag, len(v) - lag))
    return max(o[0] for o in out), min(o[1] for o in out)


def rtl_result(prefix):
    log = prefix + ".log"
    if not os.path.exists(log):
        return None
    for line in open(log):
        if line.startswith("RESULT "):
            fields = line.split()
            return int(fields[8]), int(fields[6])
    return None


# one record, then the crossings


def breakdown(prefix, variant, p):
    adc, frames, meta = rx.load(prefix)
    mod = int(meta["mod"])
    tx, data = transmitted(frames, meta)
    first = (1 << 16) * (4 if mod else 3) + rx.FRAME_LEN
    last = len(adc) // 2 - 4096
    span = rtl_range(prefix, tx, p)
    if span:
        first, last = max(first, span[0] + 1024), min(last, span[1] - 1024)
    table = {"float": float_stages(prefix, variant, tx, data, mod, first, last)}
    if span:
        table["rtl"] = rtl_stages(prefix, variant, tx, data, mod, first, last, p)
        table["rtl"]["ideal"] = table["float"]["ideal"]
        table["rtl"]["decisions"] = rtl_result(prefix)
    return mod, float(meta["esn0"]), table


def report(points):
    for mod in sorted({m for m, _, _ in points}):
        rows = sorted((e, t) for m, e, t in points if m == mod)
        ref = theory.esn0_at(mod, 1e-2)
        print(f"{('DP-QPSK', 'DP-16QAM')[mod]}, theory Es/N0 at BER 1e-2 {ref:.3f} dB, points {[e for e, _ in rows]}")
        for side in ("float", "rtl"):
            if side not in rows[0][1]:
                continue
            before = 0.0
            for stage in STAGES:
                ber = [t[side][stage][0] / t[side][stage][1] if t[side].get(stage) else None for _, t in rows]
                point = "  ".join("-" if b is None else f"{b:.3e} ({theory.penalty_db(mod, e, b):+.3f})"
                                  for b, (e, _) in zip(ber, rows))
                x = theory.curve_esn0_at([e for e, _ in rows], ber, 1e-2) if None not in ber and len(ber) > 1 else None
                if x is None:
                    print(f"  {side:5s} {stage:13s} {point}")
                    continue
                print(f"  {side:5s} {stage:13s} {point}  penalty {x - ref:+.3f} dB  share {x - ref - before:+.3f} dB")
                before = x - ref


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("prefix", nargs="+")
    ap.add_argument("--variant", choices=sorted(rx.VARIANTS), default=os.environ.get("VARIANT", "metro"))
    ap.add_argument("--mods", default="0,1")
    ap.add_argument("--frames", type=int, default=256)
    args = ap.parse_args()
    p = int(os.environ.get("P", "8"))
    prefixes = args.prefix
    if prefixes == ["run"]:
        import targets

        base, top = targets.build_dir()
        work = os.path.join(top, "stages")
        os.makedirs(work, exist_ok=True)
        tasks = []
        for mod in [int(m) for m in args.mods.split(",")]:
            for off in targets.OFFSETS:
                esn0 = round(theory.esn0_at(mod, 1e-2) + off, 3)
                name = f"stages/stages_m{mod}_{esn0:.2f}"
                prefix = os.path.join(top, name)

                def job(mod=mod, esn0=esn0, name=name, prefix=prefix):
                    targets.simulate(top, name, mod, esn0, args.frames, (f"+dump_streams={prefix}.streams",),
                                     record=prefix)
                    return prefix

                tasks.append((name, job))
        prefixes = sorted(targets.run_points(top, int(os.environ.get("JOBS", "2")), tasks).values())
    with concurrent.futures.ProcessPoolExecutor(max_workers=int(os.environ.get("JOBS", "2"))) as pool:
        report(list(pool.map(breakdown, prefixes, [args.variant] * len(prefixes), [p] * len(prefixes))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
