"""Wiener coefficient sets of the channel estimator and their word format."""

import numpy as np
import scipy.linalg
import scipy.special

from .tx import carrier_bins, used_count

TIME_VECTORS = 28
FREQ_VECTORS = 72
TAPS_TIME = 4
TAPS_FREQ = 12
WORDS = TIME_VECTORS * TAPS_TIME + FREQ_VECTORS * TAPS_FREQ
FRAC = 14


def time_vector_index(d, v):
    return 4 * (d + 3) + (v - 1)


def pilot_window(n, g, nsym, lookahead):
    """Symbols of the pilots that the time filter uses for grid g in data symbol n, newest first."""
    u = min(nsym - 1, max(n + lookahead, 3))
    newest = u - ((u - g) % 4)
    v = min(4, newest // 4 + 1)
    return [newest - 4 * j for j in range(v)], newest - n


def window_start(k, nfft):
    grid = used_count(nfft) // 3
    return min(max(k // 3 - 5, 0), grid - 12)


def freq_vector_index(k, nfft):
    nu = used_count(nfft)
    if k < 18:
        return 3 + k
    if k >= nu - 18:
        return 21 + k - (nu - 18)
    if nu // 2 - 18 <= k <= nu // 2 + 14:
        return 39 + k - (nu // 2 - 18)
    return k % 3


def representative_carrier(f, nfft):
    """A carrier that uses frequency vector f."""
    nu = used_count(nfft)
    if f < 3:
        return 60 + f
    if f < 21:
        return f - 3
    if f < 39:
        return nu - 18 + f - 21
    return nu // 2 - 18 + f - 39


def time_taps(d, v, doppler_norm, noise, unbiased=True):
    """MMSE taps for pilots at symbol offsets d, d-4, .. from the target; doppler_norm = fD·Tsym."""
    offsets = d - 4 * np.arange(v)
    rho = lambda delta: scipy.special.j0(2 * np.pi * doppler_norm * delta)  # noqa: E731
    r_oo = rho(offsets[:, None] - offsets[None, :]) + noise * np.eye(v)
    r_ho = rho(offsets)
    w = scipy.linalg.solve(r_oo, r_ho, assume_a="pos")
    return w / w.sum() if unbiased else w


def freq_correlation(delta_bins, delays, power, nfft):
    return (power[None, :] * np.exp(-2j * np.pi * np.multiply.outer(delta_bins, delays) / nfft)).sum(-1)


def freq_taps(k, nfft, delays, power, noise, unbiased=True):
    """MMSE taps of carrier k over the 12 grid points of its window, true bins across DC."""
    bins = carrier_bins(nfft)
    s = window_start(k, nfft)
    grid_bins = bins[3 * (s + np.arange(TAPS_FREQ))]
    r_gg = freq_correlation(grid_bins[:, None] - grid_bins[None, :], delays, power, nfft)
    r_gg = r_gg.reshape(TAPS_FREQ, TAPS_FREQ) + noise * np.eye(TAPS_FREQ)
    r_hg = freq_correlation(bins[k] - grid_bins, delays, power, nfft)
    w = scipy.linalg.solve(r_gg.T, r_hg)
    return w / np.dot(w, np.conj(r_hg)).real if unbiased else w


def delay_window(cp_len, backoff, error=2):
    """Flat power delay profile from -error to cp_len - backoff samples after the
    timing point, the paths that the prefix holds with a timing error of up to
    error samples either way.

    Firmware does not know the channel, only that fine timing puts the earliest
    path at the timing point and that the prefix covers what comes later.
    """
    back = min(backoff, cp_len)
    delays = np.arange(-error, cp_len - back + 1, dtype=float)
    return delays, np.full(delays.size, 1.0 / delays.size)


def coefficients(delays, powers, doppler_hz, snr_db, nfft=1024, cp_len=128, lookahead=0,
                 backoff=8, sample_rate=30.72e6, unbiased=True):
    """Float coefficient set: time taps (28, 4) and frequency taps (72, 12).

    delays are path delays in samples from the receiver's timing point and
    powers their linear powers; the FFT window starts backoff samples early,
    which adds to every delay. With unbiased every vector is scaled to unit
    gain on the channel it estimates, because two cascaded MMSE filters would
    otherwise shrink the estimate twice at low SNR.
    """
    delays = np.asarray(delays, dtype=float) + backoff
    power = np.asarray(powers, dtype=float)
    power = power / power.sum()
    noise = 10 ** (-snr_db / 10)
    doppler_norm = doppler_hz * (nfft + cp_len) / sample_rate

    time = np.zeros((TIME_VECTORS, TAPS_TIME), dtype=complex)
    for d in range(-3, 4):
        for v in range(1, 5):
            time[time_vector_index(d, v), :v] = time_taps(d, v, doppler_norm, noise, unbiased)

    # noise left on the time-filtered grid, averaged over the steady-state offsets
    gains = [np.sum(np.abs(time[time_vector_index(d, 4)]) ** 2)
             for d in range(lookahead - 3, lookahead + 1)]
    freq_noise = noise * float(np.mean(gains))

    freq = np.zeros((FREQ_VECTORS, TAPS_FREQ), dtype=complex)
    for f in range(FREQ_VECTORS):
        freq[f] = freq_taps(representative_carrier(f, nfft), nfft, delays, power, freq_noise,
                           unbiased)
    return time, freq


def to_words(time, freq):
    """The 976 bank words: real part in bits 15:0, imaginary in 31:16, 14 fractional bits."""
    taps = np.concatenate([np.asarray(time).reshape(-1), np.asarray(freq).reshape(-1)])
    scale = 2 ** FRAC
    re = np.clip(np.round(taps.real * scale), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(taps.imag * scale), -32768, 32767).astype(np.int64)
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


def from_words(words):
    """Taps back from bank words, as the estimator sees them."""
    w = np.asarray(words, dtype=np.int64)
    re = ((w & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((w >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    taps = (re + 1j * im) / 2 ** FRAC
    return (taps[:TIME_VECTORS * TAPS_TIME].reshape(TIME_VECTORS, TAPS_TIME),
            taps[TIME_VECTORS * TAPS_TIME:].reshape(FREQ_VECTORS, TAPS_FREQ))


def saturated(time, freq):
    """Taps outside the word range, which to_words clips."""
    taps = np.concatenate([np.asarray(time).reshape(-1), np.asarray(freq).reshape(-1)])
    return int(np.sum((np.abs(taps.real) >= 2) | (np.abs(taps.imag) >= 2)))
