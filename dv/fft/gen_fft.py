#!/usr/bin/env python3
"""Stimulus and expected bins for the FFT unit testbench.

Expected values are NumPy's FFT of each symbol's window, divided by two for
every bit of the burst's scale schedule and clipped to 16 bits. The
tolerance comes from the rounding analysis in the FFT design note.
"""

import argparse
import math
import pathlib

import numpy as np

SCENARIOS = ("basic", "port", "fault")
TW_DELTA = math.sqrt(2.0) * 2.0 ** -17
IQ_MAX = 32767
IQ_MIN = -32768


def used_bins(n):
    half = 420 if n == 1024 else 210
    return np.concatenate([np.arange(-half, 0), np.arange(1, half + 1)])


def cp_len(n, cp):
    return n >> (4 - cp)


def preamble_values(count):
    reg = [1] * 9
    seq = []
    while len(seq) < 2 * count:
        seq.append(reg[0])
        reg = reg[1:] + [reg[4] ^ reg[0]]
    seq = np.array(seq)
    return (1 - 2 * seq[0::2]) + 1j * (1 - 2 * seq[1::2])


def tolerance(n, scale, peak):
    """Per-component bound in output LSBs for one schedule."""
    m = int(math.log2(n))
    offset = 10 - m
    bits = [(scale >> j) & 1 for j in range(m)]
    total = sum(bits)
    done = 0
    var = 0.0
    bias = 0.0
    twiddles = 0
    for j in range(m):
        done += bits[j]
        after = total - done
        group = 2 ** (m - j - 1)
        if bits[j]:
            # floor((v + 1) / 2) errs by 0 or +1/2 per component
            var += group * (1.0 / 16.0) / 4.0 ** after
            bias += group * 0.25 * math.sqrt(2.0) / 2.0 ** after
        if (j + offset) % 2 == 1 and j < m - 1:
            # product rounded to the nearest LSB
            var += group * (1.0 / 12.0) / 4.0 ** after
            twiddles += 1
    return math.ceil(bias + 6.0 * math.sqrt(var) + twiddles * TW_DELTA * peak + 1.0)


def pick_schedule(rng, m, count):
    count = max(0, min(m, count))
    stages = rng.choice(m, size=count, replace=False)
    return int(sum(1 << int(s) for s in stages))


class Burst:
    pass


def make_burst(rng, nant, seq, opts):
    b = Burst()
    b.seq = seq
    b.nfft = opts.get("nfft", int(rng.integers(0, 2)))
    n = 1024 if b.nfft else 512
    b.n = n
    b.cp = opts.get("cp", int(rng.integers(0, 3)))
    b.cpl = cp_len(n, b.cp)
    masks = opts.get("masks", None)
    if masks is None:
        full = (1 << nant) - 1
        b.ant = int(rng.integers(1, full + 1))
    else:
        b.ant = int(masks[int(rng.integers(0, len(masks)))])
    b.nsym = opts.get("nsym", 4)
    b.backoff = int(opts.get("backoff", rng.integers(0, b.cpl + 9)))
    kind = opts.get("kind", ["noise", "tone", "ofdm"][int(rng.integers(0, 3))])
    b.pace = opts.get("pace", 0)
    b.catchup = opts.get("catchup", 0)
    b.kill = opts.get("kill", -1)
    b.skip = int(rng.integers(0, 2))
    m = int(math.log2(n))
    total = b.nsym + 1
    length = n + b.cpl
    x = np.zeros((nant, total, length), dtype=complex)
    for a in range(nant):
        for s in range(total):
            if kind == "noise":
                sigma = float(rng.uniform(500, 4000))
                u = rng.normal(0, sigma, n) + 1j * rng.normal(0, sigma, n)
            elif kind == "tone":
                amp = float(rng.uniform(4000, 30000))
                f = int(rng.integers(-n // 2, n // 2))
                t = np.arange(n)
                u = amp * np.exp(2j * np.pi * (f * t / n + rng.uniform()))
                if rng.uniform() < 0.5:
                    f2 = int(rng.integers(-n // 2, n // 2))
                    u = 0.6 * u + 0.3 * amp * np.exp(2j * np.pi * f2 * t / n)
            else:
                bins = used_bins(n)
                spec = np.zeros(n, dtype=complex)
                if s == 0:
                    even = bins[bins % 2 == 0]
                    spec[even % n] = preamble_values(len(even)) * math.sqrt(2.0)
                else:
                    spec[bins % n] = (rng.choice([-1, 1], len(bins)) + 1j * rng.choice([-1, 1], len(bins)))
                u = np.fft.ifft(spec) * n * float(rng.uniform(20, 90)) / math.sqrt(len(bins))
            sym = np.concatenate([u[n - b.cpl:], u])
            x[a, s] = sym
    x = np.clip(np.round(x.real), IQ_MIN, IQ_MAX) + 1j * np.clip(np.round(x.imag), IQ_MIN, IQ_MAX)
    for a in range(nant):
        if not (b.ant >> a) & 1:
            x[a] = 0
    b.x = x
    # Schedule from the data's power, like sync does from the preamble
    start = b.cpl - min(b.backoff, b.cpl)
    win = x[:, :, start:start + n]
    spectra = np.fft.fft(win, axis=2)
    peak = float(np.max(np.abs(spectra)))
    rms = float(np.sqrt(np.mean(np.abs(spectra) ** 2)))
    want = max(peak / 30000.0, rms / 3000.0 if kind != "tone" else 0.0, 1.0)
    count = int(math.ceil(math.log2(want)))
    count += opts.get("extra", 0)
    b.scale = pick_schedule(rng, m, count)
    div = 2.0 ** bin(b.scale).count("1")
    y = spectra / div
    bins = used_bins(n) % n
    b.exp = y[:, :, bins]
    b.tol = tolerance(n, b.scale, float(np.max(np.abs(y))))
    # Saturation: certain and possible counts over used carriers of active antennas
    sure = 0
    maybe = 0
    for a in range(nant):
        if not (b.ant >> a) & 1:
            continue
        over_sure = np.zeros(b.exp[a].shape, dtype=bool)
        over_maybe = np.zeros(b.exp[a].shape, dtype=bool)
        for comp in (b.exp[a].real, b.exp[a].imag):
            over_sure |= (comp - b.tol > IQ_MAX) | (comp + b.tol < IQ_MIN)
            over_maybe |= (comp + b.tol > IQ_MAX) | (comp - b.tol < IQ_MIN)
        sure += int(np.sum(over_sure))
        maybe += int(np.sum(over_maybe))
    b.sat_min = min(sure, 65535)
    b.sat_max = min(maybe, 65535)
    b.exp = np.clip(b.exp.real, IQ_MIN, IQ_MAX) + 1j * np.clip(b.exp.imag, IQ_MIN, IQ_MAX)
    # Preamble noise: power of the odd bins beyond bin 3 of the first frame in units of 256, each
    # term rounded, within the bin tolerance and one unit of rounding per term
    odd = (used_bins(n) % 2 != 0) & (np.abs(used_bins(n)) > 3)
    lo = hi = 0.0
    for a in range(nant):
        if not (b.ant >> a) & 1:
            continue
        v = b.exp[a, 0, odd]
        power = np.abs(v) ** 2
        slack = 2 * b.tol * (np.abs(v.real) + np.abs(v.imag)) + 2 * b.tol ** 2
        lo += np.sum(np.maximum(power - slack, 0.0) / 256 - 1)
        hi += np.sum((power + slack) / 256 + 1)
    b.noise_min = max(int(math.floor(lo)), 0)
    b.noise_max = int(math.ceil(hi))
    return b


def plan(test, rng, nant):
    """List of per-burst option dicts and testbench settings."""
    tb = {"pilot_bp": 20, "eq_hold": 3000, "budget": 0, "reset_burst": -1}
    bursts = []
    if test == "basic":
        for i in range(5):
            bursts.append({"nsym": int(rng.integers(4, 7))})
        bursts[0].update(kind="tone", nfft=1, masks=[(1 << nant) - 1])
        bursts[1].update(kind="noise", nfft=0)
    elif test == "port":
        tb.update(pilot_bp=0, eq_hold=0, budget=1)
        bursts.append({"nfft": 0, "nsym": 4, "pace": 1, "catchup": 200, "kind": "ofdm",
                       "masks": [(1 << nant) - 1]})
        bursts.append({"nfft": 1, "nsym": 4, "pace": 1, "catchup": 2000, "kind": "ofdm",
                       "masks": [(1 << nant) - 1], "cp": 0})
    elif test == "fault":
        tb.update(reset_burst=3)
        bursts.append({"nsym": 4, "extra": -3, "kind": "noise"})
        bursts.append({"nsym": 6, "kill": 2})
        bursts.append({"nsym": 5, "extra": -2, "kind": "tone"})
        bursts.append({"nsym": 6})
        bursts.append({"nsym": 4})
        bursts.append({"nsym": 4, "kill": 0})
        bursts.append({"nsym": 4})
    else:
        raise SystemExit(f"unknown test {test}")
    return tb, bursts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--nant", type=int, default=2)
    parser.add_argument("--out", default=".")
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed * 7919 + len(opts.test) * 31 + opts.nant)
    out = pathlib.Path(opts.out)
    test = opts.test
    if test == "by-seed":
        test = SCENARIOS[(opts.seed - 1) % len(SCENARIOS)]
    print(f"scenario {test}")
    tb, plans = plan(test, rng, opts.nant)
    bursts = [make_burst(rng, opts.nant, (17 * i + opts.seed) % 256, p) for i, p in enumerate(plans)]
    with open(out / "fft_cfg.txt", "w") as f:
        f.write(f"{opts.nant} {len(bursts)} {tb['pilot_bp']} {tb['eq_hold']} {tb['budget']} "
                f"{tb['reset_burst']}\n")
        for b in bursts:
            f.write(f"{b.seq} {b.nfft} {b.cp} {b.ant} {b.nsym} {b.scale} {b.backoff} {b.pace} "
                    f"{b.catchup} {b.kill} {b.skip} {b.tol} {b.sat_min} {b.sat_max} {b.noise_min} {b.noise_max}\n")
    with open(out / "fft_samples.txt", "w") as f:
        for b in bursts:
            flat = b.x.reshape(-1)
            f.write("\n".join(f"{int(v.real)} {int(v.imag)}" for v in flat))
            f.write("\n")
    with open(out / "fft_expect.txt", "w") as f:
        for b in bursts:
            flat = np.transpose(b.exp, (1, 0, 2)).reshape(-1)
            f.write("\n".join(f"{v.real:.3f} {v.imag:.3f}" for v in flat))
            f.write("\n")
    for b in bursts:
        print(f"burst seq={b.seq} n={b.n} cp={b.cpl} ant={b.ant:#x} nsym={b.nsym} scale={b.scale:#05x} "
              f"backoff={b.backoff} tol={b.tol} sat={b.sat_min}..{b.sat_max} kill={b.kill}")


if __name__ == "__main__":
    main()
