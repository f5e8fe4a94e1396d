"""Channel: multipath Rayleigh fading with Doppler, CFO, sampling offset and noise."""

from dataclasses import dataclass, field

import numpy as np

from .tx import used_count, carrier_bins

SAMPLE_RATE = 30.72e6


@dataclass
class Channel:
    """Channel settings; delays in samples, powers in dB, cfo in cycles per sample."""

    delays: tuple = (0,)
    powers_db: tuple = (0.0,)
    rayleigh: bool = False
    doppler_hz: float = 0.0
    cfo: float = 0.0
    sfo_ppm: float = 0.0
    snr_db: float = 30.0
    fade_antenna: int = -1
    fade_third: int = 1
    fade_db: float = 30.0
    sinusoids: int = 16
    normalize: bool = False
    seed: int = 0
    extra: dict = field(default_factory=dict)

    def pdp(self):
        p = 10 ** (np.asarray(self.powers_db, dtype=float) / 10)
        return np.asarray(self.delays, dtype=float), p / p.sum()


def two_path(snr_db=30.0, doppler_hz=100.0, seed=0, powers_db=(0.0, -3.0), **kw):
    """Two-path Rayleigh channel, paths at 0 and 1 us, by default the second 3 dB down."""
    return Channel(delays=(0, 31), powers_db=powers_db, rayleigh=True,
                   doppler_hz=doppler_hz, snr_db=snr_db, seed=seed, **kw)


def fading_process(length, doppler_hz, sinusoids, rng):
    """Unit-power Rayleigh gain over length samples, sum of sinusoids (Jakes spectrum)."""
    if doppler_hz == 0:
        g = rng.normal(size=2) / np.sqrt(2)
        return np.full(length, g[0] + 1j * g[1])
    t = np.arange(length) / SAMPLE_RATE
    theta = rng.uniform(-np.pi, np.pi)
    alpha = (2 * np.pi * np.arange(1, sinusoids + 1) - np.pi + theta) / (4 * sinusoids)
    phi_i = rng.uniform(-np.pi, np.pi, sinusoids)
    phi_q = rng.uniform(-np.pi, np.pi, sinusoids)
    wd = 2 * np.pi * doppler_hz
    re = np.cos(wd * np.outer(t, np.cos(alpha)) + phi_i).sum(axis=1)
    im = np.cos(wd * np.outer(t, np.sin(alpha)) + phi_q).sum(axis=1)
    return (re + 1j * im) / np.sqrt(sinusoids)


def path_gains(ch, nant, length, rng):
    """Per antenna and path, the complex gain over time, shape (nant, paths, length)."""
    delays, power = ch.pdp()
    gains = np.zeros((nant, delays.size, length), dtype=complex)
    for a in range(nant):
        for p in range(delays.size):
            g = fading_process(length, ch.doppler_hz, ch.sinusoids, rng) if ch.rayleigh else 1.0
            gains[a, p] = np.sqrt(power[p]) * g

    # With normalize each path keeps its fading but carries exactly its nominal power,
    # averaged over antennas and time, so that the path ratio a test names is the one sent.
    if ch.normalize and ch.rayleigh:
        for p in range(delays.size):
            gains[:, p] *= np.sqrt(power[p] / np.mean(np.abs(gains[:, p]) ** 2))
    return gains


def fade_mask(ch, nfft, length):
    """Frequency response of the faded antenna on a length-point FFT grid."""
    nu = used_count(nfft)
    bins = carrier_bins(nfft)
    third = nu // 3
    lo = bins[ch.fade_third * third] - 0.5
    hi = bins[min(nu - 1, (ch.fade_third + 1) * third - 1)] + 0.5
    f = np.fft.fftfreq(length) * nfft
    inside = (f >= lo) & (f <= hi)
    return np.where(inside, 10 ** (-ch.fade_db / 20), 1.0)


def resample(x, ratio, taps=16):
    """x read at instants n·ratio by windowed-sinc interpolation."""
    n = np.arange(x.size)
    pos = n * ratio
    base = np.floor(pos).astype(np.int64)
    mu = pos - base
    k = np.arange(-taps + 1, taps + 1)
    idx = base[:, None] + k[None, :]
    arg = k[None, :] - mu[:, None]
    win = np.kaiser(2 * taps + 1, 8.0)
    w = np.sinc(arg) * np.interp(arg, np.arange(-taps, taps + 1), win)
    ok = (idx >= 0) & (idx < x.size)
    return (np.where(ok, x[np.clip(idx, 0, x.size - 1)], 0) * w).sum(axis=1)


def apply(x, ch, nant, nfft):
    """Received streams of tx stream x, shape (nant, len(x)), and what the receiver should see.

    x has unit mean power per used carrier while a burst is on; the noise per
    unitary FFT bin is 10^(-snr/10). The second return value holds the path
    gains and the noise variance.
    """
    rng = np.random.default_rng(ch.seed)
    delays, _ = ch.pdp()
    gains = path_gains(ch, nant, x.size, rng)
    y = np.zeros((nant, x.size), dtype=complex)
    for a in range(nant):
        for p, d in enumerate(delays.astype(int)):
            shifted = np.concatenate([np.zeros(d, dtype=complex), x[:x.size - d]])
            y[a] += gains[a, p] * shifted
        if a == ch.fade_antenna:
            y[a] = np.fft.ifft(np.fft.fft(y[a]) * fade_mask(ch, nfft, x.size))

    t = np.arange(x.size)
    if ch.cfo:
        y *= np.exp(2j * np.pi * ch.cfo * t)[None, :]
    if ch.sfo_ppm:
        y = np.stack([resample(y[a], 1 + ch.sfo_ppm * 1e-6) for a in range(nant)])

    sigma2 = 10 ** (-ch.snr_db / 10)
    noise = (rng.normal(size=y.shape) + 1j * rng.normal(size=y.shape)) * np.sqrt(sigma2 / 2)
    return y + noise, {"gains": gains, "sigma2": sigma2, "clean": y}


def frequency_response(ch, gains, nfft, t):
    """True channel on the used carriers at sample t, shape (nant, Nu)."""
    delays, _ = ch.pdp()
    bins = carrier_bins(nfft)
    h = np.einsum("ap,pk->ak", gains[:, :, t],
                  np.exp(-2j * np.pi * np.outer(delays, bins) / nfft))
    if ch.fade_antenna >= 0:
        nu = used_count(nfft)
        third = nu // 3
        k = np.arange(nu)
        inside = (k >= ch.fade_third * third) & (k < (ch.fade_third + 1) * third)
        h[ch.fade_antenna, inside] *= 10 ** (-ch.fade_db / 20)
    return h
