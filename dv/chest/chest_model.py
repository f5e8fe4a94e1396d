"""Wiener coefficient sets and the channel estimator's filter equations, from the interface specification."""
import numpy as np
import scipy.linalg
import scipy.special

COEF_FRAC = 14
TIME_VECTORS = 28
FREQ_VECTORS = 72
FREQ_BASE = 112
WORDS = 976


def used(nfft):
    return 840 if nfft == 1024 else 420


def bin_of(k, nu):
    k = np.asarray(k)
    return np.where(k < nu // 2, k - nu // 2, k - nu // 2 + 1)


def window_start(k, grid):
    return np.minimum(np.maximum(k // 3 - 5, 0), grid - 12)


def freq_vector(k, nu):
    if k < 18:
        return 3 + k
    if k >= nu - 18:
        return 21 + k - (nu - 18)
    if nu // 2 - 18 <= k <= nu // 2 + 14:
        return 39 + k - (nu // 2 - 18)
    return k % 3


def newest(n, lookahead, nsym):
    return min(nsym - 1, max(n + lookahead, 3))


def time_set(doppler, shift, noise):
    """Time vectors w[t][j] for every (d, v): pilots at d - 4j, target at 0.
    doppler and shift are in cycles per symbol."""
    def corr(lag):
        return scipy.special.j0(2 * np.pi * doppler * lag) * np.exp(2j * np.pi * shift * lag)
    taps = np.zeros((TIME_VECTORS, 4), complex)
    for d in range(-3, 4):
        for v in range(1, 5):
            pos = d - 4 * np.arange(v)
            rpp = corr(pos[:, None] - pos[None, :]) + noise * np.eye(v)
            rhp = corr(0 - pos)
            w = scipy.linalg.solve(rpp.T, rhp)
            taps[4 * (d + 3) + v - 1, :v] = w
    return taps


def freq_corr(profile, nfft=1024):
    delays, powers = profile
    powers = np.asarray(powers, float) / np.sum(powers)

    def corr(dbin):
        dbin = np.asarray(dbin, float)
        return np.sum(powers[None, :] * np.exp(-2j * np.pi * np.multiply.outer(dbin, delays) / nfft), axis=-1)
    return corr


def freq_set(profile, noise):
    """72 frequency vectors from the true bin positions at 840 carriers."""
    nu, grid = 840, 280
    corr = freq_corr(profile)
    taps = np.zeros((FREQ_VECTORS, 12), complex)
    examples = {}
    for k in range(nu):
        examples.setdefault(freq_vector(k, nu), k)
    for f in range(FREQ_VECTORS):
        k = examples[f]
        s = window_start(k, grid)
        gb = bin_of(3 * (s + np.arange(12)), nu).astype(float)
        rgg = corr(gb[:, None] - gb[None, :]) + noise * np.eye(12)
        rkg = corr(bin_of(k, nu) - gb)
        taps[f] = scipy.linalg.solve(rgg.T, rkg)
    return taps


def quantize(taps):
    q = np.round(taps * 2 ** COEF_FRAC)
    return np.clip(q.real, -32768, 32767) + 1j * np.clip(q.imag, -32768, 32767)


def words(time_taps, freq_taps):
    tq, fq = quantize(time_taps), quantize(freq_taps)
    flat = np.concatenate([tq.ravel(), fq.ravel()])
    re = flat.real.astype(np.int64) & 0xFFFF
    im = flat.imag.astype(np.int64) & 0xFFFF
    return (im << 16) | re, tq / 2 ** COEF_FRAC, fq / 2 ** COEF_FRAC


def estimate(pilots, nsym, nfft, lookahead, time_taps, freq_taps):
    """Filter equations: pilots[m][g] complex (grid points of symbol m only).
    Returns H[n][k] and the rounding bound of each carrier in output units."""
    nu = used(nfft)
    grid = nu // 3
    out = np.zeros((nsym, nu), complex)
    bound = np.zeros(nu)
    for n in range(nsym):
        u = newest(n, lookahead, nsym)
        ht = np.zeros(grid, complex)
        for g in range(grid):
            m0 = u - ((u - g) % 4)
            syms = [m for m in range(m0, -1, -4)][:4]
            v = len(syms)
            t = 4 * (m0 - n + 3) + v - 1
            ht[g] = sum(time_taps[t, j] * pilots[m][g] for j, m in enumerate(syms))
        for k in range(nu):
            s = window_start(k, grid)
            w = freq_taps[freq_vector(k, nu)]
            out[n, k] = np.sum(w * ht[s:s + 12])
            bound[k] = 0.51 + 0.5 * np.sum(np.abs(w.real) + np.abs(w.imag))
    return out, bound
