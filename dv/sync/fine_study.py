#!/usr/bin/env python3
"""Floating-point study of fine timing: reference sidelobes and first-path timing error."""

import argparse
import sys

import numpy as np

import gen_sync as gen

# Rule of the Interface specification, section Burst timing and detection
LANES = 96
STRONG_FIRST = -64
WEAK_FIRST = -48
MARGIN = 13.0
FLOOR = 16.0
STEP = 0.7
BOUND = 2


def reference(nfft):
    """Five-level reference of one preamble half with a Hamming-weighted spectrum."""
    lag = nfft // 2
    edge = (840 if nfft == 1024 else 420) // 2
    n = np.arange(lag)
    shaped = np.zeros(lag, dtype=complex)
    spectrum = np.fft.fft(gen.preamble_useful(nfft))
    for b in gen.used_bins(nfft):
        if b % 2 == 0:
            weight = 0.54 + 0.46 * np.cos(np.pi * b / (edge + 2))
            shaped += weight * spectrum[b % nfft] * np.exp(2j * np.pi * b * n / nfft)
    sigma = np.sqrt(np.mean(np.abs(shaped) ** 2) / 2)

    def level(v):
        return np.clip(np.round(v / (STEP * sigma)), -2, 2)

    return level(shaped.real) + 1j * level(shaped.imag)


def sidelobes(nfft):
    """Cyclic correlation of the preamble half with the reference, in dB below its peak."""
    lag_len = nfft // 2
    half = gen.preamble_useful(nfft)[:lag_len]
    corr = np.fft.ifft(np.fft.fft(half) * np.conj(np.fft.fft(reference(nfft))))
    power = np.abs(corr) ** 2
    power = 10 * np.log10(power / power[0])
    lag = np.arange(lag_len)
    lag = np.minimum(lag, lag_len - lag)
    return {d: float(power[lag >= d].max()) for d in (2, 3, 5, 10, 32)}


def coarse(rx, nfft, threshold):
    """Useful start from the autocorrelation run, as the detection rule gives it."""
    lag = nfft // 2
    p = 0
    r = 0
    for y in rx:
        c = np.concatenate([[0], np.cumsum(y[:-lag] * np.conj(y[lag:]))])
        e = np.concatenate([[0], np.cumsum(np.abs(y) ** 2)])
        n = len(y) - nfft
        p = p + c[lag:lag + n] - c[:n]
        r = r + e[nfft:nfft + n] - e[lag:lag + n]
    energy = sum(np.convolve(np.abs(y) ** 2, np.ones(nfft), mode="valid")[:len(y) - nfft] for y in rx)
    pp = np.abs(p) ** 2
    d = int(np.argmax(pp >= threshold * r ** 2))
    kept = d
    strong = pp[d] >= r[d] ** 2 / 2
    peak = pp[d]
    last = d
    miss = 0
    while miss < 32:
        d += 1
        if pp[d] > peak:
            peak = pp[d]
            strong = pp[d] >= r[d] ** 2 / 2
        if pp[d] >= 0.75 * peak:
            last = d
            miss = 0
        else:
            miss += 1
        if energy[d] ** 2 - 4 * pp[d] < energy[kept] ** 2 - 4 * pp[kept]:
            kept = d
    noise = max(float(energy[kept] - 2 * np.sqrt(pp[kept])), 0.0) / nfft
    return last - nfft // 16, strong, noise


def fine(rx, nfft, anchor, strong, noise=0.0):
    """Earliest candidate within MARGIN dB of the largest and FLOOR times the noise floor above
    it that is not below its later neighbour; noise is the noise power per sample summed over
    the antennas."""
    lag = nfft // 2
    count = LANES
    first = anchor + (STRONG_FIRST if strong else WEAK_FIRST)
    window = first + lag
    ref = reference(nfft)
    spectrum = np.conj(np.fft.fft(ref))
    metric = np.zeros(count)
    cands = first + np.arange(count)
    for y in rx:
        corr = np.fft.ifft(np.fft.fft(y[window:window + lag]) * spectrum)
        metric += np.abs(corr[(cands - window) % lag]) ** 2
    largest = metric.max()
    later = np.append(metric[1:], 0.0)
    floor = FLOOR * noise * np.sum(np.abs(ref) ** 2)
    ok = (metric * 10 ** (MARGIN / 10) >= largest) & (metric >= later) & ((metric >= floor) | (metric == largest))
    return int(cands[np.argmax(ok)])


def shifted(x, fraction):
    """x delayed by a fraction of a sample, band-limited."""
    if fraction == 0:
        return x
    freq = np.fft.fftfreq(len(x))
    return np.fft.ifft(np.fft.fft(x) * np.exp(-2j * np.pi * freq * fraction))


def burst(nfft, cp, paths, snr_db, nant, cfo_sc, rng, rayleigh):
    lead = 700
    pre = gen.preamble_useful(nfft)
    pre = pre / np.sqrt(np.mean(np.abs(pre) ** 2))
    parts = [(rng.normal(size=lead) + 1j * rng.normal(size=lead)) / np.sqrt(2), gen.with_cp(pre, cp)]
    for _ in range(2):
        d = gen.data_useful(nfft, rng)
        parts.append(gen.with_cp(d / np.sqrt(np.mean(np.abs(d) ** 2)), cp))
    x = np.concatenate(parts)
    t = np.arange(len(x) + 64)
    rx = []
    for _ in range(nant):
        y = np.zeros(len(t), dtype=complex)
        for delay, power_db in paths:
            g = 10 ** (power_db / 20) * np.exp(2j * np.pi * rng.uniform())
            if rayleigh:
                g *= (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
            whole = int(np.floor(delay))
            y[whole:whole + len(x)] += g * shifted(x, delay - whole)
        y += (rng.normal(size=len(t)) + 1j * rng.normal(size=len(t))) * 10 ** (-snr_db / 20) / np.sqrt(2)
        rx.append(y * np.exp(2j * np.pi * cfo_sc / nfft * t))
    return rx, lead + cp


def errors(nfft, cp_code, paths, snr_db, nant, trials, rng, rayleigh=False):
    cp = gen.cp_len(nfft, cp_code)
    threshold = 0.5 if snr_db > 4 else 0.1875
    out = []
    for _ in range(trials):
        rx, useful = burst(nfft, cp, paths, snr_db, nant, rng.uniform(-0.45, 0.45), rng, rayleigh)
        anchor, strong, noise = coarse(rx, nfft, threshold)
        out.append(fine(rx, nfft, anchor, strong, noise) - useful)
    return np.array(out)


def main():
    global MARGIN, FLOOR
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--margin", type=float, default=13.0)
    parser.add_argument("--floor", type=float, default=16.0)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    MARGIN = args.margin
    FLOOR = args.floor
    failed = 0

    print("Sidelobes of the reference (dB below the peak, at |lag| >= 2, 3, 5, 10, 32)")
    for nfft in (512, 1024):
        lobes = sidelobes(nfft)
        print(f"  N = {nfft}: " + ", ".join(f"{v:.1f}" for v in lobes.values()))
        if lobes[2] > -24.9:
            print("  FAIL: a sidelobe beyond one sample stands less than 24.9 dB below the peak")
            failed += 1

    print(f"Timing error, chosen minus true first-path useful start (samples), "
          f"{MARGIN:.0f} dB rule, {FLOOR:g} times the noise floor, bound -{BOUND}..+{BOUND}")
    cases = [("one path", ((0.5, 0.0),), 20),
             ("first 10 dB weaker", ((0.3, -10.0), (31.7, 0.0)), 20),
             ("second 10 dB weaker", ((0.6, 0.0), (31.2, -10.0)), 20),
             ("equal", ((0.4, 0.0), (31.4, 0.0)), 20),
             ("first 10 dB weaker", ((0.0, -10.0), (31.0, 0.0)), 12),
             ("one path", ((0.0, 0.0),), 0)]
    for nfft in (512, 1024):
        for cp_code in (0, 2):
            for name, paths, snr in cases:
                for nant in (1, 2, 4):
                    err = errors(nfft, cp_code, paths, snr, nant, args.trials, rng)
                    bad = int(np.sum(np.abs(err) > BOUND))
                    print(f"  N = {nfft} CP code {cp_code} {name:20s} {snr:2d} dB {nant} ant: "
                          f"{err.min():+d} to {err.max():+d}, {bad} of {len(err)} outside the bound")
                    # At 0 dB the coarse start itself misses now and then, a limit of detection
                    if snr > 0 and bad:
                        failed += 1

    print("Rayleigh paths at 0 and 31 samples (0 and -3 dB), 28 dB, two antennas")
    for nfft in (512, 1024):
        err = errors(nfft, 1, ((0, 0.0), (31, -3.0)), 28, 2, args.trials, rng, rayleigh=True)
        print(f"  N = {nfft}: {err.min():+d} to {err.max():+d}, on the second path in "
              f"{int(np.sum(err >= 16))} of {len(err)}")
    print("First path 10 dB weaker at low SNR, one antenna, prefix 1/8, not held to the bound")
    for nfft in (512, 1024):
        for snr in (2, 4):
            err = errors(nfft, 1, ((0.3, -10.0), (31.7, 0.0)), snr, 1, args.trials, rng)
            print(f"  N = {nfft} {snr} dB: {err.min():+d} to {err.max():+d}, on the second path in "
                  f"{int(np.sum(err >= 16))} of {len(err)}")
    print("STUDY FAILED" if failed else "STUDY PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
