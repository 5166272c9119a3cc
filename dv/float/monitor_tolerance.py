"""Spread and bias of the control unit monitors, computed from their stated estimators in float64.

Run: make monitor-tolerance
"""

import numpy as np

FRAME_DATA = 3906
UNIT = 2.0**18
NVAR_UNIT = 8.0
WORD_HZ = 30.72e9 / 2**24


def nearest(v, qam16):
    if not qam16:
        return np.where(v >= 0, 362.0, -362.0)
    return np.where(v > 324, 486.0, np.where(v >= 0, 162.0, np.where(v >= -324, -162.0, -486.0)))


def noise_variance(qam16, esn0_db, rng, symbols=2_000_000):
    levels = np.array([-486.0, -162.0, 162.0, 486.0]) if qam16 else np.array([-362.0, 362.0])
    n0 = UNIT / 10 ** (esn0_db / 10)
    v = rng.choice(levels, size=(symbols, 2)) + rng.normal(scale=np.sqrt(n0 / 2), size=(symbols, 2))
    e = np.minimum(np.abs(v - nearest(v, qam16)), 511)
    d = (e**2).sum(axis=1)
    bias = 10 * np.log10(n0 / d.mean())
    spread = d.std() / d.mean() / np.sqrt(FRAME_DATA)
    return bias, spread


def against_reference(qam16, esn0_db, rng, frames=1000):
    # reading less the decision-point SNR of the same frame, whose noise both share
    levels = np.array([-486.0, -162.0, 162.0, 486.0]) if qam16 else np.array([-362.0, 362.0])
    n0 = UNIT / 10 ** (esn0_db / 10)
    s = rng.choice(levels, size=(frames, FRAME_DATA, 2))
    v = s + rng.normal(scale=np.sqrt(n0 / 2), size=s.shape)
    e = np.minimum(np.abs(v - nearest(v, qam16)), 511)
    reading = 10 * np.log10(UNIT / (e**2).sum(axis=2).mean(axis=1))
    scale = (v * s).sum(axis=(1, 2)) / (s**2).sum(axis=(1, 2))
    error = ((v - scale[:, None, None] * s) ** 2).sum(axis=(1, 2))
    reference = 10 * np.log10(scale**2 * UNIT * FRAME_DATA / error)
    difference = reading - reference
    return difference.mean(), difference.std()


def snr_code(n):
    e = n.bit_length() - 1
    m = ((16 * n) >> e) - 16
    return (771 * (16 * 15 - (16 * e + m)) + 128) >> 8


def conversion_error():
    err = [snr_code(n) / 16 - 10 * np.log10(32768 / n) for n in range(1, 65536)]
    return min(err), max(err)


def phase_search_spread(qam16, esn0_db, rng, window=32, tests=64, trials=20000):
    side = np.array([-3.0, -1.0, 1.0, 3.0]) if qam16 else np.array([-1.0, 1.0])
    points = (side[:, None] + 1j * side[None, :]).ravel()
    points /= np.sqrt(np.mean(np.abs(points) ** 2))
    angles = np.arange(tests) / tests * np.pi / 2 - np.pi / 4
    noise = np.sqrt(0.5 / 10 ** (esn0_db / 10))
    received = rng.choice(points, size=(trials, window)) + noise * (
        rng.normal(size=(trials, window)) + 1j * rng.normal(size=(trials, window)))
    chosen = np.empty(trials)
    for first in range(0, trials, 2000):
        turned = received[first:first + 2000, :, None] * np.exp(-1j * angles)[None, None, :]
        distance = np.min(np.abs(turned[..., None] - points) ** 2, axis=-1).sum(axis=1)
        chosen[first:first + 2000] = angles[np.argmin(distance, axis=1)]
    return chosen.std()


def fine_frequency(sigma_rad, rng, shift=6, delay=6, reports=200_000, offset=300.0):
    # word in 2^-24 turn per symbol, reports in 2^-16 turn, 32 symbols apart, both polarizations
    word = 0.0
    history = [0.0] * delay
    phase = np.zeros(2)
    previous = None
    residual = []
    for k in range(reports):
        phase = phase + (offset - history[-delay]) * 32 / 256
        report = np.round(phase + rng.normal(scale=sigma_rad * 65536 / (2 * np.pi), size=2))
        if previous is not None:
            e = int(((report - previous + 32768) % 65536 - 32768).sum())
            word += np.floor(e * 4 / 2**shift)
        previous = report
        history.append(word)
        if k > 5000:
            residual.append(offset - word)
    residual = np.array(residual) * WORD_HZ
    return residual.mean(), residual.std()


def timing_frequency(sigma_tone, rng, ppm=100.0, interpolants=128, delay=3, blocks=400_000, kp=3, ki=9):
    drift = ppm * 1e-6 * 2**32
    tone = 0.0
    integrator = 0.0
    outputs = [0.0] * delay
    error = []
    for k in range(blocks):
        x = np.round(tone + rng.normal(scale=sigma_tone))
        increment = np.floor(x * 256 / 2**ki)
        outputs.append(integrator + increment + np.floor(x * 256 / 2**kp))
        integrator += increment
        tone += (drift - outputs[-delay - 1]) * interpolants / 2**17
        if k > 50_000:
            error.append(integrator / 2**32 * 1e6 - ppm)
    return np.std(error)


def main():
    rng = np.random.default_rng(1)
    print("noise variance, one frame of one polarization")
    for qam16, points in ((False, (7.3, 10.0, 12.0, 16.0)), (True, (13.9, 15.0, 16.5, 18.0, 20.0, 22.0))):
        for esn0 in points:
            bias, spread = noise_variance(qam16, esn0, rng)
            print(f"  {'16QAM' if qam16 else 'QPSK '} {esn0:5.1f} dB  bias {bias:+.3f} dB  "
                  f"4 sigma +{10 * np.log10(1 + 4 * spread):.3f} / {10 * np.log10(1 - 4 * spread):.3f} dB")
    print("reading less the decision-point SNR of the same frame")
    for qam16, points in ((False, (7.3, 12.0, 16.0)), (True, (13.9, 20.0))):
        for esn0 in points:
            mean, spread = against_reference(qam16, esn0, rng)
            print(f"  {'16QAM' if qam16 else 'QPSK '} {esn0:5.1f} dB  mean {mean:+.3f} dB  4 sigma {4 * spread:.3f} dB")
    low, high = conversion_error()
    print(f"MON_SNR conversion error over N = 1 .. 65535: {low:+.3f} to {high:+.3f} dB")
    print("fine frequency word")
    for qam16, esn0 in ((False, 7.3), (False, 12.0), (True, 13.9), (True, 20.0)):
        sigma = phase_search_spread(qam16, esn0, rng)
        mean, spread = fine_frequency(sigma, rng)
        print(f"  {'16QAM' if qam16 else 'QPSK '} {esn0:5.1f} dB  window phase {sigma:.4f} rad  "
              f"word low by {mean / 1e3:.1f} kHz, {spread / 1e3:.1f} kHz rms")
    print("timing frequency integrator")
    for tone in (5720.0,):
        print(f"  tone error {tone:.0f} rms per loop block: {timing_frequency(tone, rng):.2f} ppm rms")


if __name__ == "__main__":
    main()
