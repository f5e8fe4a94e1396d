#!/usr/bin/env python3
"""Stimulus and brute-force max-log LLRs for the demapper testbench."""

import argparse
import math
import pathlib

import numpy as np

X_FRAC = 12
INV_A = {2: 5793, 4: 12953, 6: 26545, 8: 53405}
NORM = {2: 2, 4: 10, 6: 42, 8: 170}


def constellation(qm):
    """Points in units of A with their bits, TS 38.211 section 5.1."""
    m = qm // 2
    pts, labels = [], []
    for code in range(1 << qm):
        b = [(code >> i) & 1 for i in range(qm)]
        dims = []
        for d in range(2):
            bd = [b[2 * j + d] for j in range(m)]
            mag = 1
            for j in range(m - 1, 0, -1):
                mag = (1 << (m - j)) - (1 - 2 * bd[j]) * mag
            dims.append((1 - 2 * bd[0]) * mag)
        pts.append(dims[0] + 1j * dims[1])
        labels.append(b)
    return np.array(pts), np.array(labels)


def check_mapping():
    # Compare the nested form with the explicit formulas of TS 38.211 section 5.1
    pts, labels = constellation(8)
    b = 1 - 2 * labels
    i = b[:, 0] * (8 - b[:, 2] * (4 - b[:, 4] * (2 - b[:, 6])))
    q = b[:, 1] * (8 - b[:, 3] * (4 - b[:, 5] * (2 - b[:, 7])))
    assert np.array_equal(pts, i + 1j * q)
    pts, labels = constellation(4)
    b = 1 - 2 * labels
    assert np.array_equal(pts, b[:, 0] * (2 - b[:, 2]) + 1j * b[:, 1] * (2 - b[:, 3]))


def csi_value(code):
    return (code & 0xFFF) << (code >> 12)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--out", default=".")
    opts = parser.parse_args()
    check_mapping()
    rng = np.random.default_rng(opts.seed + 100 * opts.llr_w)
    llr_max = (1 << (opts.llr_w - 1)) - 1
    k_scale = 2.0 ** (opts.llr_w - 5)
    stim, exp = [], []
    bursts = []
    for qm in (2, 4, 6, 8, 8, 2, 4, 6):
        bursts.append(qm)
    stim.append(f"NB {len(bursts)}")
    for index, qm in enumerate(bursts):
        seq = (31 * index + opts.seed) & 0xFF
        noise = int(min(65535, max(0, round(2 ** rng.uniform(0, 16)))))
        if index == 2:
            noise = 0
        beats = int(rng.integers(60, 120))
        if index == 3:
            beats = 0
        kill = int(rng.integers(10, 40)) if index == 5 else -1
        nfft = int(rng.integers(0, 2))
        halvings = int(rng.integers(0, 7))
        ant = int(rng.integers(1, 16))
        stim.append(f"B {seq} {qm // 2 - 1} {noise} {beats} {kill} {nfft} {(1 << halvings) - 1} {ant}")
        # Noise per antenna and bin, in the unit of the equalizer's noise report
        bin_noise = max(noise, 1) * 2.0 ** (9 + nfft - 2 * halvings) / bin(ant).count("1")
        exp.append(f"B {seq} {beats} {kill}")
        pts, labels = constellation(qm)
        amp = 1 / math.sqrt(NORM[qm])
        for beat in range(beats):
            count = 1 if rng.random() < 0.3 else 2
            last = 1 if (beat % 17 == 16 or beat == beats - 1) else 0
            words = [beat // 17, last, count]
            llrs = []
            for lane in range(2):
                if lane >= count:
                    words += [0, 0, 0]
                    llrs += [0] * 8
                    continue
                kind = rng.random()
                if kind < 0.6:
                    x = rng.choice(pts) * amp + (rng.standard_normal() + 1j * rng.standard_normal()) * 0.05
                elif kind < 0.9:
                    x = rng.uniform(-8, 8) + 1j * rng.uniform(-8, 8)
                else:
                    x = rng.choice([-1, 1]) * 8 + 1j * rng.choice([-1, 1]) * 8
                xi = int(np.clip(round(x.real * 4096), -32767, 32767))
                xq = int(np.clip(round(x.imag * 4096), -32767, 32767))
                if rng.random() < 0.05:
                    csi = 0
                else:
                    exp_bits = int(rng.integers(0, 15))
                    mant = int(rng.integers(2048, 4096)) if exp_bits else int(rng.integers(0, 4096))
                    csi = (exp_bits << 12) | mant
                words += [xi, xq, csi]
                # x' as the documented rounding gives it, in units of A
                xp = [((v * INV_A[qm] + (1 << (X_FRAC - 1))) >> X_FRAC) / 2 ** X_FRAC
                      for v in (xi, xq)]
                xc = xp[0] + 1j * xp[1]
                dist = np.abs(xc - pts) ** 2
                weight = k_scale * csi_value(csi) / bin_noise / NORM[qm]
                values = []
                for i in range(8):
                    if i >= qm:
                        values.append(0)
                        continue
                    d0 = dist[labels[:, i] == 0].min()
                    d1 = dist[labels[:, i] == 1].min()
                    value = math.floor(weight * (d1 - d0) + 0.5)
                    values.append(int(min(max(value, -llr_max), llr_max)))
                llrs += values
            stim.append(" ".join(str(w) for w in words))
            exp.append(" ".join(str(v) for v in [beat // 17, last, count] + llrs))
    out = pathlib.Path(opts.out)
    (out / "demap_stim.txt").write_text("\n".join(stim) + "\n")
    (out / "demap_exp.txt").write_text("\n".join(exp) + "\n")


if __name__ == "__main__":
    main()
