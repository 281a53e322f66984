"""Fractional-delay coefficient sets for the 16-phase 4-tap interpolator."""

import numpy as np
import scipy.linalg

PHASES = 16
TAPS = 4
FRAC_BITS = 12
ONE = 1 << FRAC_BITS
COEF_MIN = -(1 << 13)
COEF_MAX = (1 << 13) - 1
OFFSETS = np.array([-1.0, 0.0, 1.0, 2.0])
LS_BAND = 0.125


def cosine_integral(lag, band):
    """Integral of cos(lag * w) for w from 0 to 2 pi band."""
    edge = 2 * np.pi * band
    lag = np.asarray(lag, float)
    safe = np.where(lag == 0, 1.0, lag)
    return np.where(lag == 0, edge, np.sin(safe * edge) / safe)


def least_squares_phase(mu, band=LS_BAND):
    """Taps minimizing the squared response error against a delay of mu up to band (cycles per sample)."""
    gram = cosine_integral(OFFSETS[:, None] - OFFSETS[None, :], band)
    target = cosine_integral(OFFSETS - mu, band)
    return scipy.linalg.solve(gram, target, assume_a="pos")


def lagrange_phase(mu):
    taps = np.ones(TAPS)
    for tap in range(TAPS):
        for other in range(TAPS):
            if other != tap:
                taps[tap] *= (mu - OFFSETS[other]) / (OFFSETS[tap] - OFFSETS[other])
    return taps


def quantize(real, unity_dc=True):
    """Round to 1/4096 and, for an interpolator, put the DC residue on the tap that rounded furthest."""
    real = np.asarray(real, float)
    scaled = real * ONE
    coefs = np.round(scaled).astype(np.int64)
    if unity_dc:
        for phase in range(coefs.shape[0]):
            residue = ONE - coefs[phase].sum()
            while residue:
                step = int(np.sign(residue))
                error = (scaled[phase] - coefs[phase]) * step
                tap = int(np.argmax(error))
                coefs[phase, tap] += step
                residue -= step
    assert coefs.min() >= COEF_MIN and coefs.max() <= COEF_MAX
    return coefs


def least_squares_set(band=LS_BAND):
    return quantize([least_squares_phase(phase / PHASES, band) for phase in range(PHASES)])


def lagrange_set():
    return quantize([lagrange_phase(phase / PHASES) for phase in range(PHASES)])


def identity_set():
    coefs = np.zeros((PHASES, TAPS), np.int64)
    coefs[:, 1] = ONE
    return coefs


def max_gain_set(band=LS_BAND):
    """Every phase holds the least-squares half-sample phase, the one with the largest sum of magnitudes."""
    ls = least_squares_set(band)
    worst = int(np.argmax(np.abs(ls).sum(axis=1)))
    return np.repeat(ls[worst:worst + 1], PHASES, axis=0)


def overdrive_set():
    """Taps of alternating full-scale sign, so a full-scale input saturates the interpolator."""
    coefs = np.empty((PHASES, TAPS), np.int64)
    coefs[:, 0::2] = COEF_MAX
    coefs[:, 1::2] = COEF_MIN
    return coefs


COEF_SETS = {
    "identity": identity_set,
    "lagrange": lagrange_set,
    "ls": least_squares_set,
    "maxgain": max_gain_set,
    "overdrive": overdrive_set,
}


def response_error(coefs, band=LS_BAND, points=512):
    """Largest magnitude of H(w) - exp(j w mu) over phases and frequencies up to band."""
    omega = np.linspace(0, 2 * np.pi * band, points)
    worst = 0.0
    for phase in range(PHASES):
        taps = np.asarray(coefs[phase], float) / ONE
        response = (taps[None, :] * np.exp(1j * omega[:, None] * OFFSETS[None, :])).sum(axis=1)
        ideal = np.exp(1j * omega * phase / PHASES)
        worst = max(worst, float(np.abs(response - ideal).max()))
    return worst


def write_coefs(path, coefs):
    with open(path, "w") as handle:
        for value in np.asarray(coefs).reshape(-1):
            handle.write(f"{int(value) & 0xFFFF:04x}\n")


def read_coefs(path):
    with open(path) as handle:
        raw = [int(line.split()[0], 16) for line in handle if line.strip() and not line.startswith(("#", "//"))]
    if len(raw) != PHASES * TAPS:
        raise ValueError(f"{path}: {len(raw)} coefficients")
    values = []
    for word in raw:
        value = word & 0x3FFF
        values.append(value - (1 << 14) if value & 0x2000 else value)
    return np.array(values, np.int64).reshape(PHASES, TAPS)
