"""Floating-point receiver with the estimator structure of the block."""

from dataclasses import dataclass

import numpy as np

from . import ldpc, tx, wiener


@dataclass
class Detection:
    start: int
    cfo: float
    coarse: int
    metric: float
    noise: float = 0.0


def autocorrelation(streams, nfft):
    """P(d) and R(d) of the specification for every d, summed over antennas."""
    half = nfft // 2
    r = np.atleast_2d(streams)
    prod = (r[:, :-half] * np.conj(r[:, half:])).sum(axis=0)
    power = (np.abs(r[:, half:]) ** 2).sum(axis=0)
    kernel = np.ones(half)
    p = np.convolve(prod, kernel, mode="valid")
    rr = np.convolve(power, kernel, mode="valid")
    return p, rr


# Fine timing takes the earliest candidate within PATH_DB of the strongest one and at
# least FLOOR times the correlation's noise floor that is not below its next later
# neighbour, and the FFT window starts BACKOFF samples early.
PATH_DB = 10 * np.log10(20)
FLOOR = 16
BACKOFF = 8


def detect(streams, desc, window_start, threshold=0x8000, min_power=0x10, path_db=PATH_DB):
    """Preamble in the window, or None; streams in sample units, shape (antennas, samples)."""
    n, cp = desc.nfft, desc.cp_len
    p, rr = autocorrelation(streams, n)
    first = window_start + cp
    last = min(window_start + desc.win - 1 + cp, p.size - 1)
    if last < first:
        return None
    d = np.arange(first, last + 1)
    ok = (np.abs(p[d]) ** 2 >= threshold / 65536 * rr[d] ** 2) & (rr[d] >= min_power * 65536)
    if not ok.any():
        return None

    # coarse peak of the qualifying plateau
    cand = d[ok]
    coarse = int(cand[np.argmax(np.abs(p[cand]))])
    cfo = -np.angle(p[coarse]) / (np.pi * n)

    # noise per sample and antenna from the difference of the two halves
    r = np.atleast_2d(streams)
    energy = (np.abs(r[:, coarse:coarse + n]) ** 2).sum()
    noise = max(float(energy - 2 * np.abs(p[coarse])), 0.0) / n / r.shape[0]

    # fine timing against the known preamble, derotated by the estimate
    ref = tx.ofdm_symbol(tx.preamble_carriers(n), n, cp)[cp:]
    r = np.atleast_2d(streams)
    positions, values = [], []
    for pos in range(max(0, coarse - cp), coarse + cp + 1):
        if pos + n > r.shape[1]:
            break
        seg = r[:, pos:pos + n] * np.exp(-2j * np.pi * cfo * np.arange(pos, pos + n))[None, :]
        positions.append(pos)
        values.append(float((np.abs(seg @ np.conj(ref)) ** 2).sum()))
    values = np.array(values)

    # earliest path peak within path_db of the strongest and well above the noise floor
    floor = FLOOR * noise * r.shape[0] * float(np.sum(np.abs(ref) ** 2))
    near = (values >= values.max() * 10 ** (-path_db / 10)) & ((values >= floor) | (values == values.max()))
    near[:-1] &= values[:-1] >= values[1:]
    best = positions[int(np.flatnonzero(near)[0])]
    if not first <= best <= window_start + desc.win - 1 + cp:
        return None
    return Detection(start=best - cp, cfo=cfo, coarse=coarse - cp,
                     metric=float(np.abs(p[coarse]) ** 2 / rr[coarse] ** 2), noise=noise)


def fft_symbols(streams, desc, start, cfo, backoff=BACKOFF):
    """Used carriers of the preamble and every data symbol, shape (antennas, 1 + nsym, Nu)."""
    n, cp = desc.nfft, desc.cp_len
    back = min(backoff, cp)
    r = np.atleast_2d(streams)
    bins = tx.carrier_bins(n) % n
    out = np.zeros((r.shape[0], desc.nsym + 1, bins.size), dtype=complex)
    for s in range(desc.nsym + 1):
        t0 = start + s * (n + cp) + cp - back
        t = np.arange(t0, t0 + n)
        seg = r[:, t0:t0 + n] * np.exp(-2j * np.pi * cfo * t)[None, :]
        out[:, s] = (np.fft.fft(seg, axis=1) / np.sqrt(n))[:, bins]
    return out


def preamble_reference(y_pre, nfft):
    """Least-squares estimate of every grid point from the preamble, shape (antennas, G)."""
    x = tx.preamble_carriers(nfft)
    bins = tx.carrier_bins(nfft)
    nu = bins.size
    est = np.zeros_like(y_pre)
    even = x != 0
    est[:, even] = y_pre[:, even] / x[even]
    ref = np.zeros((y_pre.shape[0], nu // 3), dtype=complex)
    for g in range(nu // 3):
        k = 3 * g
        if even[k]:
            ref[:, g] = est[:, k]
        else:
            near = [j for j in (k - 1, k + 1) if 0 <= j < nu and even[j]]
            ref[:, g] = est[:, near].mean(axis=1)
    return ref


def phase_terms(z, bins, refine=True):
    """Common phase and phase slope per bin of the pilot products z.

    Without refine the slope comes from the products of neighbouring pilots.
    With refine it comes from two passes of a fit weighted by |z| across the
    band, which has the longer lever arm and needs no neighbour products; it
    assumes less than about 0.006 rad per bin, a drift of one sample since the
    reference.
    """
    if not refine:
        slope = np.angle((z[1:] * np.conj(z[:-1])).sum()) / np.mean(np.diff(bins))
        return np.angle((z * np.exp(-1j * slope * bins)).sum()), slope
    cpe, slope = np.angle(z.sum()), 0.0
    w = np.abs(z)
    a = np.array([[w.sum(), (w * bins).sum()], [(w * bins).sum(), (w * bins * bins).sum()]])
    for _ in range(2):
        theta = np.angle(z * np.exp(-1j * (cpe + slope * bins)))
        c, s = np.linalg.solve(a, np.array([(w * theta).sum(), (w * bins * theta).sum()]))
        cpe, slope = cpe + c, slope + s
    return cpe, slope


def preamble_empty(nfft):
    """Used carriers of the preamble that carry nothing and enter the noise sum: the odd
    bins but -3, -1, 1 and 3, where a DC residual moved by the CFO would land."""
    return (tx.preamble_carriers(nfft) == 0) & (np.abs(tx.carrier_bins(nfft)) > 3)


@dataclass
class Result:
    equalized: np.ndarray
    weight: np.ndarray
    channel: np.ndarray
    noise: float
    signal: float
    cpe: np.ndarray
    slope: np.ndarray

    @property
    def snr_db(self):
        """The specification's SNR; a pilot power not above the noise gives -inf."""
        if self.noise <= 0:
            return float("inf")
        return 10 * np.log10(self.signal / self.noise) if self.signal > 0 else float("-inf")


def estimate(y, desc, time_taps, freq_taps, lookahead=0, tracking="latest"):
    """Phase tracking, time and frequency filtering, MRC; y from fft_symbols.

    tracking: "latest" (against the newest corrected pilot of each grid point,
    the preamble for its first), "pairs" (the same with the neighbour-product
    slope only), "preamble" (always against the preamble) or "none".
    """
    n_fft = desc.nfft
    bins = tx.carrier_bins(n_fft).astype(float)
    nu = bins.size
    grid = nu // 3
    nant = y.shape[0]
    pilots = tx.pilot_values(n_fft)
    ref = preamble_reference(y[:, 0], n_fft)

    # least squares and phase tracking against the latest corrected pilot
    corrected = np.zeros((nant, desc.nsym, grid), dtype=complex)
    cpe = np.zeros(desc.nsym)
    slope = np.zeros(desc.nsym)
    latest = ref.copy()
    for n in range(desc.nsym):
        k = np.flatnonzero(tx.pilot_mask(n_fft, n))
        g = k // 3
        ls = y[:, n + 1, k] * pilots[k][None, :]
        zsum = (ls * np.conj(latest[:, g])).sum(axis=0)
        if tracking == "none":
            cpe[n], slope[n] = 0.0, 0.0
        else:
            cpe[n], slope[n] = phase_terms(zsum, bins[k], refine=tracking != "pairs")
        rot = np.exp(-1j * (cpe[n] + slope[n] * bins[k]))
        corrected[:, n, g] = ls * rot[None, :]
        if tracking != "preamble":
            latest[:, g] = corrected[:, n, g]

    # time filter per grid point, then frequency filter per carrier
    h = np.zeros((nant, desc.nsym, nu), dtype=complex)
    fsel = np.array([wiener.freq_vector_index(k, n_fft) for k in range(nu)])
    fstart = np.array([wiener.window_start(k, n_fft) for k in range(nu)])
    taps_idx = fstart[:, None] + np.arange(wiener.TAPS_FREQ)[None, :]
    for n in range(desc.nsym):
        ht = np.zeros((nant, grid), dtype=complex)
        for g in range(grid):
            syms, d = wiener.pilot_window(n, g, desc.nsym, lookahead)
            w = time_taps[wiener.time_vector_index(d, len(syms))]
            ht[:, g] = (corrected[:, syms, g] * w[None, :len(syms)]).sum(axis=1)
        h[:, n] = (ht[:, taps_idx] * freq_taps[fsel][None, :, :]).sum(axis=2)

    # remove the phase terms from the data and combine
    rot = np.exp(-1j * (cpe[:, None] + slope[:, None] * bins[None, :]))
    yc = y[:, 1:] * rot[None]
    power = (np.abs(h) ** 2).sum(axis=0)
    eq = (np.conj(h) * yc).sum(axis=0) / np.maximum(power, 1e-30)

    # noise on the preamble's empty odd bins, signal as the pilots' power less that noise
    empty = preamble_empty(n_fft)
    noise = float(np.mean(np.abs(y[:, 0, empty]) ** 2))
    pilot_power = np.concatenate([np.abs(y[:, n + 1, tx.pilot_mask(n_fft, n)]).reshape(-1) ** 2
                                  for n in range(desc.nsym)])
    signal = float(np.mean(pilot_power)) - noise
    return Result(equalized=eq, weight=power / noise, channel=h, noise=noise, signal=signal,
                  cpe=cpe, slope=slope)


def data_carriers(result, desc):
    """Equalized data symbols and weights in burst order."""
    eq, wt = [], []
    for n in range(desc.nsym):
        mask = ~tx.pilot_mask(desc.nfft, n)
        eq.append(result.equalized[n, mask])
        wt.append(result.weight[n, mask])
    return np.concatenate(eq), np.concatenate(wt)


def demap(symbols, weight, qm):
    """Max-log LLRs, positive for a 0 bit, shape (symbols, Qm)."""
    points, labels = tx.constellation(qm)
    dist = np.abs(symbols[:, None] - points[None, :]) ** 2
    llr = np.zeros((symbols.size, qm))
    for i in range(qm):
        one = labels[:, i] == 1
        llr[:, i] = dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)
    return llr * weight[:, None]


def evm_db(symbols, reference):
    return 10 * np.log10(np.mean(np.abs(symbols - reference) ** 2) / np.mean(np.abs(reference) ** 2))


def codeword_llrs(llr, desc, c):
    """Stream LLRs of codeword c from per-symbol LLRs."""
    per = desc.e // desc.qm
    return tx.deinterleave(llr[c * per:(c + 1) * per], desc.qm)


def recover_float(stream, z, kb, e, filler=1e3):
    app = np.zeros(ldpc.COLS * z)
    pos = ldpc.buffer_index(z, kb)[np.arange(e) % ldpc.ncb(z, kb)]
    np.add.at(app, pos, stream)
    app = app.reshape(ldpc.COLS, z)
    app[kb:ldpc.SYS_COLS] = filler
    return app


def quantize_llr(stream, scale, llr_w):
    top = 2 ** (llr_w - 1) - 1
    return np.clip(np.round(np.asarray(stream) * scale), -top, top).astype(np.int64)


def decode_codeword(stream, desc, layers, llr_scale=2.0, llr_w=6):
    """Fixed-point decoder result (hard decisions, iterations, converged) of one codeword."""
    q = quantize_llr(stream, llr_scale, llr_w)
    app_q = ldpc.rate_recover(q, desc.z, desc.kb, desc.e, llr_w,
                              order=ldpc.arrival_order(desc.e, desc.qm))
    return ldpc.decode_fixed(app_q, desc.z, desc.kb, layers, desc.iters, llr_w)


def receive(streams, desc, time_taps, freq_taps, lookahead=0, start=None, cfo=None,
            window_start=None, backoff=BACKOFF, llr_w=6, llr_scale=2.0, offset=0.0,
            threshold=0x8000, min_power=0x10, path_db=PATH_DB):
    """Whole burst: detection (unless start and cfo are given), estimation and both decoders."""
    det = None
    if start is None:
        det = detect(streams, desc, window_start, threshold, min_power, path_db)
        if det is None:
            return {"detected": False}
        start, cfo = det.start, det.cfo
    y = fft_symbols(streams, desc, start, cfo, backoff)
    res = estimate(y, desc, time_taps, freq_taps, lookahead)
    eq, wt = data_carriers(res, desc)

    # the demapper scales by the preamble's noise, which it has before the first symbol
    if det is not None and det.noise > 0:
        wt = wt * res.noise / det.noise
    llr = demap(eq, wt, desc.qm)
    layers = ldpc.layers_run(desc.z, desc.kb, desc.e)
    out = {"detected": True, "start": start, "cfo": cfo, "result": res, "equalized": eq,
           "llr": llr, "float": [], "fixed": []}
    for c in range(desc.ncw):
        stream = codeword_llrs(llr, desc, c)
        app = recover_float(stream, desc.z, desc.kb, desc.e)
        out["float"].append(ldpc.decode_float(app, desc.z, desc.kb, layers, desc.iters, offset))
        out["fixed"].append(decode_codeword(stream, desc, layers, llr_scale, llr_w))
    return out
