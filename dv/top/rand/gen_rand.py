#!/usr/bin/env python3
"""Random bursts on random channels for the top-level testbench, in gen_burst.py's file formats."""

import argparse
import json
import os
import subprocess
import sys
from dataclasses import replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from ssn_model import channel, ldpc, measure, regs, rx, tx, wiener  # noqa: E402
from gen_burst import SoftChain, soft_check, timing_points  # noqa: E402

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

# Caps up to this one need an exact iteration count from the model
SHORT_CAP = 3

# The block's LLRs differ from the model's by their rounding, so an iteration
# count is expected only where it holds with the LLRs this much smaller and larger
SPREAD_DB = 1.5

# Range of TIMEOUT values drawn for bursts ended by the register
TIMEOUT_RANGE = (2, 3000)
# A soft burst's groups may still load up to the LLR latency bound (3,000 cycles) after
# its last sample, and the model cannot tell which of them a kill lands before. Its
# TIMEOUT is drawn from here, so that every group has loaded, which the testbench checks.
SOFT_TIMEOUT_RANGE = (5000, 8000)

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


def draw_descriptor(rng, fmt, nant, lanes, max_sym, caps):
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
    iters = int(rng.integers(caps[0], caps[1] + 1))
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
        d = draw_descriptor(rng, fmt, opts.nant, opts.lanes, opts.max_sym, opts.caps)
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
    return plan, formats


def draw_retransmission(rng, d, formats, opts):
    """A retransmission of d: the same z, kb and ncw, with QAM order, E, symbols and
    format drawn anew within the burst length."""
    for _ in range(50):
        fmt = formats[int(rng.integers(0, 2))]
        carriers = 770 if fmt[0] == 1024 else 385
        qam = int(rng.choice([4, 16, 64, 256]))
        qm = regs.QM[qam]
        room = opts.max_sym * carriers * qm // d.ncw
        if room < (d.kb + 2) * d.z + qm:
            continue
        e = draw_e(rng, qm, d.z, d.kb, room)
        need = -(-d.ncw * (e // qm) // carriers)
        nsym = int(min(255, max(4, need) + rng.integers(0, 3)))
        r = replace(d, nfft=fmt[0], cp=fmt[1], qam=qam, e=e, nsym=nsym, win=int(rng.integers(SLOT_LEN, 600)),
                    soft=regs.SOFT_COMBINE)
        if regs.desc_legal(r, opts.nant, opts.lanes, opts.soft_entries):
            r.coef = sorted(set(formats)).index(fmt)
            return r
    return None


def plan_retransmissions(rng, plan, formats, opts):
    """Retransmission sequences: a store and one to three combines of the same block,
    one after another at a random place among the other bursts. Their draws use a
    generator of their own, so a run without them keeps its bursts."""
    srng = np.random.default_rng([opts.seed, 11])
    for _ in range(opts.retx):
        for _ in range(50):
            fmt = formats[int(srng.integers(0, 2))]
            d = draw_descriptor(srng, fmt, opts.nant, opts.lanes, opts.max_sym, opts.caps)
            groups = d.groups(opts.lanes)
            if groups <= opts.soft_entries:
                break
        else:
            raise SystemExit("no store fits the soft buffer")
        d.coef = sorted(set(formats)).index(fmt)
        d.iters = max(d.iters, SHORT_CAP + 1)
        d.soft = regs.SOFT_STORE
        d.sbuf = int(srng.integers(0, opts.soft_entries - groups + 1))
        sequence = [d]
        for _ in range(int(srng.integers(1, 4))):
            r = draw_retransmission(srng, d, formats, opts)
            if r is not None:
                sequence.append(r)
        at = int(srng.integers(0, len(plan) + 1))
        pos = plan[0]["pos"] if plan else int(srng.integers(0, SLOT_LEN))
        items = [{"desc": x, "kind": KINDS[int(srng.integers(0, len(KINDS)))] if opts.channels == "all" else "awgn",
                  "snr": float(srng.uniform(SNR_FLOOR[x.qam], SNR_TOP)), "abort": None, "pos": pos,
                  "guard": int(srng.integers(1, 4))} for x in sequence]
        plan[at:at] = items


def retransmitted(plan):
    """Index of the store whose block each combine carries."""
    source = {}
    for n, p in enumerate(plan):
        d = p["desc"]
        if d.soft == regs.SOFT_STORE:
            first = n
        elif d.soft == regs.SOFT_COMBINE:
            source[n] = first
    return source


def plan_timeouts(plan, opts):
    """Bursts ended by the TIMEOUT register. The testbench holds the payload from
    the burst's last sample until its timeout must have fired, so its last
    codeword must reach into the last data symbol: then that codeword's packet
    cannot leave before the hold begins. The draws use a generator of their own,
    so a run without timeouts keeps its bursts."""
    if opts.timeouts <= 0:
        return
    trng = np.random.default_rng([opts.seed, 7])
    for p in plan:
        if p["abort"] or trng.random() >= opts.timeouts or (p["desc"].soft and not opts.soft_timeouts):
            continue
        d = p["desc"]
        carriers = 770 if d.nfft == 1024 else 385
        used = d.ncw * (d.e // d.qm)
        nsym = max(4, -(-used // carriers))
        if used <= (nsym - 1) * carriers:
            continue
        d.nsym = nsym
        small = int(trng.integers(TIMEOUT_RANGE[0], 200))
        large = int(trng.integers(200, TIMEOUT_RANGE[1] + 1))
        p["timeout"] = small if trng.random() < 0.25 else large
        if d.soft:
            p["timeout"] = int(trng.integers(SOFT_TIMEOUT_RANGE[0], SOFT_TIMEOUT_RANGE[1] + 1))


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
    source = retransmitted(plan)
    for index, (p, (window, start)) in enumerate(zip(plan, spans)):
        d, ch = p["desc"], p["ch"]
        payload = None
        if index in source:
            payload = [info[:-16] for info in sent[source[index]][0].info]
        b = tx.burst(d, payload=payload, seed=seed * 1000 + index)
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


def iteration_counts(out, d, llr_w):
    """Per codeword, the model's iteration count and convergence, and whether both
    stay the same with the LLRs SPREAD_DB smaller and larger."""
    layers = ldpc.layers_run(d.z, d.kb, d.e)
    counts, converged, stable = [], [], []
    for c, (_, count, conv) in enumerate(out["fixed"]):
        stream = rx.codeword_llrs(out["llr"], d, c)
        runs = [rx.decode_codeword(stream, d, layers, 2.0 * 10 ** (sign * SPREAD_DB / 20), llr_w)
                for sign in (-1, 1)]
        counts.append(int(count))
        converged.append(bool(conv))
        stable.append(all(int(n) == int(count) and bool(v) == bool(conv) for _, n, v in runs))
    return counts, converged, stable


def model_check(plan, spans, sent, received, sets, llr_w, opts):
    """The model's own receiver on every burst: found at its start and every
    codeword decoded. Under a cap of 4 or more every codeword must converge two
    iterations inside the cap. Under a smaller cap a codeword must either
    converge or run to the cap, the same way over the LLR spread; one that runs
    to the cap is checked for framing and its converged bit only. Returns the
    bursts that failed and the model's figures."""
    bad, figures = [], []
    chain = SoftChain(opts.soft_entries, opts.lanes, llr_w) if any(p["desc"].soft for p in plan) else None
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
        counts, converged, stable = iteration_counts(out, d, llr_w)
        right = [bool(np.array_equal(h[:d.kb * d.z], i)) for (h, _, _), i in zip(out["fixed"], b.info)]
        soft_flags = 0
        if d.soft:
            # A store or combine is decoded from the entries, so its iteration counts and
            # convergence are those of the combined LLRs over the spread
            decodes, soft_flags = chain.burst(d, out["llr"])
            nominal = [runs[len(runs) // 2] for runs in decodes]
            counts = [count for _, count, _ in nominal]
            converged = [conv for _, _, conv in nominal]
            stable = [len({(count, conv) for _, count, conv in runs}) == 1 for runs in decodes]
            right = [soft_check(runs, info)[0] == 1 for runs, info in zip(decodes, b.info)]
        if d.iters <= SHORT_CAP:
            ok = [held and (not conv or good) for good, conv, held in zip(right, converged, stable)]
        else:
            ok = [good and conv and count <= d.iters - MARGIN
                  for good, conv, count in zip(right, converged, counts)]
        if not all(ok):
            bad.append(n)
        figures.append({"start": int(out["start"]), "fixed_ok": right,
                        "fixed_iters": counts, "fixed_converged": converged, "iters_stable": stable,
                        "iters_max": max(counts) if all(stable) else -1, "soft_flags": soft_flags,
                        "snr_db": round(float(out["result"].snr_db), 2),
                        "cfo": regs.cfo_field(out["cfo"]), "cfo_cycles": float(out["cfo"])})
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
    parser.add_argument("--caps", default="1-16", help="range of iteration caps drawn, for example 1-3")
    parser.add_argument("--retx", type=int, default=0,
                        help="retransmission sequences, each a store and one to three combines of one block")
    parser.add_argument("--soft-entries", type=int, default=regs.SOFT_ENTRIES,
                        help="soft-buffer entries of the build")
    parser.add_argument("--timeouts", type=float, default=0.0,
                        help="share of the bursts without an abort that the TIMEOUT register ends")
    parser.add_argument("--soft-timeouts", action="store_true",
                        help="let TIMEOUT end stores and combines too, after all of their groups have loaded")
    opts = parser.parse_args()
    opts.caps = tuple(int(x) for x in opts.caps.split("-"))
    if not 1 <= opts.caps[0] <= opts.caps[1] <= 16:
        parser.error("caps must lie in 1-16")

    rng = np.random.default_rng(opts.seed)
    plan, formats = plan_bursts(rng, opts)
    if opts.retx:
        plan_retransmissions(rng, plan, formats, opts)
    if opts.drop_aborts:
        for p in plan:
            p["abort"] = None
    plan_timeouts(plan, opts)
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
        bad, figures = model_check(plan, spans, sent, received, sets, opts.llr_w, opts)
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

    payload_lines, cpl_lines, iters_lines, entries = [], [], [], []
    for seq, (p, (window, start), (b, info), model) in enumerate(zip(plan, spans, sent, figures)):
        d, ch = p["desc"], p["ch"]
        entry = {"seq": seq, "descriptor": d.as_dict(), "text": describe(d), "channel": p["kind"],
                 "window_start": window, "preamble_start": start, "snr_db": ch.snr_db,
                 "cfo": ch.cfo, "sfo_ppm": ch.sfo_ppm, "delays": list(ch.delays),
                 "doppler_hz": ch.doppler_hz, "model": model}
        if aborted.get(seq) == "queue":
            cpl_lines.append(f"{seq} {regs.ABORTED} {regs.FLAG_ABORTED} 0 0 0 -1 0 -1 0 0 0 0")
            iters_lines.append(f"{seq} 0")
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

        # noise and sat_count at the block's FFT scale, over every start the timing rule
        # allows; the testbench keeps only the upper bound of sat_count for a killed burst
        starts = {start + t for t in timing_points(ch, info["gains"], 0, d)}
        ports = i_part[ants] + 1j * q_part[ants].astype(float)
        ranges = " ".join(str(v) for v in measure.fields(ports, d, starts, model["cfo_cycles"], BACKOFF))

        # A codeword that runs to a small cap has hard decisions and a CRC result
        # that depend on the exact LLRs, so only its framing and converged bit are
        # checked (4), and crc_pass is counted from its packets (-1)
        converged = model["fixed_converged"]
        for c, payload in enumerate(b.payloads):
            user = regs.tuser(seq, d.slot, c, c == d.ncw - 1, int(converged[c]), int(converged[c]))
            code = 1 if converged[c] else 4
            for tuser_value, keep, last, data in beats(payload, user):
                payload_lines.append(f"{seq} {c} {code} {tuser_value:010x} {keep:04x} {last} {data:032x}")
        if aborted.get(seq) == "chain":
            cpl_lines.append(f"{seq} {regs.ABORTED} {regs.FLAG_ABORTED} -1 -1 0 -1 0 -1 {ranges}")
            iters_lines.append(f"{seq} -1")
            entry["status"] = "ABORTED"
        elif p.get("timeout"):
            # Packets, crc_pass and cw_done depend on where the kill lands
            cpl_lines.append(f"{seq} {regs.TIMEOUT_STATUS} {regs.FLAG_TIMEOUT | model['soft_flags']} -1 -1 0 -1 0 -1 "
                             f"{ranges}")
            iters_lines.append(f"{seq} -1")
            entry.update({"status": "TIMEOUT", "timeout": p["timeout"]})
        else:
            crc_pass = d.ncw if all(converged) else -1
            cpl_lines.append(f"{seq} {regs.OK} {model['soft_flags']} {crc_pass} {d.ncw} {int(round(snr_true * 16))} "
                             f"{snr_tol} {cfo_field} {cfo_tol} {ranges}")
            iters_lines.append(f"{seq} {model['iters_max']}")
            entry["status"] = "OK"
        entry.update({"last_sample": start + b.samples.size - 1, "snr_true_db": round(snr_true, 2),
                      "fields": ranges,
                      "cfo_field": cfo_field, "cfo_tol": cfo_tol, "snr_tol": snr_tol / 16})
        entries.append(entry)

    with open(os.path.join(opts.out, "payload.txt"), "w") as f:
        f.write("\n".join(payload_lines) + ("\n" if payload_lines else ""))
    with open(os.path.join(opts.out, "cpl.txt"), "w") as f:
        f.write("\n".join(cpl_lines) + "\n")
    # iters_max where the model's count holds over the LLR spread, -1 elsewhere
    with open(os.path.join(opts.out, "iters.txt"), "w") as f:
        f.write("\n".join(iters_lines) + "\n")
    # EVM is compared on the directed front-end tests only, so no burst here has an
    # expected figure and the monitor checks none
    with open(os.path.join(opts.out, "evm.txt"), "w") as f:
        f.write("")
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
    for n, p in enumerate(plan):
        if p.get("timeout"):
            out.append(f"timeout {n} {p['timeout']}")
    with open(path, "w") as f:
        f.write("\n".join(out) + "\n")

    for e in entries:
        iters = e.get("model", {}).get("iters_max", -1)
        print(f"burst {e['seq']}: {e['text']} on {e['channel']} at {e['snr_db']:.1f} dB, {e['status']}"
              f"{f', iters_max {iters}' if e['status'] == 'OK' and iters >= 0 else ''}")
    for n, mode, at in aborts:
        print(f"abort of burst {n} in the {mode} at sample {at}")
    for n, p in enumerate(plan):
        if p.get("timeout"):
            print(f"burst {n} ended by TIMEOUT {p['timeout']}")
    return 0


def describe(d):
    text = (f"win={d.win} ant=0b{d.ant:b} nfft={d.nfft} cp=1/{d.cp} nsym={d.nsym} qam={d.qam} "
            f"z={d.z} kb={d.kb} ncw={d.ncw} e={d.e} iters={d.iters} coef={d.coef}")
    if d.soft:
        text += f" soft={regs.SOFT_NAMES[d.soft]} sbuf={d.sbuf}"
    return text


if __name__ == "__main__":
    sys.exit(main())
