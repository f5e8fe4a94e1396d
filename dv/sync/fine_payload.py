#!/usr/bin/env python3
"""Payload of 0 dB bursts decoded at the fine timing rule's start against the true start."""

import argparse
import json
import os
import sys

import numpy as np

import fine_study as study

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from ssn_model import channel, ldpc, regs, rx, tx, wiener  # noqa: E402

# QPSK at rate 480/2400, one codeword at 512 points and two at 1024
DESC = {512: "win=256 nfft=512 cp=1/8 nsym=4 qam=4 z=48 kb=10 ncw=1 e=2400 iters=10 coef=0",
        1024: "win=256 nfft=1024 cp=1/8 nsym=4 qam=4 z=48 kb=10 ncw=2 e=2400 iters=10 coef=0"}
CASES = ((1, 512), (1, 1024), (2, 512), (2, 1024))
# DETECT of the SNR scenarios: THRESHOLD 0x2000, MIN_POWER 0x10
THRESHOLD = 0x2000 / 65536
MIN_POWER = 0x10 * 65536
LEAD = 1000
TAIL = 300
RMS = 2048
# starts ahead of the true one at which every burst is also decoded
SWEEP = (0, 8, 16, 24, 32, 40, 48, 52, 56, 60, 64, 72, 80, 96)


def coarse(ports, d, window):
    """Run of the detection rule from the window's first sample: c0, strong plateau, CFO and
    the noise per sample summed over the antennas."""
    n, cp = d.nfft, d.cp_len
    p, r = rx.autocorrelation(ports, n)
    energy = np.convolve((np.abs(ports) ** 2).sum(axis=0), np.ones(n), mode="valid")
    last = window + d.win - 1 + cp
    power = np.abs(p) ** 2
    ok = (power >= THRESHOLD * r ** 2) & (r >= MIN_POWER)
    hits = np.flatnonzero(ok[window:last + 1])
    if hits.size == 0:
        return None
    opened = window + int(hits[0])
    peak, peak_at, end, kept = power[opened], opened, opened, opened
    pos = opened
    while pos + 1 - end <= 32 and pos + 1 - opened < n + cp and pos + 1 < power.size:
        pos += 1
        if power[pos] > peak:
            peak, peak_at = power[pos], pos
        if power[pos] >= 0.75 * peak:
            end = pos
        if energy[pos] ** 2 - 4 * power[pos] < energy[kept] ** 2 - 4 * power[kept]:
            kept = pos
    strong = power[peak_at] >= r[peak_at] ** 2 / 2
    noise = max(float(energy[kept] - 2 * np.abs(p[kept])), 0.0) / n
    return end - n // 16, bool(strong), float(-np.angle(p[kept]) / (np.pi * n)), noise


def taps(d):
    back = min(rx.BACKOFF, d.cp_len)
    delays, power = wiener.delay_window(d.cp_len, back)
    t_taps, f_taps = wiener.coefficients(delays, power, 0.0, 0.0, d.nfft, d.cp_len, 0, back)
    return wiener.from_words(wiener.to_words(t_taps, f_taps))


def decoded(ports, d, b, start, cfo, t_taps, f_taps, layers):
    """Codewords whose payload the fixed-point decoder returns exactly."""
    y = rx.fft_symbols(ports, d, start, cfo)
    res = rx.estimate(y, d, t_taps, f_taps)
    eq, wt = rx.data_carriers(res, d)
    llr = rx.demap(eq, wt, d.qm)
    good = 0
    for c in range(d.ncw):
        hard, _, _ = rx.decode_codeword(rx.codeword_llrs(llr, d, c), d, layers)
        good += bool(np.array_equal(hard[:d.kb * d.z], b.info[c]))
    return good


def run_case(antennas, nfft, bursts, snr_db, rng, sweep):
    d = regs.parse_descriptor(DESC[nfft])
    d.ant = (1 << antennas) - 1
    assert regs.desc_legal(d), "illegal descriptor"
    t_taps, f_taps = taps(d)
    layers = ldpc.layers_run(d.z, d.kb, d.e)
    gain = tx.gain_for_rms(RMS, nfft)
    rows = []
    lost_at = np.zeros(len(SWEEP), dtype=int)
    for _ in range(bursts):
        b = tx.burst(d, seed=int(rng.integers(1 << 30)))
        offset = int(rng.integers(0, d.win))
        true_start = LEAD + offset
        x = np.concatenate([np.zeros(true_start, dtype=complex), b.samples, np.zeros(TAIL, dtype=complex)])
        y, _ = channel.apply(x, channel.Channel(snr_db=snr_db, seed=int(rng.integers(1 << 30))), antennas, nfft)
        i_part, q_part = tx.quantize(y, gain)
        ports = i_part + 1j * q_part.astype(float)

        found = coarse(ports, d, LEAD)
        if found is None:
            rows.append((None, 0, decoded(ports, d, b, true_start, 0.0, t_taps, f_taps, layers)))
            continue
        anchor, strong, cfo, noise = found
        chosen = study.fine(list(ports), nfft, anchor, strong, noise) - d.cp_len
        error = chosen - true_start
        at_rule = decoded(ports, d, b, chosen, cfo, t_taps, f_taps, layers) if LEAD <= chosen < LEAD + d.win else 0
        at_true = decoded(ports, d, b, true_start, cfo, t_taps, f_taps, layers)
        rows.append((error, at_rule, at_true))
        if sweep:
            for k, early in enumerate(SWEEP):
                lost_at[k] += d.ncw - decoded(ports, d, b, true_start - early, cfo, t_taps, f_taps, layers)
    return d, rows, lost_at


def run_stream(folder, seed):
    """Each burst of a scenario that gen_burst.py wrote, at the rule's start and the true one."""
    with open(os.path.join(folder, "summary.json")) as f:
        summary = json.load(f)
    words = [np.loadtxt(os.path.join(folder, f"ant{a}.hex"), dtype=str, ndmin=1)
             for a in range(summary["antennas"])]
    value = np.array([[int(w, 16) for w in ant] for ant in words], dtype=np.int64)
    i_part = ((value & 0xFFFF) ^ 0x8000) - 0x8000
    q_part = (((value >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    ports = i_part + 1j * q_part
    coef = {}
    for index, entry in enumerate(summary["bursts"]):
        d = regs.Descriptor(**entry["descriptor"])
        if d.coef not in coef:
            coef[d.coef] = wiener.from_words(np.loadtxt(os.path.join(folder, f"coef_{d.coef}.hex"),
                                                        dtype=str, converters=lambda w: int(w, 16)).astype(np.int64))
        t_taps, f_taps = coef[d.coef]
        ants = [a for a in range(summary["antennas"]) if d.ant >> a & 1]
        b = tx.burst(d, seed=seed * 1000 + index)
        layers = ldpc.layers_run(d.z, d.kb, d.e)
        true_start = entry["preamble_start"]
        found = coarse(ports[ants], d, entry["window_start"])
        if found is None:
            print(f"burst {index}: missed")
            continue
        anchor, strong, cfo, noise = found
        chosen = study.fine(list(ports[ants]), d.nfft, anchor, strong, noise) - d.cp_len
        at_rule = decoded(ports[ants], d, b, chosen, cfo, t_taps, f_taps, layers)
        at_true = decoded(ports[ants], d, b, true_start, cfo, t_taps, f_taps, layers)
        print(f"burst {index}: start {chosen - true_start:+d}, {at_rule} of {d.ncw} decoded at the rule's "
              f"start, {at_true} at the true start")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--snr", type=float, default=0.0)
    parser.add_argument("--floor", type=float, default=study.FLOOR,
                        help="multiple of the noise floor that a candidate other than the largest must "
                             "reach, 0 for the rule without it")
    parser.add_argument("--sweep", action="store_true", help="also decode every burst at fixed early starts")
    parser.add_argument("--stream", metavar="FOLDER",
                        help="take the bursts of a scenario that gen_burst.py wrote into FOLDER")
    args = parser.parse_args()
    study.FLOOR = args.floor
    if args.stream:
        return run_stream(args.stream, args.seed)

    for number, (antennas, nfft) in enumerate(CASES):
        rng = np.random.default_rng([args.seed, number])
        d, rows, lost_at = run_case(antennas, nfft, args.bursts, args.snr, rng, args.sweep)
        room = d.cp_len - min(rx.BACKOFF, d.cp_len)
        missed = [r for r in rows if r[0] is None]
        timed = [r for r in rows if r[0] is not None]
        early = [r for r in timed if r[0] < -2]
        late = [r for r in timed if r[0] > 2]
        lost_rule = sum(d.ncw - r[1] for r in timed)
        lost_true = sum(d.ncw - r[2] for r in timed)
        lost_early = sum(d.ncw - r[1] for r in early)
        lost_early_true = sum(d.ncw - r[2] for r in early)
        print(f"{antennas} antenna{'s' if antennas > 1 else ''}, N = {nfft}, {args.snr:g} dB, "
              f"{len(rows)} bursts of {d.ncw} codeword{'s' if d.ncw > 1 else ''}:")
        print(f"  missed by detection {len(missed)}, {len(early)} placed more than 2 samples early, "
              f"{len(late)} more than 2 late, {sum(r[0] < -room for r in early)} more than CP - BACKOFF = "
              f"{room} early")
        if early:
            print("  early by " + ", ".join(str(-r[0]) for r in sorted(early)))
        print(f"  codewords lost at the rule's start {lost_rule}, at the true start {lost_true}; "
              f"on the early bursts {lost_early} and {lost_early_true}")
        for error, at_rule, at_true in sorted(early):
            if at_rule != at_true:
                print(f"  early by {-error}: {at_rule} of {d.ncw} decoded at the rule's start, "
                      f"{at_true} at the true start")
        if args.sweep:
            print("  codewords lost with the start early by " + ", ".join(
                f"{early}: {lost}" for early, lost in zip(SWEEP, lost_at.tolist())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
