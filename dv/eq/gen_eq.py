#!/usr/bin/env python3
"""Stimulus and expected values for the equalizer testbench."""

import argparse
import math
import pathlib

import numpy as np

IQ_MAX = 32767
X_FRAC = 12
NOISE_UNIT = 256
CSI_BASE = 8
CSI_MANT = 12
DEN_W = 34


def pilot_sequence(count):
    c = [1, 0, 1, 0, 0, 1, 0, 1, 0]
    while len(c) < count:
        n = len(c) - 9
        c.append(c[n + 4] ^ c[n])
    return np.array(c[:count])


def qam_points(qm, bits):
    """TS 38.211 section 5.1 mapping, bits shaped (count, qm)."""
    b = 1 - 2 * bits.astype(float)
    if qm == 2:
        return (b[:, 0] + 1j * b[:, 1]) / math.sqrt(2)
    if qm == 4:
        i = b[:, 0] * (2 - b[:, 2])
        q = b[:, 1] * (2 - b[:, 3])
        return (i + 1j * q) / math.sqrt(10)
    if qm == 6:
        i = b[:, 0] * (4 - b[:, 2] * (2 - b[:, 4]))
        q = b[:, 1] * (4 - b[:, 3] * (2 - b[:, 5]))
        return (i + 1j * q) / math.sqrt(42)
    i = b[:, 0] * (8 - b[:, 2] * (4 - b[:, 4] * (2 - b[:, 6])))
    q = b[:, 1] * (8 - b[:, 3] * (4 - b[:, 5] * (2 - b[:, 7])))
    return (i + 1j * q) / math.sqrt(170)


def bins(nu):
    k = np.arange(nu)
    return np.where(k < nu // 2, k - nu // 2, k - nu // 2 + 1)


def quantize(values):
    re = np.clip(np.round(values.real), -IQ_MAX, IQ_MAX).astype(np.int64)
    im = np.clip(np.round(values.imag), -IQ_MAX, IQ_MAX).astype(np.int64)
    return re, im


def csi_code(den):
    if den == 0:
        return 0
    lzc = DEN_W - den.bit_length()
    if lzc >= DEN_W - CSI_MANT - CSI_BASE:
        return (den >> CSI_BASE) & 0xFFF
    exp = DEN_W - CSI_MANT - CSI_BASE - lzc
    return (exp << CSI_MANT) | ((den << lzc) >> (DEN_W - CSI_MANT))


def make_burst(rng, nant, spec, pilots):
    nu = 840 if spec["nfft"] else 420
    nsym = spec["nsym"]
    mask = spec["ant"]
    active = [a for a in range(nant) if (mask >> a) & 1]
    npts = 1024 if spec["nfft"] else 512
    kbin = bins(nu)
    amp = spec["amp"]
    h = np.zeros((nsym, nu, nant), complex)
    for a in range(nant):
        g = (rng.standard_normal(2) + 1j * rng.standard_normal(2)) / math.sqrt(2)
        delay = rng.integers(1, 24)
        path = g[0] + g[1] * np.exp(-2j * np.pi * kbin * delay / npts)
        path /= math.sqrt(0.5 * (abs(g[0]) ** 2 + abs(g[1]) ** 2) + 0.5)
        h[:, :, a] = amp * path[None, :]
    if spec["weak"] and nant > 1:
        band = slice(nu // 3, 2 * nu // 3)
        h[:, band, 1] *= 10 ** (-30 / 20)
    qm = spec["qm"]
    bits = rng.integers(0, 2, (nsym * nu, qm))
    x = qam_points(qm, bits).reshape(nsym, nu)
    is_pilot = np.zeros((nsym, nu), bool)
    for n in range(nsym):
        k = np.arange(nu)
        sel = (k % 12) == 3 * (n % 4)
        is_pilot[n, sel] = True
        x[n, sel] = 1 - 2 * pilots[:nu][sel]
    sigma2 = spec["sigma2"]
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((nsym, nu, nant))
                                   + 1j * rng.standard_normal((nsym, nu, nant)))
    cpe = rng.integers(-32768, 32768, nsym)
    slope = rng.integers(-2000, 2001, nsym)
    theta = (cpe[:, None] * 2.0 ** -16 + slope[:, None] * kbin[None, :] * 2.0 ** -22)
    rot = np.exp(2j * np.pi * theta)
    y = (h * x[:, :, None] + noise) * rot[:, :, None]
    if spec.get("dead"):
        # No channel at all: the bins hold noise only, or nothing
        h[:] = 0
        y = noise * rot[:, :, None] if sigma2 > 0 else np.zeros_like(y)
    hi, hq = quantize(h)
    yi, yq = quantize(y)
    if spec.get("tiny"):
        # A few data carriers of symbol 1 in a fade so deep that x saturates
        n = 1
        data = [k for k in range(nu) if not is_pilot[n, k]]
        for k in rng.choice(data, 6, replace=False):
            for a in active:
                hi[n, k, a] = rng.integers(-2, 3)
                hq[n, k, a] = rng.integers(1, 3)
    if spec.get("outliers"):
        # Residuals near 64000 on a pilot of symbol 1 (real part, odd carrier) and of
        # symbol 2 (imaginary part, even carrier), so that both lanes saturate
        a = active[0]
        for n, part in ((1, 1.0), (2, 1j)):
            k = int(np.flatnonzero(is_pilot[n])[2])
            sign = x[n, k].real
            hi[n, k, a] = -round(sign * part.real * 32000)
            hq[n, k, a] = -round(sign * part.imag * 32000)
            y_big = 32000 * part * rot[n, k]
            yi[n, k, a] = round(y_big.real)
            yq[n, k, a] = round(y_big.imag)
    for a in range(nant):
        if a not in active:
            yi[:, :, a] = rng.integers(-IQ_MAX, IQ_MAX, (nsym, nu))
            yq[:, :, a] = rng.integers(-IQ_MAX, IQ_MAX, (nsym, nu))
            hi[:, :, a] = rng.integers(-IQ_MAX, IQ_MAX, (nsym, nu))
            hq[:, :, a] = rng.integers(-IQ_MAX, IQ_MAX, (nsym, nu))
    return dict(nu=nu, nsym=nsym, active=active, x=x, is_pilot=is_pilot, cpe=cpe,
                slope=slope, theta=theta, hi=hi, hq=hq, yi=yi, yq=yq, sigma2=sigma2,
                h=h, y=y)


def noise_cases(nant, rng):
    """Empty-bin sums at the largest quotients and where the rounding flips, as
    (nfft, mask, k, halves, delta): Q = k*C + halves*C/2 + delta, or the largest
    34-bit sum where k is None. C is even at every mask."""
    masks = sorted({(1 << a) - 1 for a in range(1, nant + 1)} | {1 << (nant - 1)})
    k = int(rng.integers(30000, 65534))
    cases = [(None, 0, 0),
             (65535, 0, 0), (65535, 1, -1), (65535, 1, 0), (65536, 0, -1),
             (65534, 1, -1), (65534, 1, 0),
             (k, 1, -1), (k, 1, 0), (k, 1, 1)]
    return [(i % 2, masks[i // 2 % len(masks)], *case) for i, case in enumerate(cases)]


def noise_report(pre_noise, terms):
    """round(Q/C) with halves rounded up, saturated to the 16-bit field."""
    return min(65535, (2 * pre_noise + terms) // (2 * terms))


def float_model(burst):
    act = burst["active"]
    hq_ = burst["hi"][:, :, act] + 1j * burst["hq"][:, :, act]
    yq_ = burst["yi"][:, :, act] + 1j * burst["yq"][:, :, act]
    derot = np.exp(-2j * np.pi * burst["theta"])[:, :, None]
    yr = yq_ * derot
    num = np.sum(np.conj(hq_) * yr, axis=2)
    den_int = np.sum(burst["hi"][:, :, act] ** 2 + burst["hq"][:, :, act] ** 2, axis=2)
    with np.errstate(divide="ignore", invalid="ignore"):
        xf = np.where(den_int > 0, num / np.maximum(den_int, 1), 0)
    pil = burst["is_pilot"]
    y_int = burst["yi"][:, :, act].astype(np.int64), burst["yq"][:, :, act].astype(np.int64)
    p_sum = int(np.sum((y_int[0] ** 2 + y_int[1] ** 2)[pil]))
    s_true = float(np.mean(np.abs(burst["h"][:, :, act][pil]) ** 2)) if pil.any() else 0.0
    count = pil.sum() * len(act)
    # Unquantized reference: the same combiner on the channel before the FFT output rounding
    h_true = burst["h"][:, :, act]
    y_true = burst["y"][:, :, act] * derot
    with np.errstate(divide="ignore", invalid="ignore"):
        x_true = np.sum(np.conj(h_true) * y_true, axis=2) / np.sum(np.abs(h_true) ** 2, axis=2)
    return xf, den_int, p_sum, s_true, count, x_true


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--nant", type=int, default=2)
    parser.add_argument("--out", default=".")
    parser.add_argument("--long-nsym", type=int, default=0,
                        help="append a 1024-point burst of this many symbols on every antenna")
    opts = parser.parse_args()
    if not 0 <= opts.long_nsym <= 255:
        parser.error("--long-nsym must fit the 8-bit nsym field")
    rng = np.random.default_rng(opts.seed + 1000 * opts.nant)
    nant = opts.nant
    full = (1 << nant) - 1
    pilots = pilot_sequence(840)
    amp = 6000.0
    snr30 = amp ** 2 / 1000.0

    # Burst list: EVM at 30 dB, weak antenna, 512 points, kill, reset, noise report,
    # large pilot bins, an empty preamble
    specs = [
        dict(nfft=1, nsym=4, ant=full, qm=8, sigma2=snr30, weak=False, kill=-1, reset=-1, evm=1),
        dict(nfft=1, nsym=4, ant=full, qm=6, sigma2=snr30, weak=True, kill=-1, reset=-1, evm=0),
        dict(nfft=0, nsym=5, ant=1 if nant > 1 else full, qm=4, sigma2=amp ** 2 / 100, weak=False,
             kill=-1, reset=-1, evm=0),
        dict(nfft=0, nsym=0, ant=full, qm=2, sigma2=snr30, weak=False, kill=-1, reset=-1, evm=0),
        dict(nfft=1, nsym=0, ant=full, qm=2, sigma2=snr30, weak=False, kill=-1, reset=-1, evm=0),
        dict(nfft=0, nsym=4, ant=full, qm=2, sigma2=snr30, weak=False, kill=1, reset=-1, evm=0),
        dict(nfft=1, nsym=4, ant=full, qm=4, sigma2=snr30, weak=False, kill=-1, reset=2, evm=0),
        dict(nfft=0, nsym=4, ant=(2 if nant > 1 else 1), qm=8, sigma2=amp ** 2 / 10, weak=False,
             kill=-1, reset=-1, evm=0, tiny=True),
        dict(nfft=0, nsym=4, ant=full, qm=4, sigma2=2.0 ** 27, weak=False, kill=-1, reset=-1, evm=0,
             pre_scale=0.25),
        dict(nfft=0, nsym=4, ant=full, qm=4, sigma2=amp ** 2 / 100, weak=False, kill=-1, reset=-1,
             evm=0, dead=True, pre_scale=2.0),
        dict(nfft=0, nsym=4, ant=full, qm=4, sigma2=0.0, weak=False, kill=-1, reset=-1, evm=0,
             dead=True),
        dict(nfft=1, nsym=4, ant=full, qm=8, sigma2=snr30, weak=False, kill=-1, reset=-1, evm=1),
        dict(nfft=1, nsym=4, ant=full, qm=4, sigma2=snr30, weak=False, kill=-1, reset=-1, evm=0,
             outliers=True),
        dict(nfft=0, nsym=4, ant=full, qm=2, sigma2=snr30, weak=False, kill=-1, reset=-1, evm=0,
             pre_scale=0.0),
    ]
    # Appended last, so the bursts above keep their random draws
    if opts.long_nsym:
        specs.append(dict(nfft=1, nsym=opts.long_nsym, ant=full, qm=6, sigma2=snr30, weak=False,
                          kill=-1, reset=-1, evm=0))
    # Then the noise report's largest quotients and rounding boundaries, each burst
    # with its empty-bin sum set directly. Their own generator leaves the draws above alone.
    for nfft, mask, k, halves, delta in noise_cases(nant, np.random.default_rng([opts.seed, nant])):
        specs.append(dict(nfft=nfft, nsym=4, ant=mask, qm=2, sigma2=snr30, weak=False, kill=-1,
                          reset=-1, evm=0, noise_sum=(k, halves, delta)))
    out = pathlib.Path(opts.out)
    stim = [f"NB {len(specs)}"]
    exp = []
    evm_float = [0.0, 0.0]
    evm_true = [0.0, 0.0]
    for index, spec in enumerate(specs):
        spec["amp"] = amp * (0.25 + rng.random())
        if "noise_sum" in spec:
            spec["amp"] = 8000.0
        if spec["sigma2"] == snr30:
            spec["sigma2"] = spec["amp"] ** 2 / 1000.0
        # The preamble's empty bins of every active antenna (the odd bins beyond bin 3)
        terms = ((420 if spec["nfft"] else 210) - 4) * bin(spec["ant"] & full).count("1")
        if "noise_sum" in spec:
            k, halves, delta = spec["noise_sum"]
            noise_sum = (1 << 34) - 1 if k is None else k * terms + halves * terms // 2 + delta
        while True:
            burst = make_burst(rng, nant, spec, pilots)
            xf, den, p_sum, s_true, count, x_true = float_model(burst)
            if "noise_sum" not in spec:
                break
            # A level this close to 0 dB would leave the SNR undecided, so the burst is
            # drawn again 6 dB weaker
            level = 160 * math.log10(p_sum * terms / (NOISE_UNIT * noise_sum * count))
            if not -4 <= level <= 12:
                break
            spec["amp"] /= 2
            spec["sigma2"] /= 4
        seq = (17 * index + opts.seed) & 0xFF
        # The empty bins squared and summed as the FFT does
        pre_sigma2 = spec["sigma2"] * spec.get("pre_scale", 1.0)
        pre_i, pre_q = quantize(np.sqrt(pre_sigma2 / 2) * (rng.standard_normal(terms)
                                                           + 1j * rng.standard_normal(terms)))
        pre_noise = int(np.sum((pre_i.astype(np.int64) ** 2 + pre_q.astype(np.int64) ** 2 + 128) >> 8))
        if "noise_sum" in spec:
            pre_noise = noise_sum
        stim.append(f"B {seq} {spec['nfft']} {spec['nsym']} {spec['ant']} {spec['kill']} "
                    f"{spec['reset']} {spec['evm']} {pre_noise}")
        for n in range(burst["nsym"]):
            stim.append(f"S {burst['cpe'][n]} {burst['slope'][n]}")
            for k in range(burst["nu"]):
                words = []
                for a in range(nant):
                    words += [burst["hi"][n, k, a], burst["hq"][n, k, a],
                              burst["yi"][n, k, a], burst["yq"][n, k, a]]
                stim.append(" ".join(str(int(w)) for w in words))
        exp.append(f"B {seq} {spec['evm']}")
        nact = len(burst["active"])
        limit = IQ_MAX / 2 ** X_FRAC
        for n in range(burst["nsym"]):
            data = [k for k in range(burst["nu"]) if not burst["is_pilot"][n, k]]
            for k in data:
                pair_count = sum(1 for j in (k & ~1, k | 1) if not burst["is_pilot"][n, j])
                value = xf[n, k]
                d = int(den[n, k])
                if d > 0:
                    tol = 4 * 2.0 ** -X_FRAC + 2e-3 * abs(value) + 1.5 * math.sqrt(nact / d)
                else:
                    tol = 0.0
                if abs(value.real) > 1.5 * limit and abs(value.imag) > 1.5 * limit:
                    tol = 1e-6
                xr = min(max(value.real, -limit), limit)
                xi = min(max(value.imag, -limit), limit)
                tx = burst["x"][n, k]
                last = 1 if k == data[-1] else 0
                exp.append(f"D {n} {k} {last} {pair_count} {xr:.9f} {xi:.9f} {csi_code(d)} "
                           f"{tx.real:.9f} {tx.imag:.9f} {tol:.9f}")
                if spec["evm"]:
                    evm_float[0] += abs(value - tx) ** 2
                    evm_float[1] += abs(tx) ** 2
                    evm_true[0] += abs(x_true[n, k] - tx) ** 2
                    evm_true[1] += abs(tx) ** 2
        if count == 0:
            # A burst without data, as a missed or late burst passes the chain
            exp.append("T 0 0 0 0 0 0 0")
            continue
        # Exact figures from the same sums. The level L carries the logarithm tables' error
        # of about one unit, which the noise correction enlarges near 0 dB.
        noise = noise_report(pre_noise, terms)
        snr_tol = 0.0
        if pre_noise == 0:
            noise, snr = 0, 32767.0
        else:
            level = 160 * math.log10(p_sum * terms / (NOISE_UNIT * pre_noise * count)) if p_sum else -1e9
            if level < -2:
                snr = -32768.0
            else:
                assert level > 8, f"burst {index}: a level of {level:.1f} leaves the SNR undecided"
                ratio = 10 ** (level / 160)
                snr = 160 * math.log10(ratio - 1)
                snr_tol = 1.5 * ratio / (ratio - 1) + 1
        # Against the channel: noise variance and mean pilot channel power, within four
        # standard deviations of the estimate
        rho = s_true / spec["sigma2"] if spec["sigma2"] > 0 else 0.0
        if pre_noise == 0 or rho <= 0 or spec.get("pre_scale", 1.0) != 1.0 or noise >= 65535 \
                or spec.get("outliers") or "noise_sum" in spec:
            known_noise = known_snr = tol_db = -1.0
        else:
            known_noise = spec["sigma2"] / NOISE_UNIT
            known_snr = 160 * math.log10(rho)
            spread = math.sqrt((1 + 2 * rho) / (rho ** 2 * count) + (1 + 1 / rho) ** 2 / terms)
            tol_db = 4 * 10 / math.log(10) * spread + 0.1
        exp.append(f"T {noise} {pre_noise / terms:.6f} {snr:.6f} {snr_tol:.6f} {known_noise:.6f} {known_snr:.6f} {tol_db:.6f}")
    (out / "eq_stim.txt").write_text("\n".join(stim) + "\n")
    (out / "eq_exp.txt").write_text("\n".join(exp) + "\n")
    print(f"float EVM {10 * math.log10(evm_float[0] / evm_float[1]):.2f} dB, "
          f"unquantized {10 * math.log10(evm_true[0] / evm_true[1]):.2f} dB")


if __name__ == "__main__":
    main()
