#!/usr/bin/env python3
"""Random bursts on random channels for the top-level testbench, in gen_burst.py's file formats."""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from ssn_model import channel, ldpc, regs, rx, tx, wiener  # noqa: E402

LEAD = 200
RMS = 2048
BACKOFF = 8
DETECT = 0x0010_8000
SLOT_LEN = 128
FIRST_SLOT = 1000

# Lowest SNR per QAM order at which we start; a burst that the model cannot
# decode is drawn again 4 dB higher
SNR_FLOOR = {4: 12.0, 16: 18.0, 64: 24.0, 256: 28.0}
SNR_TOP = 30.0
TRIES = 4
MARGIN = 2

# Kinds written into plan.txt
KINDS = ("awgn", "rayleigh", "cfo", "sfo")


def draw_e(rng, qm, z, kb, cap):
    """E in its legal range: short of Ncb, equal to it, wrapped once or more."""
    ncb = ldpc.ncb(z, kb)
    low = (kb + 2) * z
    top = min(18432, cap)
    step = lambda x: x - x % qm  # noqa: E731
    kind = rng.choice(["short", "equal", "once", "more"])
    if kind == "equal" and ncb % qm == 0 and ncb <= top:
        return ncb
    if kind == "once" and ncb + qm <= min(top, 2 * ncb - 1):
        return step(int(rng.integers(ncb + qm, min(top, 2 * ncb - 1) + 1)))
    if kind == "more" and 2 * ncb <= top:
        return step(int(rng.integers(2 * ncb, top + 1)))
    # most short streams keep the code rate at 2/3 or below, where the SNR floor holds
    if rng.random() < 0.75:
        low = max(low, -(-(kb * z * 3 // 2) // qm) * qm)
    high = min(ncb - 1, top)
    if high < low:
        return -(-low // qm) * qm
    value = int(rng.integers(low, high + 1))
    return -(-value // qm) * qm


def draw_descriptor(rng, fmt, nant, lanes, max_sym):
    """A legal descriptor of one (nfft, cp) format."""
    nfft, cp = fmt
    carriers = 770 if nfft == 1024 else 385
    qam = int(rng.choice([4, 16, 64, 256]))
    qm = regs.QM[qam]
    z = int(rng.choice([v for v in (48, 96, 192, 384) if v <= lanes]))
    kb = int(rng.choice(regs.KB_LEGAL))
    # keep the burst short: at most max_sym symbols of data
    room = max_sym * carriers * qm
    e = draw_e(rng, qm, z, kb, room)
    per_cw = e // qm
    group = max(1, lanes // z)
    most = max(1, (max_sym * carriers) // per_cw)
    ncw = int(rng.integers(1, min(most, group + 2) + 1))
    need = -(-ncw * per_cw // carriers)
    nsym = int(min(255, max(4, need) + rng.integers(0, 3)))
    mask = int(rng.integers(1, 1 << nant))
    # The block's LLRs are not the model's, so the model must converge two
    # iterations inside the cap, and it needs at least two
    iters = int(rng.integers(4, 17))
    win = int(rng.integers(SLOT_LEN, 600))
    d = regs.Descriptor(win=win, ant=mask, nfft=nfft, cp=cp, nsym=nsym, qam=qam, z=z, kb=kb,
                        ncw=ncw, e=e, iters=iters, coef=0)
    assert regs.desc_legal(d, nant, lanes), d
    return d


def draw_channel(rng, kind, d, snr):
    seed = int(rng.integers(1 << 30))
    if kind == "rayleigh":
        # second path inside the prefix, after the FFT window's back-off
        reach = max(2, min(31, d.cp_len - BACKOFF - 4))
        delay = int(rng.integers(1, reach + 1))
        return channel.Channel(delays=(0, delay), powers_db=(0.0, -3.0), rayleigh=True,
                               doppler_hz=float(rng.uniform(10, 300)), snr_db=snr, seed=seed)
    if kind == "cfo":
        sign = 1 if rng.integers(2) else -1
        return channel.Channel(cfo=sign * float(rng.uniform(0.05, 0.45)) / d.nfft, snr_db=snr, seed=seed)
    if kind == "sfo":
        # at most one sample of drift over the burst
        length = (d.nsym + 1) * (d.nfft + d.cp_len)
        bound = min(40.0, 1e6 / length)
        sign = 1 if rng.integers(2) else -1
        return channel.Channel(sfo_ppm=sign * float(rng.uniform(bound / 4, bound)), snr_db=snr, seed=seed)
    return channel.Channel(snr_db=snr, seed=seed)


def coefficient_set(channels, d):
    """One set for every burst that uses it: the union of their paths, the fastest
    Doppler and the lowest SNR."""
    power = {}
    for ch in channels:
        delays, p = ch.pdp()
        for delay, value in zip(delays.tolist(), p.tolist()):
            power[delay] = max(power.get(delay, 0.0), value)
    delays = sorted(power)
    doppler = max(ch.doppler_hz for ch in channels)
    snr = min(ch.snr_db for ch in channels)
    t_taps, f_taps = wiener.coefficients(delays, [power[x] for x in delays], doppler, snr, d.nfft,
                                         d.cp_len, 0, BACKOFF)
    return wiener.to_words(t_taps, f_taps), wiener.saturated(t_taps, f_taps)


def beats(payload, tuser_value):
    out = []
    for start in range(0, payload.size, 16):
        chunk = payload[start:start + 16]
        data = 0
        for lane, byte in enumerate(chunk.tolist()):
            data |= byte << (8 * lane)
        out.append((tuser_value, (1 << chunk.size) - 1, int(start + 16 >= payload.size), data))
    return out


def place(plan):
    """Slots and offsets of the bursts one after another, each its guard apart."""
    pos = plan[0]["pos"]
    for p in plan:
        d = p["desc"]
        d.slot = FIRST_SLOT + pos // SLOT_LEN
        p["off"] = pos % SLOT_LEN
        pos += (d.nsym + 1 + p["guard"]) * (d.nfft + d.cp_len)


def plan_bursts(rng, opts):
    """Descriptors, channel kinds, SNRs and aborts of one run."""
    formats = [(int(rng.choice([512, 1024])), int(rng.choice([16, 8, 4]))) for _ in range(2)]
    pos = int(rng.integers(0, SLOT_LEN))
    plan = []
    for n in range(opts.bursts):
        fmt = formats[int(rng.integers(0, 2))]
        d = draw_descriptor(rng, fmt, opts.nant, opts.lanes, opts.max_sym)
        d.coef = sorted(set(formats)).index(fmt)
        kind = KINDS[int(rng.integers(0, len(KINDS)))] if opts.channels == "all" else "awgn"
        snr = float(rng.uniform(SNR_FLOOR[d.qam], SNR_TOP))
        # aborts: in the queue before any sample, or in the chain inside a data symbol
        abort = None
        if rng.random() < opts.aborts:
            abort = ("queue" if rng.integers(2) else "chain", int(rng.integers(0, d.nsym - 1)),
                     int(rng.integers(0, d.nfft + d.cp_len)))
        plan.append({"desc": d, "kind": kind, "snr": snr, "abort": abort, "pos": pos,
                     "guard": int(rng.integers(1, 4))})
    return plan


def synthesize(rng, plan, opts, seed):
    """Streams, per-burst channel data and the model's verdict for every burst."""
    nant = opts.nant
    first_slot = min(p["desc"].slot for p in plan)
    spans = []
    for p in plan:
        d = p["desc"]
        window = LEAD + (d.slot - first_slot) * SLOT_LEN
        spans.append((window, window + p["off"]))
    length = max(w + p["desc"].win + (p["desc"].nsym + 1) * (p["desc"].nfft + p["desc"].cp_len)
                 for p, (w, _) in zip(plan, spans))
    length += 2 * (1024 + 128)

    clean = np.zeros((nant, length), dtype=complex)
    sigma2 = np.full(length, 10 ** (-plan[0]["ch"].snr_db / 10))
    sent = []
    for index, (p, (window, start)) in enumerate(zip(plan, spans)):
        d, ch = p["desc"], p["ch"]
        b = tx.burst(d, seed=seed * 1000 + index)
        # the channel runs from the burst's first sample, so a sampling offset
        # does not move its preamble
        _, info = channel.apply(b.samples, ch, nant, d.nfft)
        end = min(length, start + b.samples.size)
        clean[:, start:end] += info["clean"][:, :end - start]
        sigma2[start:] = 10 ** (-ch.snr_db / 10)
        sent.append((b, info))

    noise = rng.normal(size=(2, nant, length))
    streams = clean + (noise[0] + 1j * noise[1]) * np.sqrt(sigma2 / 2)[None, :]
    nfft = plan[0]["desc"].nfft
    gain = tx.gain_for_rms(RMS, nfft)
    i_part, q_part = tx.quantize(streams, gain)
    received = i_part + 1j * q_part.astype(float)
    return spans, sent, length, (i_part, q_part), received, first_slot


def model_check(plan, spans, sent, received, sets, llr_w):
    """The model's own receiver on every burst: found at its start, every codeword
    decoded and converged. Returns the bursts that failed and the model's figures."""
    bad, figures = [], []
    for n, (p, (window, start), (b, _)) in enumerate(zip(plan, spans, sent)):
        d = p["desc"]
        ants = [a for a in range(received.shape[0]) if d.ant >> a & 1]
        t_taps, f_taps = wiener.from_words(sets[d.coef]["words"])
        out = rx.receive(received[ants], d, t_taps, f_taps, 0, window_start=window,
                         backoff=BACKOFF, llr_w=llr_w, threshold=DETECT & 0xFFFF,
                         min_power=DETECT >> 16)
        if not out["detected"] or out["start"] != start:
            bad.append(n)
            figures.append({"start": out.get("start")})
            continue
        ok = [bool(np.array_equal(h[:d.kb * d.z], i) and conv and count <= d.iters - MARGIN)
              for (h, count, conv), i in zip(out["fixed"], b.info)]
        if not all(ok):
            bad.append(n)
        figures.append({"start": int(out["start"]), "fixed_ok": ok,
                        "fixed_iters": [int(c) for _, c, _ in out["fixed"]],
                        "snr_db": round(float(out["result"].snr_db), 2),
                        "cfo": regs.cfo_field(out["cfo"])})
    return bad, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SSN_SEED", "1")))
    parser.add_argument("--out", default=".")
    parser.add_argument("--bursts", type=int, default=3)
    parser.add_argument("--nant", type=int, default=2, choices=(1, 2, 4))
    parser.add_argument("--lanes", type=int, default=384, choices=(96, 192, 384))
    parser.add_argument("--llr-w", type=int, default=6, choices=(5, 6, 7))
    parser.add_argument("--max-sym", type=int, default=12, help="data symbols per burst at most")
    parser.add_argument("--channels", default="all", choices=("all", "awgn"))
    parser.add_argument("--aborts", type=float, default=0.0,
                        help="share of bursts aborted, half in the queue and half in the chain")
    parser.add_argument("--keep", default="",
                        help="comma-separated bursts of the seed to keep, to shrink a failing case")
    parser.add_argument("--drop-aborts", action="store_true", help="the seed's bursts without aborts")
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    plan = plan_bursts(rng, opts)
    if opts.drop_aborts:
        for p in plan:
            p["abort"] = None
    for p in plan:
        p["ch"] = draw_channel(rng, p["kind"], p["desc"], p["snr"])
    if opts.keep:
        plan = [plan[int(n)] for n in opts.keep.split(",")]
    place(plan)

    # draw channels until the model decodes every burst, raising the SNR of
    # those it cannot
    for attempt in range(TRIES):
        for p in plan:
            if p.get("bad"):
                p["ch"] = draw_channel(rng, p["kind"], p["desc"], p["snr"])
        sets = {}
        for number in sorted({p["desc"].coef for p in plan}):
            users = [p for p in plan if p["desc"].coef == number]
            words, clipped = coefficient_set([p["ch"] for p in users], users[0]["desc"])
            sets[number] = {"bank": len(sets) % 2, "lookahead": 0, "clipped": clipped, "words": words}
        spans, sent, length, (i_part, q_part), received, first_slot = synthesize(rng, plan, opts,
                                                                                 opts.seed)
        bad, figures = model_check(plan, spans, sent, received, sets, opts.llr_w)
        if not bad:
            break
        for n, p in enumerate(plan):
            p["bad"] = n in bad
            if n in bad:
                print(f"model missed burst {n} at {p['snr']:.1f} dB on {p['kind']}: {figures[n]}")
                p["snr"] = min(p["snr"] + 4.0, 40.0)
    else:
        print("GENERATOR FAILED: the model's receiver does not decode every burst")
        return 1

    aborts = []
    for n, p in enumerate(plan):
        if p["abort"]:
            mode, symbol, offset = p["abort"]
            d = p["desc"]
            aborts.append((n, mode, spans[n][1] + (symbol + 1) * (d.nfft + d.cp_len) + offset))
    aborted = {n: mode for n, mode, _ in aborts}

    words = tx.sample_words(i_part, q_part)
    for a in range(opts.nant):
        np.savetxt(os.path.join(opts.out, f"ant{a}.hex"), words[a], fmt="%08x")
    with open(os.path.join(opts.out, "marks.txt"), "w") as f:
        for n, mark in enumerate(range(LEAD, length, SLOT_LEN)):
            f.write(f"{mark} {first_slot + n}\n")
    with open(os.path.join(opts.out, "desc.hex"), "w") as f:
        for p in plan:
            f.write(" ".join(f"{w:08x}" for w in regs.desc_words(p["desc"])) + "\n")
    for number, s in sets.items():
        np.savetxt(os.path.join(opts.out, f"coef_{number}.hex"), s["words"], fmt="%08x")

    payload_lines, cpl_lines, entries = [], [], []
    for seq, (p, (window, start), (b, info), model) in enumerate(zip(plan, spans, sent, figures)):
        d, ch = p["desc"], p["ch"]
        entry = {"seq": seq, "descriptor": d.as_dict(), "text": describe(d), "channel": p["kind"],
                 "window_start": window, "preamble_start": start, "snr_db": ch.snr_db,
                 "cfo": ch.cfo, "sfo_ppm": ch.sfo_ppm, "delays": list(ch.delays),
                 "doppler_hz": ch.doppler_hz, "model": model}
        if aborted.get(seq) == "queue":
            cpl_lines.append(f"{seq} {regs.ABORTED} {regs.FLAG_ABORTED} 0 0 0 -1 0 -1")
            entry.update({"status": "ABORTED", "preamble_start": None})
            entries.append(entry)
            continue

        # pilots' mean power on the burst's antennas, at the middle of every symbol
        ants = [a for a in range(opts.nant) if d.ant >> a & 1]
        sig = []
        for n in range(d.nsym):
            t = (n + 1) * (d.nfft + d.cp_len) + d.cp_len + d.nfft // 2
            h = channel.frequency_response(ch, info["gains"], d.nfft, min(t, b.samples.size - 1))
            sig.append(np.abs(h[ants][:, tx.pilot_mask(d.nfft, n)]) ** 2)
        snr_true = 10 * np.log10(np.mean(np.concatenate([s.reshape(-1) for s in sig])) / info["sigma2"])
        cfo_field = regs.cfo_field(ch.cfo)
        # the CFO bound is the specification's at 1024 points, five times wider at 512
        cfo_tol = int(np.ceil((0.005 if d.nfft == 1024 else 0.025) / d.nfft * 2 ** 24))
        snr_tol = 16 if 0 <= ch.snr_db <= 30 else -1
        # On a fast-fading channel the estimation error enters the pilot residual,
        # so a figure is checked only where the model's own receiver meets it
        if abs(model["snr_db"] - snr_true) > 0.5:
            snr_tol = -1
        if abs(model["cfo"] - cfo_field) > cfo_tol // 2:
            cfo_tol = -1

        for c, payload in enumerate(b.payloads):
            user = regs.tuser(seq, d.slot, c, c == d.ncw - 1, 1, 1)
            for tuser_value, keep, last, data in beats(payload, user):
                payload_lines.append(f"{seq} {c} 1 {tuser_value:010x} {keep:04x} {last} {data:032x}")
        if aborted.get(seq) == "chain":
            cpl_lines.append(f"{seq} {regs.ABORTED} {regs.FLAG_ABORTED} -1 -1 0 -1 0 -1")
            entry["status"] = "ABORTED"
        else:
            cpl_lines.append(f"{seq} {regs.OK} 0 {d.ncw} {d.ncw} {int(round(snr_true * 16))} {snr_tol} "
                             f"{cfo_field} {cfo_tol}")
            entry["status"] = "OK"
        entry.update({"last_sample": start + b.samples.size - 1, "snr_true_db": round(snr_true, 2),
                      "cfo_field": cfo_field, "cfo_tol": cfo_tol, "snr_tol": snr_tol / 16})
        entries.append(entry)

    with open(os.path.join(opts.out, "payload.txt"), "w") as f:
        f.write("\n".join(payload_lines) + ("\n" if payload_lines else ""))
    with open(os.path.join(opts.out, "cpl.txt"), "w") as f:
        f.write("\n".join(cpl_lines) + "\n")
    summary = {"scenario": "rand", "seed": opts.seed, "antennas": opts.nant, "samples": length,
               "slot_len": SLOT_LEN, "first_slot": first_slot, "first_mark": LEAD, "rms": RMS,
               "backoff": BACKOFF, "detect": DETECT,
               "coef_sets": {str(k): {x: v for x, v in s.items() if x != "words"} for k, s in sets.items()},
               "bursts": entries, "aborts": [list(a) for a in aborts]}
    with open(os.path.join(opts.out, "summary.json"), "w") as f:
        json.dump(summary, f, indent=1, default=str)

    # plan.txt from the shared script, then each burst's own channel and the aborts
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "top", "gen_plan.py"), "--dir", opts.out],
                   check=True)
    path = os.path.join(opts.out, "plan.txt")
    with open(path) as f:
        lines = f.read().splitlines()
    out = []
    for line in lines:
        words_ = line.split()
        if words_ and words_[0] == "burst":
            words_[2] = entries[int(words_[1])]["channel"]
            line = " ".join(words_)
        out.append(line)
    for n, mode, at in aborts:
        out.append(f"abort {n} {mode} {at}")
    with open(path, "w") as f:
        f.write("\n".join(out) + "\n")

    for e in entries:
        print(f"burst {e['seq']}: {e['text']} on {e['channel']} at {e['snr_db']:.1f} dB, {e['status']}")
    for n, mode, at in aborts:
        print(f"abort of burst {n} in the {mode} at sample {at}")
    return 0


def describe(d):
    return (f"win={d.win} ant=0b{d.ant:b} nfft={d.nfft} cp=1/{d.cp} nsym={d.nsym} qam={d.qam} "
            f"z={d.z} kb={d.kb} ncw={d.ncw} e={d.e} iters={d.iters} coef={d.coef}")


if __name__ == "__main__":
    sys.exit(main())
