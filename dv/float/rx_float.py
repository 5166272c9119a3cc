"""Float64 reference receiver: the receiver chain of the architecture without fixed-point effects.

Reads the files written by the channel generator (PREFIX.adc, PREFIX.frames, PREFIX.txt) and
reports the pre-FEC BER of the data symbols against the transmitted bits.
"""

import argparse
import sys

import numpy as np

WAVELENGTH = 1550e-9
LIGHT_SPEED = 299792458.0
SYMBOL_RATE = 30.72e9
SAMPLE_RATE = 2.0 * SYMBOL_RATE

FRAME_LEN = 4096
TRAIN_LEN = 64
PILOT_SPACING = 32
DATA_LEN = 3906
WINDOW = 32

# equalizer length and bulk compensation of each build
VARIANTS = {"metro": {"ntaps": 15, "compensate": True}, "campus": {"ntaps": 31, "compensate": False}}


# frame format


def lfsr_bits(seed, count):
    state = seed & 0x7FFF
    out = np.zeros(count, dtype=np.int8)
    for i in range(count):
        b = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | b) & 0x7FFF
        out[i] = b
    return out


def qpsk(bits):
    return ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2.0)


TRAINING = [qpsk(lfsr_bits(0x6B35, 128)), qpsk(lfsr_bits(0x1D2C, 128))]
PILOTS = [qpsk(lfsr_bits(0x1234, 252)), qpsk(lfsr_bits(0x4321, 252))]


def crc8(frame):
    crc = 0
    for i in range(15, -1, -1):
        fb = ((crc >> 7) ^ (frame >> i)) & 1
        crc = (crc << 1) & 0xFF
        if fb:
            crc ^= 0x07
    return crc


def positions():
    pos = np.arange(FRAME_LEN)
    kind = np.where(pos < TRAIN_LEN, 0, np.where(pos % PILOT_SPACING == 0, 1, 2))
    return kind


KIND = positions()
DATA_POS = np.nonzero(KIND == 2)[0]
PILOT_POS = np.nonzero(KIND == 1)[0]


def constellation(mod):
    if mod == 0:
        return np.array([1 + 1j, -1 + 1j, -1 - 1j, 1 - 1j]) / np.sqrt(2.0)
    levels = np.array([-3.0, -1.0, 1.0, 3.0])
    return (levels[:, None] + 1j * levels[None, :]).ravel() / np.sqrt(10.0)


def slicer(v, mod):
    if mod == 0:
        return (np.sign(v.real) + 1j * np.sign(v.imag)) / np.sqrt(2.0)
    a = 1.0 / np.sqrt(10.0)

    def level(x):
        return np.where(x >= 0, np.where(x >= 2 * a, 3 * a, a), np.where(x <= -2 * a, -3 * a, -a))

    return level(v.real) + 1j * level(v.imag)


# input


def load(prefix):
    meta = {}
    with open(prefix + ".txt") as f:
        for line in f:
            key, _, value = line.strip().partition("=")
            meta[key] = float(value)
    adc = np.fromfile(prefix + ".adc", dtype=np.int8).reshape(-1, 4).astype(np.float64)
    record = np.dtype([("number", "<u2"), ("mod", "u1"), ("pad", "u1"), ("bits", "u1", (2, DATA_LEN * 4))])
    frames = np.fromfile(prefix + ".frames", dtype=record)
    return adc, frames, meta


# front end and dispersion


def front_end(adc):
    lanes = adc - adc.mean(axis=0)

    def orthogonalize(i, q):
        i = i / np.sqrt(np.mean(i * i))
        q = q - np.mean(i * q) * i
        q = q / np.sqrt(np.mean(q * q))
        return (i + 1j * q) / np.sqrt(2.0)

    return orthogonalize(lanes[:, 0], lanes[:, 1]), orthogonalize(lanes[:, 2], lanes[:, 3])


def dispersion(x, d_ps_nm):
    if d_ps_nm == 0:
        return x
    n = len(x)
    f = np.fft.fftfreq(n, 1.0 / SAMPLE_RATE)
    h = np.exp(1j * np.pi * WAVELENGTH**2 * d_ps_nm * 1e-3 * f**2 / LIGHT_SPEED)
    return np.fft.ifft(np.fft.fft(x) * h)


# timing recovery: feedforward clock tone per block, smoothed and unwrapped


def interpolate(x, pos, half=8):
    base = np.floor(pos).astype(np.int64)
    frac = pos - base
    out = np.zeros(len(pos), dtype=complex)
    for k in range(-half + 1, half + 1):
        idx = np.clip(base + k, 0, len(x) - 1)
        d = frac - k
        window = 0.42 + 0.5 * np.cos(np.pi * d / half) + 0.08 * np.cos(2 * np.pi * d / half)
        w = np.sinc(d) * window
        out += x[idx] * w
    return out


def timing(x, y, block=1024, smooth=9):
    nblk = len(x) // block
    xs = x[: nblk * block].reshape(nblk, block)
    ys = y[: nblk * block].reshape(nblk, block)
    sign = (-1.0) ** np.arange(block)
    r = np.abs(xs) ** 2 + np.abs(ys) ** 2
    q = (xs[:, :-1] * np.conj(xs[:, 1:])).real + (ys[:, :-1] * np.conj(ys[:, 1:])).real
    tone = (r * sign).sum(axis=1) + 1j * (q * sign[:-1]).sum(axis=1)
    kernel = np.ones(smooth) / smooth
    tone = np.convolve(tone, kernel, mode="same")
    tau = -np.unwrap(np.angle(tone)) / (2 * np.pi)  # symbols
    centres = np.arange(nblk) * block + block / 2
    nsym = int((len(x) - 64) / 2)
    pos = 2.0 * np.arange(nsym)
    for _ in range(3):
        pos = 2.0 * np.arange(nsym) + 2.0 * np.interp(pos, centres, tau)
    keep = (pos > 16) & (pos < len(x) - 24)
    pos = pos[keep]
    first = np.nonzero(keep)[0][0]
    t2 = np.empty(2 * len(pos))
    t2[0::2] = pos
    t2[1::2] = pos + 1.0
    return interpolate(x, t2), interpolate(y, t2), first


# equalizer, frequency and carrier phase in one block loop


def bps(ux, uy, mod, offset):
    """Two-stage blind phase search over one window of both polarizations, Y paired with the
    test phase offset coarse steps on (32 steps per turn). Returns the shared index n (0..63),
    the Y index, the quarter turns of Y beyond its index and the coarse winner of each
    polarization alone."""
    points = constellation(mod)

    def metric(u, theta):
        r = u[None, :] * np.exp(-1j * np.asarray(theta))[:, None]
        d = np.abs(r[:, :, None] - points[None, None, :]) ** 2
        return d.min(axis=2).sum(axis=1)

    coarse = (2 * np.arange(8) - 7) * np.pi / 32
    mx, my = metric(ux, coarse), metric(uy, coarse)
    c = int(np.argmin(mx + np.roll(my, -offset)))
    cy = c + offset
    fine = np.arange(8)
    j = int(np.argmin(metric(ux, theta_of(8 * c + fine)) + metric(uy, theta_of(8 * (cy % 8) + fine))))
    return 8 * c + j, 8 * (cy % 8) + j, cy // 8, int(np.argmin(mx)), int(np.argmin(my))


def theta_of(n):
    return (2 * n - 63) * np.pi / 256


def windows(z, ntaps):
    c = (ntaps - 1) // 2
    pad = np.concatenate([np.zeros(c, dtype=complex), z, np.zeros(ntaps, dtype=complex)])
    w = np.lib.stride_tricks.sliding_window_view(pad, ntaps)[0::2]
    return w[: len(z) // 2]


def receive(zx, zy, mod, ntaps=15, block=64, cma_symbols=1 << 16, foe_symbols=1 << 16, cpr_symbols=1 << 14,
            rde_symbols=1 << 15, mu_cma=0.03, mu_dd=0.003, fine_gain=1 / 16, dd_gain=True, equalized=False):
    wx = windows(zx, ntaps)
    wy = windows(zy, ntaps)
    nsym = min(len(wx), len(wy))
    c = (ntaps - 1) // 2
    g = np.zeros((4, ntaps), dtype=complex)
    g[0, c] = 1.4
    g[3, c] = 1.4
    r2_cma = 1.0 if mod == 0 else 1.32
    mu_cma /= 2 * ntaps
    mu_dd /= 2 * ntaps
    radii = np.array([0.2, 1.0, 1.8])

    out = np.zeros((2, nsym), dtype=complex)
    eq_out = np.zeros((2, nsym), dtype=complex)
    cpr_start = cma_symbols + foe_symbols
    blind_end = cpr_start + cpr_symbols
    dd_start = blind_end + (rde_symbols if mod == 1 else 0)
    dd_start -= dd_start % WINDOW
    freq = 0.0
    base_phase = 0.0
    foe_acc = 0.0 + 0.0j
    qu = 0
    n_prev = None
    offset = offset_acc = offset_count = 0
    prev_phase = None
    gain, error_power, error_count = 1.0, 0.0, 0

    for start in range(0, nsym - block + 1, block):
        sl = slice(start, start + block)
        ax, ay = wx[sl], wy[sl]
        ox = ax @ g[0] + ay @ g[1]
        oy = ax @ g[2] + ay @ g[3]
        eq_out[0, sl], eq_out[1, sl] = ox, oy
        out[0, sl], out[1, sl] = ox, oy
        if cma_symbols <= start < cpr_start:
            # differential fourth power on the equalized stream
            for o in (ox, oy):
                d = o[1:] * np.conj(o[:-1])
                foe_acc += np.sum(d**4)
            if start + block >= cpr_start:
                freq = np.angle(foe_acc) / 4.0  # rad per symbol

        # the carrier loops acquire ahead of DD, while the equalizer still adapts blind, so that a
        # coarse frequency error is pulled in before decisions can rotate the taps
        if start >= cpr_start:
            k = np.arange(block)
            rot = np.exp(-1j * (base_phase + freq * k))
            base_phase = (base_phase + freq * block) % (2 * np.pi)
            phases = np.zeros((2, block))
            ux, uy = ox * rot, oy * rot
            for w0 in range(0, block, WINDOW):
                w = slice(w0, w0 + WINDOW)
                n, n_y, quad_y, cx, cy = bps(ux[w], uy[w], mod, offset)
                if n_prev is not None:
                    if n - n_prev > 32:
                        qu -= 1
                    elif n - n_prev < -32:
                        qu += 1
                n_prev = n
                phases[0, w] = theta_of(n) + qu * np.pi / 2
                phases[1, w] = theta_of(n_y) + (qu + quad_y) * np.pi / 2
                # slow offset of Y: rounded mean coarse residual of 64 windows
                offset_acc += (cy - cx - offset + 4) % 8 - 4
                offset_count += 1
                if offset_count == 64:
                    offset = (offset + (offset_acc + 32) // 64) % 32
                    offset_acc = offset_count = 0
            decided = []
            for p, (o, u) in enumerate(((ox, ux), (oy, uy))):
                v = u * np.exp(-1j * phases[p])
                decided.append(slicer(v, mod) * np.exp(1j * phases[p]) / rot)
                out[p, sl] = v
            # fine frequency from the phase step of the last window
            step = phases[0, -1]
            if prev_phase is not None:
                delta = np.angle(np.exp(4j * (step - prev_phase))) / 4.0
                freq += fine_gain * float(delta) / block
            prev_phase = step

        if start < blind_end:
            ex = ox * (np.abs(ox) ** 2 - r2_cma)
            ey = oy * (np.abs(oy) ** 2 - r2_cma)
            mu = mu_cma
        elif start < dd_start:
            def rde(o):
                p = np.abs(o) ** 2
                target = radii[np.argmin(np.abs(p[:, None] - radii[None, :]), axis=1)]
                return o * (p - target)

            ex, ey = rde(ox), rde(oy)
            mu = mu_cma
        else:
            ex = gain * ox - decided[0]
            ey = gain * oy - decided[1]
            mu = mu_dd

            # the output is scaled by 1 - J ahead of the error, which leaves the taps without the gain bias
            if dd_gain:
                error_power += float(np.sum(np.abs(ex) ** 2) + np.sum(np.abs(ey) ** 2))
                error_count += 2 * block
                if error_count >= 16384:
                    gain = max(0.5, 1.0 - error_power / error_count)
                    error_power, error_count = 0.0, 0
        cx, cy = np.conj(ax), np.conj(ay)
        g[0] -= mu * ex @ cx
        g[1] -= mu * ex @ cy
        g[2] -= mu * ey @ cx
        g[3] -= mu * ey @ cy
    if equalized:
        return out, eq_out, dd_start
    return out, dd_start


# frame sync, slip correction and bit decisions


def correlate(v, t):
    n = len(v)
    size = 1 << int(np.ceil(np.log2(n + len(t))))
    fv = np.fft.fft(v, size)
    plain = np.fft.ifft(fv * np.conj(np.fft.fft(t, size)))[:n]
    conj = np.fft.ifft(fv * np.conj(np.fft.fft(np.conj(t), size)))[:n]
    return plain, conj


def frame_sync(v, start):
    """Finds the frame position and the ambiguity of each output polarization."""
    best = []
    for p in range(2):
        seg = v[p, start:]
        cand = []
        for s in range(2):
            plain, conj = correlate(seg, TRAINING[s])
            for cj, corr in enumerate((plain, conj)):
                mag = np.abs(corr[: len(seg) - FRAME_LEN])
                folded = np.zeros(FRAME_LEN)
                nf = len(mag) // FRAME_LEN
                folded += mag[: nf * FRAME_LEN].reshape(nf, FRAME_LEN).sum(axis=0)
                pos = int(np.argmax(folded))
                peaks = corr[pos : nf * FRAME_LEN : FRAME_LEN]
                k = int(np.round(np.angle(np.sum(peaks)) / (np.pi / 2))) % 4
                cand.append((folded[pos], s, cj, k, (start + pos) % FRAME_LEN))
        best.append(max(cand))
    return best


def undo(v, s_conj, k):
    t = v * (1j) ** (-k)
    return np.conj(t) if s_conj else t


def expected_pilots(pol, frame_number):
    p = PILOTS[pol].copy()
    cw = [(frame_number >> (15 - i)) & 1 for i in range(16)] + [(crc8(frame_number) >> (7 - i)) & 1 for i in range(8)]
    for i in range(24):
        if cw[i]:
            p[i] = -p[i]
    return p


def unbias(v, mod):
    """Removes the gain bias of the least-squares equalizer, as the demapper's scale estimate does."""
    for _ in range(3):
        d = slicer(v, mod)
        v = v * (np.sum(np.abs(d) ** 2) / np.sum((v * np.conj(d)).real))
    return v


def decide_bits(v, mod):
    if mod == 0:
        b = np.zeros((len(v), 2), dtype=np.uint8)
        b[:, 0] = v.real < 0
        b[:, 1] = v.imag < 0
        return b.ravel()
    a = 2.0 / np.sqrt(10.0)
    b = np.zeros((len(v), 4), dtype=np.uint8)
    b[:, 0] = v.real < 0
    b[:, 1] = v.imag < 0
    b[:, 2] = np.abs(v.real) < a
    b[:, 3] = np.abs(v.imag) < a
    return b.ravel()


def measure(v, start, mod, frames, skip_frames=1, slip_run=3):
    """Each output polarization is aligned on its own, because the equalizer may settle with a
    different delay on each."""
    sync = frame_sync(v, start)
    if sync[0][1] == sync[1][1]:
        return {"error": "both outputs carry the same training sequence"}
    by_number = {int(f["number"]): f for f in frames}
    errors = bits = 0
    measured = []
    nb = DATA_LEN * (2 if mod == 0 else 4)
    for p in range(2):
        _, s, c, k, pos = sync[p]
        z = undo(v[p], c, k)
        first = start + ((pos - start) % FRAME_LEN)
        nframes = (len(z) - first) // FRAME_LEN
        if nframes <= skip_frames:
            return {"error": "record too short"}

        # frame number from the pilots of the first frame with a good check
        n0 = None
        for fi in range(nframes):
            seg = z[first + fi * FRAME_LEN : first + (fi + 1) * FRAME_LEN]
            soft = (seg[PILOT_POS[:24]] * np.conj(PILOTS[s][:24])).real
            cw = (soft < 0).astype(int)
            f = int("".join(map(str, cw[:16])), 2)
            if crc8(f) == int("".join(map(str, cw[16:24])), 2):
                n0 = (f - fi) & 0xFFFF
                break
        if n0 is None:
            return {"error": "no frame number read"}

        # pilot-aided slip correction, applied back to the first pilot of the run
        run, run_off, run_start = 0, 0, 0
        for fi in range(nframes):
            expect = expected_pilots(s, (n0 + fi) & 0xFFFF)
            for pi, pp in enumerate(PILOT_POS):
                idx = first + fi * FRAME_LEN + pp
                o = int(np.round(np.angle(z[idx] * np.conj(expect[pi])) / (np.pi / 2))) % 4
                if o == 0:
                    run = 0
                elif run and o == run_off:
                    run += 1
                else:
                    run, run_off, run_start = 1, o, idx
                if run >= slip_run:
                    z[run_start:] *= (1j) ** (-run_off)
                    run = 0

        count = 0
        for fi in range(skip_frames, nframes):
            number = (n0 + fi) & 0xFFFF
            tx = by_number.get(number)
            if tx is None or tx["mod"] != mod:
                continue
            seg = unbias(z[first + fi * FRAME_LEN : first + (fi + 1) * FRAME_LEN], mod)
            rx_bits = decide_bits(seg[DATA_POS], mod)
            errors += int(np.sum(rx_bits != tx["bits"][s, :nb]))
            bits += nb
            count += 1
        measured.append(count)
    return {"errors": errors, "bits": bits, "ber": errors / bits if bits else 1.0, "frames": min(measured)}


def run(prefix, skip_frames=1, ntaps=15, compensate=True):
    adc, frames, meta = load(prefix)
    mod = int(meta["mod"])
    x, y = front_end(adc)
    if compensate:
        x = dispersion(x, meta.get("cd", 0.0))
        y = dispersion(y, meta.get("cd", 0.0))
    zx, zy, _ = timing(x, y)
    v, dd_start = receive(zx, zy, mod, ntaps=ntaps)
    return measure(v, dd_start + (1 << 16), mod, frames, skip_frames=skip_frames)


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("prefix")
    ap.add_argument("--skip-frames", type=int, default=1)
    ap.add_argument("--variant", choices=sorted(VARIANTS), default="metro")
    ap.add_argument("--ntaps", type=int, help="overrides the tap count of the variant")
    args = ap.parse_args()
    config = VARIANTS[args.variant]
    ntaps = args.ntaps or config["ntaps"]
    result = run(args.prefix, args.skip_frames, ntaps, config["compensate"])
    if "error" in result:
        print(f"error {result['error']}")
        return 1
    print(f"ber {result['ber']:.6e} errors {result['errors']} bits {result['bits']} frames {result['frames']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
