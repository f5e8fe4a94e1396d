#!/usr/bin/env python3
"""Post-equalization EVM with the estimator's fixed-point rounding against floating point, two-path Rayleigh at 30 dB."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import chest_model as cm  # noqa: E402


def round_shift(x):
    return np.floor((x + 2 ** 13) / 2 ** 14)


def fixed_estimate(pilots, nsym, lookahead, tq, fq, ht_bits=18):
    """Same equations as chest_model.estimate, on integer taps and pilots, with
    the design's rounding and saturation."""
    tint = np.round(tq * 2 ** 14)
    fint = np.round(fq * 2 ** 14)
    nu, grid = 840, 280
    limit = 2 ** (ht_bits - 1)
    out = np.zeros((nsym, nu), complex)
    for n in range(nsym):
        u = cm.newest(n, lookahead, nsym)
        ht = np.zeros(grid, complex)
        for g in range(grid):
            m0 = u - ((u - g) % 4)
            syms = list(range(m0, -1, -4))[:4]
            t = 4 * (m0 - n + 3) + len(syms) - 1
            acc = sum(tint[t, j] * pilots[m][g] for j, m in enumerate(syms))
            ht[g] = np.clip(round_shift(acc.real), -limit, limit - 1) + 1j * np.clip(round_shift(acc.imag), -limit, limit - 1)
        for k in range(nu):
            s = cm.window_start(k, grid)
            acc = np.sum(fint[cm.freq_vector(k, nu)] * ht[s:s + 12])
            out[n, k] = np.clip(round_shift(acc.real), -32768, 32767) + 1j * np.clip(round_shift(acc.imag), -32768, 32767)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", type=int, default=4)
    parser.add_argument("--level", type=float, default=2000.0, help="channel rms at the FFT output")
    opts = parser.parse_args()
    nsym, nu, lookahead, snr = 14, 840, 3, 30.0
    tt = cm.time_set(doppler=0.01, shift=0.0, noise=10 ** (-snr / 10))
    ft = cm.freq_set(([0.0, 20.0], [1.0, 1.0]), noise=10 ** (-snr / 10))
    _, tq, fq = cm.words(tt, ft)
    worst = 0.0
    for seed in range(opts.seeds):
        rng = np.random.default_rng(seed)
        b = cm.bin_of(np.arange(nu), nu)
        h = np.zeros((2, nsym, nu), complex)
        for a in range(2):
            for delay in (0.0, 20.0):
                freq = rng.uniform(-0.01, 0.01, 8)
                phase = rng.uniform(0, 2 * np.pi, 8)
                gain = np.sqrt(0.5 / 8) * np.exp(1j * (phase[None, :] + 2 * np.pi * freq[None, :] * np.arange(nsym)[:, None])).sum(1)
                h[a] += gain[:, None] * np.exp(-2j * np.pi * b[None, :] * delay / 1024)
        h *= opts.level
        sigma = opts.level * 10 ** (-snr / 20) / np.sqrt(2)
        x = (rng.choice([-1, 1], (nsym, nu)) + 1j * rng.choice([-1, 1], (nsym, nu))) / np.sqrt(2)
        y = h * x[None] + sigma * (rng.standard_normal(h.shape) + 1j * rng.standard_normal(h.shape))
        pilots = np.zeros((2, nsym, 280), complex)
        for m in range(nsym):
            g = np.arange(m % 4, 280, 4)
            pilots[:, m, g] = np.round(h[:, m, 3 * g] + sigma * (rng.standard_normal((2, g.size)) + 1j * rng.standard_normal((2, g.size))))
        evm = {}
        for name in ("float", "fixed"):
            if name == "float":
                est = np.array([cm.estimate(pilots[a], nsym, 1024, lookahead, tq, fq)[0] for a in range(2)])
            else:
                est = np.array([fixed_estimate(pilots[a], nsym, lookahead, tq, fq) for a in range(2)])
            xe = np.sum(np.conj(est) * y, 0) / np.sum(np.abs(est) ** 2, 0)
            evm[name] = 10 * np.log10(np.mean(np.abs(xe - x) ** 2))
        worst = max(worst, evm["fixed"] - evm["float"])
        print(f"seed {seed}: EVM float {evm['float']:.2f} dB, fixed {evm['fixed']:.2f} dB, "
              f"difference {evm['fixed'] - evm['float']:.3f} dB")
    print(f"largest difference {worst:.3f} dB")


if __name__ == "__main__":
    main()
