#!/usr/bin/env python3
"""Writes the sample streams and expected results of one scenario into the current folder."""

import argparse
import json
import os
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ssn_model import channel, ldpc, measure, regs, rx, soft, tx, wiener  # noqa: E402

QPSK = "slot=1190 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=6 qam=4 z=96 kb=10 ncw=1 e=9240 iters=10 coef=2"
QAM64 = "slot=1184 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=14 qam=64 z=384 kb=10 ncw=4 e=16170 iters=10 coef=2"
QAM256 = "slot=1184 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=14 qam=256 z=384 kb=10 ncw=4 e=18432 iters=10 coef=2"
# rate 3840/5760, four codewords in four symbols
QAM256_R23 = "slot=1184 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=4 qam=256 z=384 kb=10 ncw=4 e=5760 iters=10 coef=2"
N512 = "slot=1190 win=256 ant=0b11 nfft=512 cp=1/8 nsym=4 qam=16 z=96 kb=10 ncw=2 e=2880 iters=10 coef=2"
# the SNR scenario's short burst at both sizes, for the spread of the SNR report
SPREAD = {1024: "win=256 nfft=1024 cp=1/8 nsym=4 qam=4 z=48 kb=10 ncw=1 e=6000 iters=10",
          512: "win=256 nfft=512 cp=1/8 nsym=4 qam=4 z=48 kb=6 ncw=1 e=3080 iters=10"}
SPREAD_BURSTS = 100
# QPSK at rate 480/2400 on one 512-point burst, which decodes near 0 dB
RATE5_512 = "win=256 nfft=512 cp=1/8 nsym=4 qam=4 z=48 kb=10 ncw=1 e=2400 iters=10"

LEAD = 200
RMS = 2048
# The block's DC average has a time constant of 4096 samples, so a stream with an offset
# holds its first mark back by four of them
DC_SETTLE = 4 * 4096
BACKOFF = rx.BACKOFF
EVM_SCALE = 1 << 20

# Path powers of the two-path Rayleigh scenarios, first path then the one 31 samples later
# Doppler of the faster channel in the SNR scenario
DOPPLER_HZ = 100.0

TWO_PATH = {"qpsk_rayleigh": None, "rayleigh_weak_first": (-10.0, 0.0),
            "rayleigh_weak_second": (0.0, -10.0), "evm": (0.0, -3.0), "qam256_rayleigh": (0.0, -3.0)}


def plan(name, rng, count=SPREAD_BURSTS):
    """Bursts of a scenario: (descriptor, offset in window or None for no burst, channel), slot
    length and the DETECT register value."""
    off = int(rng.integers(0, 200))
    detect = 0x0010_8000
    awgn = channel.Channel(snr_db=20.0, seed=int(rng.integers(1 << 30)))
    slot_len = 15360
    if name == "qpsk":
        bursts = [(regs.parse_descriptor(QPSK), off, awgn)]
    elif name == "qpsk_awgn":
        bursts = [(regs.parse_descriptor(QPSK), off, replace(awgn, snr_db=1.0))]
        # the reset threshold (0.5) needs about 5 dB, so this one runs at 0.125
        detect = 0x0010_2000
    elif name in TWO_PATH:
        # a profile other than the default is scaled to its powers over the burst
        powers = TWO_PATH[name]
        ch = channel.two_path(snr_db=30.0, doppler_hz=50.0, sfo_ppm=10.0, seed=awgn.seed)
        if powers is not None:
            ch = replace(ch, powers_db=powers, normalize=True)
        if name in ("evm", "qam256_rayleigh"):
            ch.extra = {"evm_tol": 0.5}
        bursts = [(regs.parse_descriptor(QAM256_R23 if name == "qam256_rayleigh" else QPSK), off, ch)]
    elif name == "doppler_sfo":
        ch = channel.two_path(snr_db=25.0, doppler_hz=300.0, sfo_ppm=40.0, seed=awgn.seed,
                              normalize=True)
        bursts = [(regs.parse_descriptor(QPSK), off, ch)]
    elif name == "n512":
        bursts = [(regs.parse_descriptor(N512), off, awgn)]
    elif name in ("cp", "formats"):
        # prefixes 1/4 and 1/16 one after the other, each with its own coefficient set
        slot_len = 128
        text = QPSK.replace("slot=1190 ", "").replace(" coef=2", "")
        first = N512 if name == "formats" else text
        first = first.replace("slot=1190 ", "").replace(" coef=2", "").replace("cp=1/8", "cp=1/4")
        bursts = listed([first, text.replace("cp=1/8", "cp=1/16")], 1, slot_len, 20.0, 1190, rng)
    elif name == "corners":
        # the corner cases one slot after another
        slot_len = 8448
        bursts = []
        for n, part in enumerate(("window_end", "cfo_pos", "cfo_neg", "fade", "doppler_sfo")):
            (d, o, ch), = plan(part, rng)[0]
            bursts.append((replace(d, slot=d.slot + n), o, ch))
    elif name in ("b2b", "b2b_max"):
        desc = regs.parse_descriptor(QPSK if name == "b2b" else QAM256)
        slot_len = desc.nfft + desc.cp_len
        second = replace(desc, slot=desc.slot + desc.nsym + 2)
        snr = 20.0 if name == "b2b" else 35.0
        bursts = [(desc, off, replace(awgn, snr_db=snr)), (second, off, replace(awgn, snr_db=snr))]
    elif name == "qam64":
        bursts = [(regs.parse_descriptor(QAM64), off, replace(awgn, snr_db=30.0))]
    elif name == "missed":
        bursts = [(regs.parse_descriptor(QPSK), None, awgn)]
    elif name == "window_end":
        desc = regs.parse_descriptor(QPSK)
        bursts = [(desc, desc.win - 1, awgn)]
    elif name in ("cfo_pos", "cfo_neg"):
        desc = regs.parse_descriptor(QPSK)
        sign = 1 if name == "cfo_pos" else -1
        bursts = [(desc, off, replace(awgn, cfo=sign * 0.45 / desc.nfft))]
    elif name == "fade":
        bursts = [(regs.parse_descriptor(QPSK), off,
                   channel.Channel(snr_db=20.0, fade_antenna=1, seed=awgn.seed))]
    elif name == "nonconv":
        # a high-rate codeword at 10 dB that cannot converge, then at once a burst at Z=384
        slot_len = 128
        bursts = listed(["win=256 nfft=1024 cp=1/8 nsym=4 qam=256 z=48 kb=10 ncw=1 e=576 iters=16",
                         QAM64.replace("slot=1184 ", "")], 1, slot_len, 30.0, 1184, rng)
        d, o, ch = bursts[0]
        bursts[0] = (d, o, replace(ch, snr_db=10.0, extra={"undecodable": True}))
    elif name == "snr":
        # short low-rate bursts at 0, 10, 20 and 30 dB on AWGN, two-path Rayleigh and a
        # faster two-path channel, one after another, for the SNR report
        slot_len = 128
        text = "win=256 nfft=1024 cp=1/8 nsym=4 qam=4 z=48 kb=10 ncw=1 e=6000 iters=10"
        levels = (0.0, 10.0, 20.0, 30.0)
        bursts = listed([text] * (3 * len(levels)), 1, slot_len, 0.0, 1000, rng)
        for n, (d, o, ch) in enumerate(bursts):
            snr = levels[n % len(levels)]
            kind = n // len(levels)
            if kind == 1:
                ch = channel.two_path(snr_db=snr, doppler_hz=50.0, sfo_ppm=10.0, seed=ch.seed, normalize=True)
            elif kind == 2:
                ch = channel.two_path(snr_db=snr, doppler_hz=DOPPLER_HZ, sfo_ppm=10.0, seed=ch.seed,
                                      normalize=True)
            else:
                ch = replace(ch, snr_db=snr)
            bursts[n] = (d, o, ch)
        detect = 0x0010_2000
    elif name in ("snr_spread", "snr_spread_512"):
        # independent 0 dB AWGN bursts, each held to the floating-point receiver's report,
        # over which the testbench measures the spread against the true SNR
        slot_len = 128
        text = SPREAD[512 if name == "snr_spread_512" else 1024]
        bursts = [(d, o, replace(ch, extra={"spread": True}))
                  for d, o, ch in listed([text] * count, 1, slot_len, 0.0, 1000, rng)]
        detect = 0x0010_2000
    elif name == "rate5_512":
        # the bursts of snr_spread_512 with a rate 1/5 codeword, for the payload at the fine
        # timing's start
        slot_len = 128
        bursts = [(d, o, replace(ch, extra={"spread": True}))
                  for d, o, ch in listed([RATE5_512] * count, 1, slot_len, 0.0, 1000, rng)]
        detect = 0x0010_2000
    elif name == "late":
        # the middle descriptor is posted after its window opened, with its burst on the air
        slot_len = 128
        text = "win=256 nfft=512 cp=1/16 nsym=4 qam=4 z=96 kb=10 iters=10 ncw=1 e=3080"
        bursts = listed([text] * 3, 1, slot_len, 20.0, 1000, rng)
        d, o, ch = bursts[1]
        bursts[1] = (d, o, replace(ch, extra={"late": True}))
    elif name == "drop":
        # the payload of the middle burst is held until its last sample, which overruns the history
        slot_len = 128
        bursts = listed(["win=256 nfft=512 cp=1/16 nsym=8 qam=4 z=96 kb=10 iters=10 ncw=4 e=1540",
                         "win=256 nfft=512 cp=1/16 nsym=24 qam=256 z=48 kb=6 iters=10 ncw=192 e=384",
                         "win=256 nfft=512 cp=1/16 nsym=4 qam=4 z=96 kb=10 iters=10 ncw=1 e=3080"],
                        3, slot_len, 30.0, 1000, rng)
        d, o, ch = bursts[1]
        bursts[1] = (d, o, replace(ch, extra={"hold": True}))
    elif name == "list":
        bursts = []
    else:
        raise SystemExit(f"unknown scenario {name}")
    return bursts, slot_len, detect


def converged_known(out, desc, spread_db=1.5):
    """Per codeword, whether the decoder's convergence stays the same with LLRs spread_db
    smaller and larger. Where many LLRs saturate the rule can fail although every hard
    decision is right, and the block's LLRs differ from the model's by their rounding."""
    layers = ldpc.layers_run(desc.z, desc.kb, desc.e)
    known = []
    for c, (_, _, converged) in enumerate(out["fixed"]):
        stream = rx.codeword_llrs(out["llr"], desc, c)
        same = all(rx.decode_codeword(stream, desc, layers, 2.0 * 10 ** (sign * spread_db / 20))[2]
                   == converged for sign in (-1, 1))
        known.append(bool(same))
    return known


def timing_points(ch, gains, start, desc, margin_db=1.0):
    """Burst starts that the timing rule may give: the earliest path within the rule's
    margin of the strongest, or either of two paths whose ratio lies within margin_db
    of that margin, each give or take two samples."""
    delays, _ = ch.pdp()
    middle = min(start + desc.nfft + desc.cp_len // 2, gains.shape[2] - 1)
    power = (np.abs(gains[:, :, middle]) ** 2).sum(axis=0)
    level = 10 * np.log10(power / power.max())
    paths = [p for p in range(delays.size) if level[p] >= -rx.PATH_DB - margin_db]
    if level[paths[0]] >= -rx.PATH_DB + margin_db:
        paths = paths[:1]
    return {start + int(delays[p]) + e for p in paths for e in range(-2, 3)}


def listed(texts, guard, slot_len, snr, first_slot, rng):
    """Bursts of the given descriptors one after another, guard symbols apart.

    Each burst's slot and offset are chosen so that its preamble lies in its
    window; slot_len must not exceed the smallest window.
    """
    bursts = []
    formats = []
    pos = int(rng.integers(0, slot_len))
    for n, text in enumerate(texts):
        d = regs.parse_descriptor(text)
        if "coef=" not in text:
            # one coefficient set per FFT size and prefix, because the delays map differently
            if (d.nfft, d.cp) not in formats:
                formats.append((d.nfft, d.cp))
            d.coef = formats.index((d.nfft, d.cp))
        assert len(formats) <= 2, "more than two coefficient sets"
        d.slot = first_slot + pos // slot_len
        off = pos % slot_len
        assert off < d.win, "slot length larger than the window"
        ch = channel.Channel(snr_db=snr, seed=int(rng.integers(1 << 30)))
        bursts.append((d, off, ch))
        pos += (d.nsym + 1 + guard) * (d.nfft + d.cp_len)
    return bursts


def dc_residual_figures(residual, signal, desc, start, cfo, backoff, noise):
    """DC residual against the signal power in the FFT windows of the preamble and each data
    symbol, in dB below, and how far it would pull the SNR report down: through the noise bins,
    and through every empty odd bin of the preamble. Port units; noise is the noise per bin."""
    n, cp = desc.nfft, desc.cp_len
    back = min(backoff, cp)
    levels = []
    for s in range(desc.nsym + 1):
        t0 = start + s * (n + cp) + cp - back
        ratio = np.mean(np.abs(residual[:, t0:t0 + n]) ** 2) / np.mean(np.abs(signal[:, t0:t0 + n]) ** 2)
        levels.append(round(float(-10 * np.log10(ratio)), 2))

    # Derotated as the block derotates, the residual turns into a tone at -cfo
    t0 = start + cp - back
    t = np.arange(t0, t0 + n)
    spectrum = np.fft.fft(residual[:, t0:t0 + n] * np.exp(-2j * np.pi * cfo * t)[None, :], axis=1) / np.sqrt(n)
    bins = tx.carrier_bins(n) % n
    used = np.abs(spectrum[:, bins]) ** 2
    kept = used[:, rx.preamble_empty(n)].mean()
    every = used[:, tx.preamble_carriers(n) == 0].mean()
    return {"preamble_db": levels[0], "data_db": levels[1:],
            "snr_low_db": round(float(10 * np.log10(1 + kept / noise)), 2),
            "snr_low_all_db": round(float(10 * np.log10(1 + every / noise)), 2)}


def release_symbol(desc, n, lookahead):
    """Data symbol whose pilots the time filter waits for before symbol n."""
    return min(desc.nsym - 1, max(n + lookahead, 3))


def group_ends(desc, lanes):
    """Data symbol of the last QAM symbol of each codeword group, the partial group first."""
    ends, done = [], 0
    for size in soft.group_sizes(desc.ncw, desc.z, lanes):
        done += size
        ends.append((done * (desc.e // desc.qm) - 1) // desc.data_carriers)
    return ends


def groups_before(desc, lanes, lookahead, symbol):
    """Groups of a burst surely loaded before a kill in data symbol symbol. A group
    whose symbols leave the estimator in the symbol before the kill or in a later
    one may be under way, which the tests must avoid."""
    loaded = 0
    for n, end in enumerate(group_ends(desc, lanes)):
        release = release_symbol(desc, end, lookahead)
        if release + 1 < symbol:
            loaded = n + 1
        elif release < symbol:
            raise SystemExit(f"group {n} ends in data symbol {end} and may be loading at the kill "
                             f"in data symbol {symbol}")
    return loaded


# The block's LLRs differ from the model's by their rounding, so every soft burst is
# also decoded with LLRs this much smaller and larger
SOFT_SPREAD_DB = 1.5


class WrappingBuffer(soft.SoftBuffer):
    """Entries whose combine keeps the low LLR_W bits of the sum instead of saturating.
    Not the specification's rule: it only shows that a stimulus tells the two apart."""

    def add(self, stored, x):
        span = 1 << self.llr_w
        return (stored + x + span // 2) % span - span // 2


def inverted(b, d, step):
    """The burst with every step-th QAM symbol of each codeword sent with its bits complemented."""
    data = b.data_symbols.copy()
    per = d.e // d.qm
    for c, codeword in enumerate(b.codewords):
        bits = tx.interleave(ldpc.rate_match(codeword, d.z, d.kb, d.e), d.qm)[::step]
        data[c * per:(c + 1) * per:step] = tx.qam_map(1 - bits.reshape(-1), d.qm)
    grid = b.grid.copy()
    pos = 0
    for n in range(d.nsym):
        mask = tx.pilot_mask(d.nfft, n)
        grid[n, ~mask] = data[pos:pos + (~mask).sum()]
        pos += (~mask).sum()
    parts = [tx.ofdm_symbol(tx.preamble_carriers(d.nfft), d.nfft, d.cp_len)]
    parts += [tx.ofdm_symbol(grid[n], d.nfft, d.cp_len) for n in range(d.nsym)]
    return replace(b, samples=np.concatenate(parts), grid=grid, data_symbols=data)


def wrap_outcome(wrapped, codes, infos):
    """Per LLR scale, the codewords whose payload or converged bit the testbench checks
    and a wrapping add would change, and the burst's iters_max under the wrapping add."""
    outcome = []
    for k in range(len(wrapped[0])):
        changed = []
        for c, runs in enumerate(wrapped):
            hard, _, conv = runs[k]
            right = np.array_equal(hard[:infos[c].size], infos[c])
            if (codes[c][0] in (1, 2) and not right) or (codes[c][0] == 1 and not conv):
                changed.append(c)
        outcome.append((changed, max(runs[k][1] for runs in wrapped)))
    return outcome


class SoftChain:
    """The build's soft-buffer entries along the bursts in sequence order.

    We keep one copy of the entries per LLR scale of the spread. A history
    overrun leaves open whether a group of its burst that loaded before the
    overrun was written back, so with overruns in the plan each scale also has
    a copy that never writes such a group back. Groups from a held burst's
    drop group on load under its drop bit and are never written back, and a
    further copy per scale, the fault, writes them back anyway.
    """

    def __init__(self, entries, lanes, llr_w, overruns=False, fault=False, wrap=False):
        self.lanes = lanes
        self.llr_w = llr_w
        self.faults = []
        self.wrapped = []
        self.clipped = 0
        self.clipped_each = []
        modes = ("write", "keep") if overruns else ("write",)
        self.runs = {(db, mode): soft.SoftBuffer(max(entries, 1), lanes, llr_w)
                     for db in (-SOFT_SPREAD_DB, 0.0, SOFT_SPREAD_DB)
                     for mode in modes + (("fault",) if fault else ())}
        # A copy per scale that wraps where the sum leaves the LLR range
        if wrap:
            for db in (-SOFT_SPREAD_DB, 0.0, SOFT_SPREAD_DB):
                self.runs[(db, "wrap")] = WrappingBuffer(max(entries, 1), lanes, llr_w)

    def header(self, d):
        for buf in self.runs.values():
            buf.header(d.soft, d.sbuf, d.z, d.ncw)

    def reset(self):
        for buf in self.runs.values():
            buf.reset()

    def snapshot(self):
        """Records and LLRs of every entry in every run."""
        return [(key, tuple((r.valid, r.z, r.kb, r.count, r.held) for r in buf.records), buf.llr.tobytes())
                for key, buf in self.runs.items()]

    def burst(self, d, llr, loaded=None, drop=False, cut=False, drop_from=None):
        """Header and group loads of one burst that reached the decoder.

        When a kill ends the burst, loaded groups load in full, and with cut
        the next one is under way at the kill. A held burst (drop) writes back
        none of its groups from drop_from on, and any earlier group in the
        write copies only. Returns the decodes of each codeword over the runs
        other than the fault and the wrap and the completion's soft flags, which
        must be the same in every such run. The fault's decodes are kept in
        faults and the wrap's in wrapped, both in the order of the scales.
        """
        self.header(d)
        sizes = soft.group_sizes(d.ncw, d.z, self.lanes)
        count = len(sizes) if loaded is None else loaded
        if drop_from is None:
            drop_from = len(sizes)
        layers = ldpc.layers_run(d.z, d.kb, d.e)
        order = ldpc.arrival_order(d.e, d.qm)
        decodes = [[] for _ in range(d.ncw)]
        self.faults = faults = [[] for _ in range(d.ncw)]
        self.wrapped = wrapped = [[] for _ in range(d.ncw)]
        self.clipped = 0
        self.clipped_each = [0] * d.ncw
        flags = set()
        own = {}
        for (db, mode), buf in self.runs.items():
            if db not in own:
                scale = 2.0 * 10 ** (db / 20)
                own[db] = [soft.own_llrs(ldpc.rate_recover(rx.quantize_llr(rx.codeword_llrs(llr, d, c), scale,
                                                                          self.llr_w),
                                                           d.z, d.kb, d.e, self.llr_w, order=order),
                                         d.z, d.kb, d.e) for c in range(d.ncw)]
            gathered = soft.BurstFlags()
            first = 0
            for j, size in enumerate(sizes[:count]):
                held = drop and mode != "fault" and (j >= drop_from or mode == "keep")
                result = buf.load(d.soft, d.sbuf + j, d.z, d.kb, np.stack(own[db][first:first + size]),
                                  drop=held)
                gathered.add(result)
                if (db, mode) == (0.0, "write"):
                    self.clipped += result.clipped
                    self.clipped_each[first:first + size] = result.clipped_each or (0,) * size
                app = np.stack([soft.decoder_input(y, d.z, d.kb, self.llr_w) for y in result.y])
                hard, iters, conv = ldpc.decode_fixed(app, d.z, d.kb, layers, d.iters, self.llr_w)
                kept = {"fault": faults, "wrap": wrapped}.get(mode, decodes)
                for k in range(size):
                    kept[first + k].append((hard[k], int(iters[k]), bool(conv[k])))
                first += size
            outcomes = [(gathered.combined, gathered.mismatch)]
            if cut and count < len(sizes):
                # The cut group compared its record before the kill reached it, so
                # its flags count like those of a finished load
                entry = d.sbuf + count
                match = d.soft == soft.COMBINE and buf.matches(entry, d.z, d.kb, sizes[count])
                outcomes = [(gathered.combined or match,
                             gathered.mismatch or (d.soft == soft.COMBINE and not match))]
                # With soft off the cut load passes its LLRs through and leaves the entry alone
                if d.soft != soft.OFF:
                    buf.cut(entry, drop=drop and mode != "fault" and (count >= drop_from or mode == "keep"))
            if mode != "wrap":
                flags.update(outcomes)
        if len(flags) != 1:
            raise SystemExit(f"the soft flags of a {regs.SOFT_NAMES[d.soft]} burst depend on the LLRs, the "
                             f"overrun or the cut load: {sorted(flags)}")
        combined, mismatch = flags.pop()
        flag_bits = (regs.FLAG_COMBINED if combined else 0) | (regs.FLAG_SOFT_MISMATCH if mismatch else 0)
        return decodes, flag_bits


def soft_check(decodes, info):
    """Check code and tuser bits of one codeword from its decodes over the runs:
    1 when every run converges on the sent bits, 3 when none converges and every
    run's information bits are wrong (its CRC fails), 2 when the bits are right
    but convergence depends on the run, else 0."""
    right = [np.array_equal(hard[:info.size], info) for hard, _, _ in decodes]
    conv = [c for _, _, c in decodes]
    if all(right) and all(conv):
        return 1, 1, 1
    if not any(right) and not any(conv):
        return 3, 0, 0
    if all(right):
        return 2, 1, 0
    return 0, 0, 0


def beats(payload, tuser_value):
    """Payload beats of one packet: (tuser, tkeep, tlast, tdata)."""
    out = []
    count = payload.size
    for start in range(0, count, 16):
        chunk = payload[start:start + 16]
        data = 0
        for lane, byte in enumerate(chunk.tolist()):
            data |= byte << (8 * lane)
        keep = (1 << chunk.size) - 1
        out.append((tuser_value, keep, int(start + 16 >= count), data))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", default="qpsk")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SSN_SEED", "1")))
    parser.add_argument("--out", default=".")
    parser.add_argument("--rms", type=float, default=RMS)
    parser.add_argument("--desc", action="append", default=[],
                        help="descriptor in firmware notation, repeatable (scenario list)")
    parser.add_argument("--guard", type=int, default=1, help="symbols between listed bursts")
    parser.add_argument("--slot-len", type=int, default=128, help="slot length of scenario list")
    parser.add_argument("--snr", type=float, default=None, help="SNR per carrier in dB for every burst")
    parser.add_argument("--cfo", type=float, default=None, help="CFO in subcarriers for every burst")
    parser.add_argument("--backoff", type=int, default=BACKOFF,
                        help="BACKOFF register; values above a burst's prefix act as the prefix")
    parser.add_argument("--detect", type=lambda text: int(text, 0), default=None,
                        help="DETECT register value in place of the scenario's")
    parser.add_argument("--expect-missed", action="append", type=int, default=[], metavar="SEQ",
                        help="a burst sent below the DETECT limits, which must complete MISSED")
    parser.add_argument("--doppler", type=float, default=None, help="Doppler frequency in Hz of every burst")
    parser.add_argument("--no-check", action="store_true", help="skip the floating-point receiver")
    parser.add_argument("--nant", type=int, default=2, choices=(1, 2, 4),
                        help="antenna ports of the build; descriptors without their own mask take all of them")
    parser.add_argument("--burst-snr", action="append", default=[], metavar="SEQ:DB",
                        help="SNR per carrier in dB of one burst, repeatable")
    parser.add_argument("--corrupt", action="append", type=int, default=[], metavar="SEQ",
                        help="send random bits in place of every codeword of a burst, so none converges")
    parser.add_argument("--undecodable", action="append", type=int, default=[], metavar="SEQ",
                        help="check only the framing of a burst's packets, for example at low SNR")
    parser.add_argument("--step", action="append", default=[], metavar="SEQ:DB",
                        help="raise one burst from data symbol 2 on by DB, repeatable")
    parser.add_argument("--llr-w", type=int, default=6, help="LLR width of the build, for the model receiver")
    parser.add_argument("--lookahead", default="0",
                        help="lookahead L of each coefficient set in order of first use, comma separated; "
                             "the last value serves the sets after it")
    parser.add_argument("--bursts", type=int, default=SPREAD_BURSTS,
                        help="bursts of scenarios snr_spread, snr_spread_512 and rate5_512")
    parser.add_argument("--dc", type=float, default=0.0,
                        help="DC offset on the ports from the first sample, in LSB, another phase per antenna")
    parser.add_argument("--lanes", type=int, default=384, choices=(96, 192, 384),
                        help="decoder lanes of the build, which set the codeword groups")
    parser.add_argument("--soft-entries", type=int, default=regs.SOFT_ENTRIES,
                        help="soft-buffer entries of the build")
    parser.add_argument("--absent", action="append", type=int, default=[], metavar="SEQ",
                        help="post a burst that is never sent, so that it completes MISSED")
    parser.add_argument("--hold", action="append", type=int, default=[], metavar="SEQ",
                        help="hold the payload from a burst's first beat to its last sample, which overruns the history")
    parser.add_argument("--abort", action="append", default=[], metavar="SEQ:SYMBOL",
                        help="abort a burst in the chain in the middle of one of its data symbols")
    parser.add_argument("--abort-load", action="append", default=[], metavar="SEQ:GROUP",
                        help="abort a burst in the chain while one of its groups loads into the soft buffer; "
                             "the testbench times the abort from the start of that load")
    parser.add_argument("--drop-from", action="append", default=[], metavar="SEQ:GROUP",
                        help="the groups of a held burst from GROUP on load under its drop bit, which the "
                             "testbench checks, and carry random bits that must never reach the entries")
    parser.add_argument("--late", action="append", type=int, default=[], metavar="SEQ",
                        help="post a burst after its window opened, with its burst on the air, so that it completes LATE")
    parser.add_argument("--coef-missing", action="append", type=int, default=[], metavar="SEQ",
                        help="a burst on the air whose coefficient set is never loaded, so that it completes "
                             "COEF_MISSING")
    parser.add_argument("--abort-queue", action="append", type=int, default=[], metavar="SEQ",
                        help="a burst on the air that the testbench aborts in the queue right after its post")
    parser.add_argument("--timeout", action="append", default=[], metavar="SEQ:CYCLES[:GROUPS]",
                        help="a burst ended by the TIMEOUT register while its payload is held; a soft burst's "
                             "first GROUPS groups (all by default) load before the kill and the others do not, "
                             "which the testbench checks")
    parser.add_argument("--reset", type=int, default=None, metavar="SEQ",
                        help="the testbench resets the block inside a data symbol of this burst")
    parser.add_argument("--alone-fails", action="append", type=int, default=[], metavar="SEQ",
                        help="a burst whose own LLRs must fail to decode every codeword, over the LLR spread")
    parser.add_argument("--invert", action="append", default=[], metavar="SEQ:STEP",
                        help="send every STEP-th QAM symbol of each codeword of a burst with its bits complemented")
    parser.add_argument("--wrap-differs", action="append", type=int, default=[], metavar="SEQ",
                        help="a soft burst whose checked payload, converged bits or iters_max would differ, at every "
                             "LLR scale, if the combine wrapped its sums instead of saturating them")
    parser.add_argument("--exact-iters", action="append", type=int, default=[], metavar="SEQ",
                        help="a soft burst whose iteration counts agree over the LLR spread, so that iters_max "
                             "is checked")
    parser.add_argument("--carry", action="append", default=[], metavar="SEQ:FROM:FIRST",
                        help="codeword c of a burst carries the payload of codeword FIRST + c of an earlier "
                             "burst of the same z and kb, for a combine whose groups line up with another "
                             "codeword count")
    parser.add_argument("--dc-residual", type=float, default=None, metavar="DB",
                        help="DC offset on the ports that drifts so that the block's DC average trails it by a "
                             "constant residual DB below the signal RMS, another phase per antenna")
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    bursts, slot_len, detect = plan(opts.scenario, rng, opts.bursts)
    if opts.detect is not None:
        detect = opts.detect
    if opts.scenario == "list":
        slot_len = opts.slot_len
        bursts = listed(opts.desc, opts.guard, slot_len, 25.0, 1000, rng)
    if opts.snr is not None:
        bursts = [(d, off, replace(ch, snr_db=opts.snr)) for d, off, ch in bursts]
    if opts.cfo is not None:
        bursts = [(d, off, replace(ch, cfo=opts.cfo / d.nfft)) for d, off, ch in bursts]
    if opts.doppler is not None:
        bursts = [(d, off, replace(ch, doppler_hz=opts.doppler)) for d, off, ch in bursts]
    for item in opts.burst_snr:
        seq, snr = item.split(":")
        d, off, ch = bursts[int(seq)]
        bursts[int(seq)] = (d, off, replace(ch, snr_db=float(snr)))
    steps = {int(seq): float(db) for seq, db in (item.split(":") for item in opts.step)}
    for seq in opts.undecodable + opts.corrupt:
        d, off, ch = bursts[seq]
        bursts[seq] = (d, off, replace(ch, extra=dict(ch.extra, undecodable=True)))
    for seq in opts.absent:
        d, off, ch = bursts[seq]
        bursts[seq] = (d, None, ch)
    for seq in opts.hold:
        d, off, ch = bursts[seq]
        bursts[seq] = (d, off, replace(ch, extra=dict(ch.extra, hold=True)))
    for seq in opts.late:
        d, off, ch = bursts[seq]
        bursts[seq] = (d, off, replace(ch, extra=dict(ch.extra, late=True)))
    # A set number that no other burst uses and that is never loaded
    for seq in opts.coef_missing:
        d, off, ch = bursts[seq]
        used = {e.coef for n, (e, _, _) in enumerate(bursts) if n not in opts.coef_missing}
        bursts[seq] = (replace(d, coef=max(set(range(16)) - used)), off, ch)
    timeouts, timeout_groups = {}, {}
    for item in opts.timeout:
        seq, cycles, *groups = (int(v) for v in item.split(":"))
        timeouts[seq] = cycles
        if groups:
            timeout_groups[seq] = groups[0]
    inverts = {int(seq): int(step) for seq, step in (item.split(":") for item in opts.invert)}
    for seq in opts.wrap_differs + opts.exact_iters:
        if not bursts[seq][0].soft:
            raise SystemExit(f"burst {seq}: --wrap-differs and --exact-iters need a soft burst")
    without_data = set(opts.late) | set(opts.coef_missing) | set(opts.abort_queue)
    aborts = {int(seq): int(symbol) for seq, symbol in (item.split(":") for item in opts.abort)}
    load_aborts = {int(seq): int(group) for seq, group in (item.split(":") for item in opts.abort_load)}
    drop_from = {int(seq): int(group) for seq, group in (item.split(":") for item in opts.drop_from)}
    for seq, group in load_aborts.items():
        d = bursts[seq][0]
        if not 1 <= group < d.groups(opts.lanes) or seq in aborts:
            raise SystemExit(f"burst {seq}: a kill in the load of group {group} needs a burst with an "
                             f"earlier group and no other abort")
    for seq, cycles in timeouts.items():
        d = bursts[seq][0]
        # The testbench holds the payload from the last sample, so the last codeword must
        # reach into the last data symbol for the kill to find the burst unfinished
        if cycles <= 0 or seq in aborts or seq in load_aborts or seq in opts.hold or seq in without_data or \
                d.ncw * (d.e // d.qm) <= (d.nsym - 1) * d.data_carriers or \
                not 0 <= timeout_groups.get(seq, 0) <= d.groups(opts.lanes):
            raise SystemExit(f"burst {seq}: a timeout needs a burst with data in its last symbol and no "
                             f"other kill, hold or abort")
    if len(without_data) != len(opts.late) + len(opts.coef_missing) + len(opts.abort_queue) or \
            without_data & (set(aborts) | set(load_aborts) | set(opts.hold) | set(opts.absent)):
        raise SystemExit("a burst without data takes exactly one of --late, --coef-missing and --abort-queue")
    for seq, group in drop_from.items():
        d = bursts[seq][0]
        if seq not in opts.hold or not d.soft or not 0 < group < d.groups(opts.lanes):
            raise SystemExit(f"burst {seq}: a drop group needs a held soft burst and a group after its first")
    for d, _, _ in bursts:
        if not regs.soft_legal(d, opts.lanes, opts.soft_entries):
            raise SystemExit(f"soft fields refused on this build: {regs.SOFT_NAMES[d.soft]} sbuf={d.sbuf} "
                             f"with {d.groups(opts.lanes)} groups")

    # A combine carries the codewords of the latest earlier burst with soft on that names
    # the same entries with the same z, kb and ncw, and any other burst new ones
    source = {}
    for index, (d, _, _) in enumerate(bursts):
        if d.soft != regs.SOFT_COMBINE:
            continue
        for k in range(index - 1, -1, -1):
            e = bursts[k][0]
            if e.soft and (e.sbuf, e.z, e.kb, e.ncw) == (d.sbuf, d.z, d.kb, d.ncw):
                source[index] = source.get(k, k)
                break
    carry = {}
    for item in opts.carry:
        seq, origin, shift = (int(v) for v in item.split(":"))
        d, e = bursts[seq][0], bursts[origin][0] if 0 <= origin < seq else None
        if e is None or seq in source or (d.z, d.kb) != (e.z, e.kb) or shift < 0 or shift + d.ncw > e.ncw:
            raise SystemExit(f"burst {seq}: a carry needs an earlier burst of its z and kb with codewords "
                             f"{shift} to {shift + d.ncw - 1}, and no retransmission of its own")
        carry[seq] = (origin, shift)
    nant = opts.nant
    every = (1 << nant) - 1
    bursts = [(d if d.ant != 0b11 or nant == 2 else replace(d, ant=every), off, ch) for d, off, ch in bursts]
    first_slot = min(d.slot for d, _, _ in bursts)
    nfft = bursts[0][0].nfft
    lead = LEAD + (DC_SETTLE if opts.dc else 0)
    lookaheads = [int(v) for v in opts.lookahead.split(",")]
    assert all(0 <= v <= 3 for v in lookaheads), "lookahead is 0 to 3"

    # tx stream, one channel per burst
    spans = []
    for d, off, ch in bursts:
        window = lead + (d.slot - first_slot) * slot_len
        start = None if off is None else window + off
        spans.append((window, start))
    length = max(w + d.win + (d.nsym + 1) * (d.nfft + d.cp_len) for (d, _, _), (w, _) in zip(bursts, spans))
    length += 2 * (nfft + nfft // 8)
    rx_streams = np.zeros((nant, length), dtype=complex)
    sigma2 = np.full(length, 10 ** (-bursts[0][2].snr_db / 10))
    sent = []
    blocks = []
    for index, ((d, off, ch), (window, start)) in enumerate(zip(bursts, spans)):
        x = np.zeros(length, dtype=complex)
        b = None
        first = source.get(index)
        payload = None if first is None else [info[:-16] for info in blocks[first].info]
        if index in carry:
            origin, shift = carry[index]
            payload = [info[:-16] for info in blocks[origin].info[shift:shift + d.ncw]]
        blocks.append(tx.burst(d, payload=payload, seed=opts.seed * 1000 + index))
        if start is not None:
            b = blocks[-1]
            if index in inverts:
                b = inverted(b, d, inverts[index])
            if index in opts.corrupt or index in drop_from:
                # Random bits at full power are no codeword, so the decoder runs to its cap
                # while sync, pilots and the noise estimate see an ordinary burst. A held
                # burst sends them from its drop group on.
                garble = np.random.default_rng(opts.seed * 1000 + 500 + index)
                data = b.data_symbols.copy()
                first_cw = sum(soft.group_sizes(d.ncw, d.z, opts.lanes)[:drop_from.get(index, 0)])
                first_symbol = first_cw * (d.e // d.qm)
                count = d.ncw * (d.e // d.qm) - first_symbol
                data[first_symbol:first_symbol + count] = tx.qam_map(garble.integers(0, 2, count * d.qm), d.qm)
                grid = b.grid.copy()
                pos = 0
                for n in range(d.nsym):
                    mask = tx.pilot_mask(d.nfft, n)
                    grid[n, ~mask] = data[pos:pos + (~mask).sum()]
                    pos += (~mask).sum()
                parts = [tx.ofdm_symbol(tx.preamble_carriers(d.nfft), d.nfft, d.cp_len)]
                parts += [tx.ofdm_symbol(grid[n], d.nfft, d.cp_len) for n in range(d.nsym)]
                b = replace(b, samples=np.concatenate(parts), grid=grid, data_symbols=data)
            x[start:start + b.samples.size] = b.samples
            if index in steps:
                # The FFT's scale follows the preamble, so a later step drives the data
                # symbols into saturation, as an interferer starting in mid-burst would. It
                # waits for data symbol 2, because the preamble search runs up to N + CP
                # positions past the plateau and would follow a stronger correlation there.
                first = start + 3 * (d.nfft + d.cp_len)
                x[first:start + b.samples.size] *= 10 ** (steps[index] / 20)
            sigma2[start:] = 10 ** (-ch.snr_db / 10)
        _, info = channel.apply(x, ch, nant, d.nfft)
        rx_streams += info["clean"]
        sent.append((b, info))

    # the noise level follows each burst from its first sample on
    noise = rng.normal(size=(2, nant, length))
    rx_streams += (noise[0] + 1j * noise[1]) * np.sqrt(sigma2 / 2)[None, :]

    gain = tx.gain_for_rms(opts.rms, nfft)
    i_part, q_part = tx.quantize(rx_streams, gain)
    received = (i_part + 1j * q_part.astype(float))
    phase = np.exp(2j * np.pi * (np.arange(nant) / nant + 0.1))
    if opts.dc:
        # The ports carry the offset, and the model's receiver sees the stream without it, as
        # the block does once its average has settled
        i_part, q_part = tx.quantize(rx_streams + (opts.dc / gain * phase)[:, None], gain)
    drift = None
    if opts.dc_residual is not None:
        # The offset starts at the residual and rises by 1/4096 of it per sample. The DC
        # average starts from zero at reset, so it trails the offset by exactly the residual
        # from the first sample on, and no settling time is needed.
        level = opts.rms * 10 ** (-opts.dc_residual / 20)
        drift = level * (1 + np.arange(length) / 4096)[None, :] * phase[:, None]
        i_part, q_part = tx.quantize(rx_streams + (opts.dc * phase)[:, None] / gain + drift / gain, gain)
        received = measure.dc_removed(i_part + 1j * q_part.astype(float))
        residual = measure.dc_removed(drift)
    words = tx.sample_words(i_part, q_part)
    ports = i_part + 1j * q_part.astype(float)
    for a in range(nant):
        np.savetxt(os.path.join(opts.out, f"ant{a}.hex"), words[a], fmt="%08x")

    marks = list(range(lead, length, slot_len))
    with open(os.path.join(opts.out, "marks.txt"), "w") as f:
        for n, m in enumerate(marks):
            f.write(f"{m} {first_slot + n}\n")

    with open(os.path.join(opts.out, "desc.hex"), "w") as f:
        for d, _, _ in bursts:
            f.write(" ".join(f"{w:08x}" for w in regs.desc_words(d)) + "\n")

    # one coefficient set per set number, from the first burst that uses it
    sets = {}
    for seq, (d, _, ch) in enumerate(bursts):
        if d.coef in sets or seq in opts.coef_missing:
            continue
        back = min(opts.backoff, d.cp_len)
        delays, power = wiener.delay_window(d.cp_len, back)
        lookahead = lookaheads[min(len(sets), len(lookaheads) - 1)]
        t_taps, f_taps = wiener.coefficients(delays, power, ch.doppler_hz, ch.snr_db, d.nfft,
                                             d.cp_len, lookahead, back)
        coef_words = wiener.to_words(t_taps, f_taps)
        np.savetxt(os.path.join(opts.out, f"coef_{d.coef}.hex"), coef_words, fmt="%08x")
        sets[d.coef] = {"bank": len(sets) % 2, "lookahead": lookahead,
                        "clipped": wiener.saturated(t_taps, f_taps), "words": coef_words}

    payload_lines, cpl_lines, iters_lines, summary_bursts, evm_lines = [], [], [], [], []
    chain = None
    if any(d.soft for d, _, _ in bursts) or load_aborts:
        if opts.no_check:
            raise SystemExit("soft combining needs the model's receiver")
        chain = SoftChain(opts.soft_entries, opts.lanes, opts.llr_w,
                          overruns=any(ch.extra.get("hold") for _, _, ch in bursts), fault=bool(drop_from),
                          wrap=bool(opts.wrap_differs))
    # Entries that the random groups of a held burst would spoil, and the codewords checked
    # through them since
    spoiled = set()
    spoil_checked = 0
    for seq, ((d, off, ch), (window, start), (b, info)) in enumerate(zip(bursts, spans, sent)):
        entry = {"seq": seq, "descriptor": d.as_dict(), "window_start": window,
                 "preamble_start": start, "snr_db": ch.snr_db, "cfo": ch.cfo,
                 "channel": ("rayleigh" if ch.rayleigh else "fade" if ch.fade_antenna >= 0
                             else "cfo" if ch.cfo else "awgn")}
        if source.get(seq) is not None:
            entry["retransmits"] = source[seq]
        if seq in carry:
            entry["carries"] = {"burst": carry[seq][0], "first_codeword": carry[seq][1]}
        # A store header clears its entries whatever becomes of the burst
        if chain is not None and (b is None or seq in opts.expect_missed or seq in without_data):
            chain.header(d)
        if b is None:
            cpl_lines.append(f"{seq} {regs.MISSED} {regs.FLAG_MISSED} 0 0 0 -1 0 -1 0 0 0 0")
            iters_lines.append(f"{seq} 0")
            entry["status"] = "MISSED"
            summary_bursts.append(entry)
            continue
        if seq in opts.expect_missed:
            # On the air but below the DETECT limits. The plan gets no timing for it, because
            # the block never learns its samples, and the model's detector must miss it too.
            if not opts.no_check:
                ants = [a for a in range(nant) if d.ant >> a & 1]
                found = rx.detect(received[ants], d, window, threshold=detect & 0xFFFF,
                                  min_power=detect >> 16)
                if found is not None:
                    raise SystemExit(f"burst {seq}: the model's detector found it at {found.start}")
            cpl_lines.append(f"{seq} {regs.MISSED} {regs.FLAG_MISSED} 0 0 0 -1 0 -1 0 0 0 0")
            iters_lines.append(f"{seq} 0")
            entry.update({"status": "MISSED", "preamble_start": None, "sent_start": start})
            summary_bursts.append(entry)
            continue
        if ch.extra.get("late"):
            # Posted once its window has opened, between the window start and the preamble, so
            # the block must not look at the burst. Without pilots snr_db reads 0.
            post_at = window + max(1, off // 2)
            cpl_lines.append(f"{seq} {regs.LATE} {regs.FLAG_LATE} 0 0 0 0 0 -1 0 0 0 0")
            iters_lines.append(f"{seq} 0")
            entry.update({"status": "LATE", "post_at": post_at})
            summary_bursts.append(entry)
            continue
        if seq in opts.coef_missing or seq in opts.abort_queue:
            # On the air, but the block reads none of its samples
            if seq in opts.coef_missing:
                status, flag = regs.COEF_MISSING, regs.FLAG_COEF
            else:
                status, flag = regs.ABORTED, regs.FLAG_ABORTED
                entry["abort_queue"] = True
            cpl_lines.append(f"{seq} {status} {flag} 0 0 0 -1 0 -1 0 0 0 0")
            iters_lines.append(f"{seq} 0")
            entry.update({"status": regs.STATUS_NAMES[status], "preamble_start": None, "sent_start": start})
            summary_bursts.append(entry)
            continue
        hold = bool(ch.extra.get("hold"))

        # measurements the completion must report
        ants = [a for a in range(nant) if d.ant >> a & 1]
        last_sample = start + b.samples.size - 1
        mid = [start + (n + 1) * (d.nfft + d.cp_len) + d.cp_len + d.nfft // 2 for n in range(d.nsym)]
        sig = []
        for n, t in enumerate(mid):
            h = channel.frequency_response(ch, info["gains"], d.nfft, min(t, length - 1))
            sig.append(np.abs(h[ants][:, tx.pilot_mask(d.nfft, n)]) ** 2)
        snr_true = 10 * np.log10(np.mean(np.concatenate([s.reshape(-1) for s in sig])) / info["sigma2"])
        # Leakage of the preamble's even bins into its empty odd bins (Doppler, sampling
        # offset), measured on the noise-free waveform. The specification's SNR bound
        # holds where it stays 12 dB below the noise.
        t0 = start + d.cp_len - min(opts.backoff, d.cp_len)
        # The CFO is taken out first, as the block's feeders remove it before the
        # transform, so a burst's offset alone never moves it off the true SNR
        clean = info["clean"][:, t0:t0 + d.nfft]
        clean = clean * np.exp(-2j * np.pi * ch.cfo * np.arange(t0, t0 + d.nfft))[None, :]
        clean = np.fft.fft(clean, axis=1) / np.sqrt(d.nfft)
        empty = rx.preamble_empty(d.nfft)
        leak = float(np.mean(np.abs(clean[:, tx.carrier_bins(d.nfft)[empty] % d.nfft]) ** 2))
        snr_claim = 0 <= ch.snr_db <= 30 and leak <= info["sigma2"] * 10 ** -1.2
        cfo_field = regs.cfo_field(ch.cfo)
        dc_entry = {}
        if drift is not None:
            dc_entry = dc_residual_figures(residual[ants], info["clean"][ants] * gain, d, start, ch.cfo,
                                           opts.backoff, info["sigma2"] * gain ** 2)
            print(f"burst {seq}: DC residual {dc_entry['preamble_db']:.2f} dB below the signal at the "
                  f"preamble, {min(dc_entry['data_db']):.2f} to {max(dc_entry['data_db']):.2f} dB over the "
                  f"data; on the noise bins it reads the SNR {dc_entry['snr_low_db']:.2f} dB low, "
                  f"{dc_entry['snr_low_all_db']:.2f} dB with bins -3 to 3 kept")
            levels = [dc_entry["preamble_db"]] + dc_entry["data_db"]
            if not all(abs(v - opts.dc_residual) <= 1.0 for v in levels):
                raise SystemExit(f"burst {seq}: DC residual outside {opts.dc_residual:g} dB +-1 dB: {levels}")
        # a fading path turns by up to the Doppler frequency, which adds to the offset seen
        cfo_tol = int(np.ceil((0.005 / d.nfft + ch.doppler_hz / channel.SAMPLE_RATE) * 2 ** 24))

        # the model's own receiver confirms the burst is decodable
        model = {}
        if not opts.no_check:
            t_taps, f_taps = wiener.from_words(sets[d.coef]["words"])
            out = rx.receive(received[ants], d, t_taps, f_taps, sets[d.coef]["lookahead"],
                             window_start=window, backoff=opts.backoff,
                             threshold=detect & 0xFFFF, min_power=detect >> 16, llr_w=opts.llr_w)
            if out["detected"]:
                model = {"start": int(out["start"]), "cfo": regs.cfo_field(out["cfo"]),
                         "evm_db": round(float(rx.evm_db(out["equalized"], b.data_symbols)), 2),
                         "snr_db": round(float(out["result"].snr_db), 2),
                         "float_ok": [bool(np.array_equal(h[:d.kb * d.z], i)) for (h, _, _), i
                                      in zip(out["float"], b.info)],
                         "fixed_ok": [bool(np.array_equal(h[:d.kb * d.z], i)) for (h, _, _), i
                                      in zip(out["fixed"], b.info)],
                         "fixed_iters": [int(c) for _, c, _ in out["fixed"]],
                         "fixed_converged": [bool(v) for _, _, v in out["fixed"]],
                         "converged_known": converged_known(out, d)}
            else:
                model = {"start": None}
            decoded = all(model.get("fixed_ok", [False]))
            if model.get("start") not in timing_points(ch, info["gains"], start, d) or \
                    decoded == bool(ch.extra.get("undecodable") or seq in inverts):
                print(f"warning: model receiver did not behave as planned on burst {seq}: {model}")
            if "evm_db" in model and not hold and seq not in aborts and seq not in load_aborts and \
                    seq not in timeouts:
                evm_lines.append(f"burst {seq} {b.data_symbols.size} {int(round(model['evm_db'] * 100))} "
                                 f"{int(round(ch.extra.get('evm_tol', -0.01) * 100))}")
                ref_re = np.round(b.data_symbols.real * EVM_SCALE).astype(np.int64).tolist()
                ref_im = np.round(b.data_symbols.imag * EVM_SCALE).astype(np.int64).tolist()
                evm_lines += [f"{re} {im}" for re, im in zip(ref_re, ref_im)]
            if seq in opts.corrupt and any(model.get("fixed_converged", [True])):
                raise SystemExit(f"burst {seq}: a corrupted codeword converged in the model")

        if seq in opts.alone_fails:
            layers = ldpc.layers_run(d.z, d.kb, d.e)
            for c in range(d.ncw):
                stream = rx.codeword_llrs(out["llr"], d, c)
                for db in (-SOFT_SPREAD_DB, 0.0, SOFT_SPREAD_DB):
                    hard, _, conv = rx.decode_codeword(stream, d, layers, 2.0 * 10 ** (db / 20), opts.llr_w)
                    if conv or np.array_equal(hard[:d.kb * d.z], b.info[c]):
                        raise SystemExit(f"burst {seq} codeword {c} decodes alone at {ch.snr_db} dB "
                                         f"(LLRs {db:+.1f} dB)")
            print(f"burst {seq}: no codeword decodes from its own LLRs")

        # Soft bursts are decoded from the entries as the specification combines them
        soft_flags, soft_codes, abort_at, soft_iters = 0, None, None, -1
        if seq in aborts:
            abort_at = start + (aborts[seq] + 1) * (d.nfft + d.cp_len) + (d.nfft + d.cp_len) // 2
            entry["abort_at"] = abort_at
        if seq in load_aborts:
            entry["abort_load"] = load_aborts[seq]
        if seq in drop_from:
            entry["drop_from"] = drop_from[seq]
        if d.soft:
            if not model.get("start"):
                raise SystemExit(f"burst {seq}: soft burst not found by the model's receiver")
            loaded = None
            if seq in aborts:
                loaded = groups_before(d, opts.lanes, sets[d.coef]["lookahead"], aborts[seq])
            if seq in load_aborts:
                loaded = load_aborts[seq]
            if seq in timeout_groups:
                loaded = timeout_groups[seq]
            if d.soft == regs.SOFT_STORE:
                spoiled -= set(range(d.sbuf, d.sbuf + d.groups(opts.lanes)))
            decodes, soft_flags = chain.burst(d, out["llr"], loaded, drop=hold, cut=seq in load_aborts,
                                              drop_from=drop_from.get(seq))
            faults = chain.faults
            soft_codes = [soft_check(decodes[c], b.info[c]) if decodes[c] else (0, 0, 0) for c in range(d.ncw)]
            # A codeword decoded from a spoiled entry must decode here and fail if the held
            # burst's random groups had been written back
            first = 0
            for j, size in enumerate(soft.group_sizes(d.ncw, d.z, opts.lanes)):
                if d.soft == regs.SOFT_COMBINE and d.sbuf + j in spoiled and seq not in drop_from:
                    for c in range(first, first + size):
                        wrong = all(not conv and not np.array_equal(hard[:b.info[c].size], b.info[c])
                                    for hard, _, conv in faults[c])
                        if soft_codes[c][0] != 1 or not faults[c] or not wrong:
                            raise SystemExit(f"burst {seq} codeword {c}: check code {soft_codes[c][0]}, and the "
                                             f"write-back of the held burst's random groups would "
                                             f"{'not ' if not wrong else ''}spoil it")
                        spoil_checked += 1
                first += size
            if seq in drop_from:
                spoiled |= set(range(d.sbuf + drop_from[seq], d.sbuf + d.groups(opts.lanes)))
            if seq in opts.corrupt and any(conv for runs in decodes for _, _, conv in runs):
                raise SystemExit(f"burst {seq}: a corrupted codeword converged in the model after combining")
            model["soft"] = {"mode": regs.SOFT_NAMES[d.soft], "sbuf": d.sbuf, "flags": soft_flags,
                             "groups_loaded": loaded, "checks": [code for code, _, _ in soft_codes],
                             "iters": [[count for _, count, _ in runs] for runs in decodes],
                             "saturated": list(chain.clipped_each)}
            if seq in opts.exact_iters:
                counts = {count for runs in decodes for _, count, _ in runs}
                if any(len({count for _, count, _ in runs}) != 1 for runs in decodes) or not all(decodes):
                    raise SystemExit(f"burst {seq}: iteration counts depend on the LLR scale: "
                                     f"{model['soft']['iters']}")
                soft_iters = max(counts)
                model["soft"]["iters_max"] = soft_iters
            if seq in opts.wrap_differs:
                outcome = wrap_outcome(chain.wrapped, soft_codes, b.info)
                expected_max = model["soft"].get("iters_max")
                for k, (changed, wrap_max) in enumerate(outcome):
                    print(f"burst {seq}: with a wrapping add and LLRs {(k - 1) * SOFT_SPREAD_DB:+.1f} dB, "
                          f"codewords {changed or 'none'} would fail their payload or converged check, "
                          f"iters_max {wrap_max} against {'unchecked' if expected_max is None else expected_max}")
                if not all(changed or (expected_max is not None and wrap_max != expected_max)
                           for changed, wrap_max in outcome):
                    raise SystemExit(f"burst {seq}: a wrapping add would pass the checks at some LLR scale")
                model["soft"]["wrap"] = [{"changed": changed, "iters_max": wrap_max}
                                         for changed, wrap_max in outcome]
            if d.soft == regs.SOFT_COMBINE:
                print(f"burst {seq}: sums saturated per codeword: " + " ".join(str(n) for n in chain.clipped_each))
            print(f"burst {seq}: {regs.SOFT_NAMES[d.soft]} into entries {d.sbuf} to "
                  f"{d.sbuf + d.groups(opts.lanes) - 1}, flags 0x{soft_flags:02x}, "
                  f"{chain.clipped} sums saturated at {opts.llr_w} bits, check codes "
                  + " ".join(str(code) for code, _, _ in soft_codes))
        elif seq in load_aborts:
            # With soft off the groups still load through the soft buffer, so the model
            # runs the loads before the kill and the cut one, which must leave every
            # entry as it was and set neither soft flag
            if not model.get("start"):
                raise SystemExit(f"burst {seq}: burst killed in its load not found by the model's receiver")
            before = chain.snapshot()
            _, soft_flags = chain.burst(d, out["llr"], load_aborts[seq], cut=True)
            if soft_flags or chain.snapshot() != before:
                raise SystemExit(f"burst {seq}: a kill in the load of a burst with soft off changed the entries "
                                 f"or set soft flags 0x{soft_flags:02x}")
            model["soft"] = {"mode": regs.SOFT_NAMES[d.soft], "sbuf": d.sbuf, "flags": soft_flags,
                             "groups_loaded": load_aborts[seq], "entries_unchanged": True}
            print(f"burst {seq}: soft off, killed in the load of group {load_aborts[seq]}, entries unchanged, "
                  f"flags 0x{soft_flags:02x}")
        if chain is not None and seq == opts.reset:
            chain.reset()
            spoiled.clear()

        # data of an undecodable codeword is unknown, so only its framing is checked
        # and a held burst loses samples, so only its framing is checked as well
        check = 0 if ch.extra.get("undecodable") or hold else 1
        # The model's decoder tells whether a codeword meets the convergence rule. Where
        # that depends on the exact LLRs (check 2) the testbench leaves the bit unchecked.
        converged = model.get("fixed_converged", [True] * d.ncw)
        known = model.get("converged_known", [True] * d.ncw)
        for c, payload in enumerate(b.payloads):
            user = regs.tuser(seq, d.slot, c, c == d.ncw - 1, check, check and converged[c])
            check_code = check if known[c] else 2 * check
            if soft_codes is not None and check:
                check_code, crc_ok, conv = soft_codes[c]
                user = regs.tuser(seq, d.slot, c, c == d.ncw - 1, crc_ok, conv)
            # A corrupted codeword never converges and its CRC fails but for a 2^-16
            # chance, so its flags are checked (3) but not its data
            if seq in opts.corrupt:
                check_code = 3
            for tuser_value, keep, last, data in beats(payload, user):
                payload_lines.append(f"{seq} {c} {check_code} {tuser_value:010x} {keep:04x} {last} {data:032x}")
        iters_lines.append(f"{seq} {d.iters if seq in opts.corrupt else soft_iters}")
        # A tolerance of -1 leaves the field unchecked. The CFO bound holds from 10 dB and
        # the SNR bound from 0 to 30 dB where the preamble's leakage stays 12 dB below the
        # noise, and there the true SNR is expected. Beyond the leakage limit the block
        # must still agree with the floating-point receiver on the same waveform.
        if ch.extra.get("spread") and not opts.no_check:
            # At 0 dB the model's coarse peak now and then lands just ahead of the plateau and
            # its fine timing misses the burst, which the block finds by its own rule. Such a
            # burst is held to the floating-point report at the true start and CFO.
            if np.isfinite(model.get("snr_db", np.nan)):
                snr_expected = model["snr_db"]
            else:
                symbols = rx.fft_symbols(received[ants], d, start, ch.cfo, opts.backoff)
                snr_expected = rx.estimate(symbols, d, t_taps, f_taps, sets[d.coef]["lookahead"]).snr_db
                model["snr_db_true_start"] = round(float(snr_expected), 2)
            snr_tol = 16
        elif snr_claim:
            snr_expected, snr_tol = snr_true, 16
        elif np.isfinite(model.get("snr_db", np.nan)) and 0 <= ch.snr_db <= 30:
            snr_expected, snr_tol = model["snr_db"], 16
        else:
            snr_expected, snr_tol = snr_true, -1
        if seq in steps:
            # The pilots carry the step, which the channel's SNR leaves out
            snr_tol = -1
        cfo_tol = cfo_tol if ch.snr_db >= 10 else -1
        # The block is not held to a CFO bound that the floating-point receiver misses on
        # the same waveform; model_scenarios reports such a miss on the model.
        cfo_check = cfo_tol
        if cfo_tol >= 0 and "cfo" in model and abs(model["cfo"] - cfo_field) > cfo_tol:
            cfo_check = -1
        crc_pass = d.ncw if check else 0
        if soft_codes is not None and check and any(code != 1 for code, _, _ in soft_codes):
            crc_pass = -1
        status, flags = regs.OK, 0

        # noise and sat_count at the block's FFT scale, over every start the timing rule allows
        ranges = (-1, -1, -1, -1)
        if model.get("start") is not None:
            starts = timing_points(ch, info["gains"], start, d)
            ranges = measure.fields(ports[ants], d, starts, out["cfo"], opts.backoff)
        if hold:
            # Every packet is delivered. crc_pass is counted from the packets with crc_ok, and
            # the pilots of the lost samples leave snr_db unknown, but the CFO comes from the
            # preamble, which is taken before the hold. Lost samples leave sat_count unknown.
            status, flags, crc_pass, snr_tol = regs.DROP, regs.FLAG_DROP, -1, -1
            ranges = (-1, -1, -1, -1)
        cw_done = d.ncw
        if abort_at is not None or seq in load_aborts:
            # Packets, crc_pass, cw_done and the estimates depend on where the kill lands
            status, flags, crc_pass, cw_done, snr_tol, cfo_check = regs.ABORTED, regs.FLAG_ABORTED, -1, -1, -1, -1
            iters_lines[-1] = f"{seq} -1"
        elif seq in timeouts:
            status, flags, crc_pass, cw_done, snr_tol, cfo_check = (regs.TIMEOUT_STATUS, regs.FLAG_TIMEOUT,
                                                                    -1, -1, -1, -1)
            iters_lines[-1] = f"{seq} -1"
            entry["timeout_cycles"] = timeouts[seq]
            if seq in timeout_groups:
                entry["timeout_groups"] = timeout_groups[seq]
        flags |= soft_flags
        cpl_lines.append(f"{seq} {status} {flags} {crc_pass} {cw_done} {int(round(snr_expected * 16))} "
                         f"{snr_tol} {cfo_field} {cfo_check} " + " ".join(str(v) for v in ranges))
        entry.update({"status": regs.STATUS_NAMES[status], "hold": hold, "last_sample": last_sample,
                      "snr_true_db": round(snr_true, 2), "snr_claim": snr_claim,
                      "leak_db": round(10 * np.log10(max(leak, 1e-30) / info["sigma2"]), 1),
                      "cfo_field": cfo_field, "cfo_tol": cfo_tol, "snr_tol": snr_tol / 16,
                      "noise_range": ranges[:2], "sat_range": ranges[2:],
                      "undecodable": not check, "spread": bool(ch.extra.get("spread")),
                      "model": model})
        if dc_entry:
            entry["dc_residual"] = dc_entry
        summary_bursts.append(entry)

    if drop_from:
        if not spoil_checked:
            raise SystemExit("no combine after the held burst decodes from the entries of its random groups")
        print(f"{spoil_checked} codewords decode from the entries of the held burst's random groups, and none "
              f"would with those groups written back")

    with open(os.path.join(opts.out, "payload.txt"), "w") as f:
        f.write("\n".join(payload_lines) + ("\n" if payload_lines else ""))
    with open(os.path.join(opts.out, "cpl.txt"), "w") as f:
        f.write("\n".join(cpl_lines) + "\n")
    with open(os.path.join(opts.out, "evm.txt"), "w") as f:
        f.write("\n".join(evm_lines) + ("\n" if evm_lines else ""))
    # iters_max of each burst where the model knows it, -1 elsewhere
    with open(os.path.join(opts.out, "iters.txt"), "w") as f:
        f.write("\n".join(iters_lines) + "\n")
    summary = {"scenario": opts.scenario, "seed": opts.seed, "antennas": nant, "samples": length,
               "slot_len": slot_len, "first_slot": first_slot, "first_mark": lead, "rms": opts.rms,
               "dc": opts.dc, "dc_residual": opts.dc_residual,
               "backoff": opts.backoff, "detect": detect,
               "coef_sets": {str(k): {x: v for x, v in s.items() if x != "words"}
                             for k, s in sets.items()},
               "bursts": summary_bursts}
    if opts.reset is not None:
        summary["reset_burst"] = opts.reset
    spread = [e for e in summary_bursts if e.get("spread")]
    if spread:
        # the specification's standard deviation for this format at 0 dB, and the range of
        # the sample standard deviation over these bursts
        d = bursts[0][0]
        antennas = bin(d.ant).count("1")
        table = measure.SNR_SPREAD_DB[(antennas, d.nfft)][int(round(bursts[0][2].snr_db))]
        low, high = measure.spread_bounds(table, len(spread))
        model_spread = np.std([e["model"].get("snr_db", e["model"].get("snr_db_true_start")) - e["snr_true_db"]
                               for e in spread], ddof=1)
        summary["snr_spread"] = {"table_db": table, "low_db": low, "high_db": high,
                                 "model_db": round(float(model_spread), 3)}
    with open(os.path.join(opts.out, "summary.json"), "w") as f:
        json.dump(summary, f, indent=1)
    print(json.dumps(summary["bursts"], default=str)[:2000])
    return 0


if __name__ == "__main__":
    sys.exit(main())
