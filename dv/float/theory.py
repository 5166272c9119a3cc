"""Theoretical pre-FEC BER of Gray-mapped QPSK and 16QAM in AWGN."""

import numpy as np
from scipy.optimize import brentq
from scipy.special import erfc


def qfunc(x):
    return 0.5 * erfc(np.asarray(x, dtype=float) / np.sqrt(2.0))


def ber(mod, esn0_db):
    """Bit error rate at Es/N0 in dB; mod is 0 (QPSK) or 1 (16QAM)."""
    esn0 = 10.0 ** (np.asarray(esn0_db, dtype=float) / 10.0)
    if mod == 0:
        return qfunc(np.sqrt(esn0))
    a = np.sqrt(esn0 / 5.0)
    return (3.0 * qfunc(a) + 2.0 * qfunc(3.0 * a) - qfunc(5.0 * a)) / 4.0


def esn0_at(mod, target):
    """Es/N0 in dB at which the theoretical BER equals target."""
    return brentq(lambda s: np.log(ber(mod, s)) - np.log(target), -10.0, 25.0)


def curve_esn0_at(esn0_db, bers, target):
    """Es/N0 at which a measured curve crosses target, by linear interpolation of log10(BER)."""
    esn0_db = np.asarray(esn0_db, dtype=float)
    logb = np.log10(np.maximum(np.asarray(bers, dtype=float), 1e-12))
    order = np.argsort(esn0_db)
    esn0_db, logb = esn0_db[order], logb[order]
    t = np.log10(target)
    for i in range(len(esn0_db) - 1):
        if (logb[i] - t) * (logb[i + 1] - t) <= 0 and logb[i] != logb[i + 1]:
            w = (t - logb[i]) / (logb[i + 1] - logb[i])
            return esn0_db[i] + w * (esn0_db[i + 1] - esn0_db[i])
    return None


def penalty_db(mod, esn0_db, ber_measured):
    """SNR penalty of one measured point against theory, in dB."""
    return float(esn0_db - esn0_at(mod, ber_measured))


if __name__ == "__main__":
    for mod, name in ((0, "QPSK"), (1, "16QAM")):
        print(f"{name}: Es/N0 at BER 1e-2 = {esn0_at(mod, 1e-2):.3f} dB, at 1e-3 = {esn0_at(mod, 1e-3):.3f} dB")
        for s in np.arange(4.0, 18.5, 1.0):
            print(f"  {s:5.1f} dB  {float(ber(mod, s)):.4e}")
