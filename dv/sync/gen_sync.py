#!/usr/bin/env python3
"""Preamble scenarios for the ssn_sync testbench, written from the interface specification."""

import argparse
import os
import pathlib

import numpy as np

SLOT_LEN = 3000
CYCLES_PER_SAMPLE = 575.0 / 30.72


def sequence(first, length):
    c = list(first)
    while len(c) < length:
        n = len(c) - 9
        c.append(c[n + 4] ^ c[n])
    return np.array(c[:length], dtype=int)


def used_bins(nfft):
    half = (840 if nfft == 1024 else 420) // 2
    return [b for b in range(-half, half + 1) if b != 0]


def preamble_useful(nfft):
    bins = [b for b in used_bins(nfft) if b % 2 == 0]
    c = sequence([1] * 9, 2 * len(bins))
    spectrum = np.zeros(nfft, dtype=complex)
    for m, b in enumerate(bins):
        spectrum[b % nfft] = (1 - 2 * c[2 * m]) + 1j * (1 - 2 * c[2 * m + 1])
    return np.fft.ifft(spectrum)


def data_useful(nfft, rng):
    spectrum = np.zeros(nfft, dtype=complex)
    for b in used_bins(nfft):
        spectrum[b % nfft] = rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])
    return np.fft.ifft(spectrum)


def with_cp(useful, cp):
    return np.concatenate([useful[-cp:], useful])


def cp_len(nfft, cp_code):
    return nfft >> (4 - cp_code) if cp_code < 2 else nfft >> 2


def cfo_tolerance(nfft, snr_db, active):
    """0.005 subcarrier, or four standard deviations of the half-preamble estimator when larger."""
    snr = 10 ** (snr_db / 10)
    sigma = np.sqrt((1 / snr + 1 / (2 * snr ** 2)) / (np.pi ** 2 * nfft / 2 * active))
    return max(0.005, 4 * sigma)


def scale_stages(r_max, nfft):
    t = 0
    while t < int(np.log2(nfft)) and r_max > 840 * 2 ** 15 * 4 ** t:
        t += 1
    return t


class Stream:
    """Sample sets with count, slot and sample in slot, restarted by a reset."""

    def __init__(self, nant, rng, noise_rms):
        self.nant = nant
        self.rng = rng
        self.noise_rms = noise_rms
        self.lines = []
        self.count = 0

    def grow(self, total):
        """Append noise up to the given count in the current epoch, returns the start index."""
        first = len(self.lines)
        for _ in range(total - self.count):
            self.lines.append(["S", self.count, self.count // SLOT_LEN, self.count % SLOT_LEN,
                               np.zeros(self.nant, dtype=complex)])
            self.count += 1
        return first

    def index_of(self, count):
        for n in range(len(self.lines) - 1, -1, -1):
            line = self.lines[n]
            if line[0] == "S" and line[1] == count:
                return n
        raise KeyError(count)

    def reset(self, cycles):
        self.lines.append(["R", cycles])
        self.count = 0
        return len(self.lines) - 1

    def add(self, count, waveform):
        base = self.index_of(count)
        for k in range(waveform.shape[1]):
            self.lines[base + k][4] = self.lines[base + k][4] + waveform[:, k]

    def finish(self):
        out = []
        for line in self.lines:
            if line[0] == "R":
                out.append(f"1 {line[1]} 0 0" + " 0 0" * self.nant)
                continue
            values = line[4] + (self.rng.normal(size=self.nant) + 1j * self.rng.normal(size=self.nant)) \
                * self.noise_rms / np.sqrt(2)
            parts = [f"0 {line[1]} {line[2]} {line[3]}"]
            for v in values:
                i = int(np.clip(np.round(v.real), -32768, 32767))
                q = int(np.clip(np.round(v.imag), -32768, 32767))
                parts.append(f"{i} {q}")
            out.append(" ".join(parts))
        return out


def burst_waveform(nfft, cp, nsym_sent, rms, cfo_sc, first_count, channel, mask, nant, rng):
    pre = preamble_useful(nfft)
    pre = pre / np.sqrt(np.mean(np.abs(pre) ** 2)) * rms
    parts = [with_cp(pre, cp)]
    for _ in range(nsym_sent):
        d = data_useful(nfft, rng)
        parts.append(with_cp(d / np.sqrt(np.mean(np.abs(d) ** 2)) * rms, cp))
    x = np.concatenate(parts)
    tail = max(16, max(delay for delay, _ in channel) + 1)
    out = np.zeros((nant, len(x) + tail), dtype=complex)
    t = first_count + np.arange(out.shape[1])
    for a in range(nant):
        if not (mask >> a) & 1:
            continue
        y = np.zeros(out.shape[1], dtype=complex)
        for delay, gain in channel:
            phase = np.exp(1j * rng.uniform(0, 2 * np.pi))
            y[delay:delay + len(x)] += gain * phase * x
        out[a] = y * np.exp(2j * np.pi * cfo_sc / nfft * t)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nant", type=int, default=2)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SSN_SEED", "1")))
    parser.add_argument("--scenario", choices=["base", "multipath"], default="base")
    parser.add_argument("--out", default=os.environ.get("SSN_RUN_DIR", "."))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    nant = args.nant
    noise_rms = 60.0
    stream = Stream(nant, rng, noise_rms)
    descs = []
    seq = [0]

    def rms_for(stages, nfft):
        lag = nfft // 2
        return np.sqrt(840 * 2 ** 15 * 4 ** (stages - 0.5) / lag)

    def post(slot, win, ant, nfft, cp_code, nsym, post_index, expect, aborted=0, bind_ok=1,
             bank=0, coef=None, threshold=0x8000, kill=-1):
        descs.append(dict(kill=kill, threshold=threshold, seq=seq[0] & 255, slot=slot, win=win, ant=ant, nfft=nfft, cp=cp_code,
                          nsym=nsym, coef=seq[0] % 16 if coef is None else coef, aborted=aborted,
                          bind_ok=bind_ok, bank=bank, post_index=post_index, **expect))
        seq[0] += 1

    def found(slot, offset, win, ant, nfft, cp_code, cfo_sc, snr_db, stages, post_index,
                            channel=((0, 1.0),), start_tol=1, bank=0, threshold=0x8000):
        cp = cp_len(nfft, cp_code)
        w0 = slot * SLOT_LEN
        start = w0 + offset
        stream.grow(start + 3 * (nfft + cp) + 600)
        gain = sum(g ** 2 for _, g in channel)
        rms = rms_for(stages, nfft) / np.sqrt(gain + 10 ** (-snr_db / 10))
        sigma = rms / 10 ** (snr_db / 20)
        wave = burst_waveform(nfft, cp, 1, rms, cfo_sc, start, channel, ant, nant, rng)
        noise = (rng.normal(size=wave.shape) + 1j * rng.normal(size=wave.shape)) * \
            np.sqrt(max(sigma ** 2 - noise_rms ** 2, 0) / 2)
        for a in range(nant):
            if not (ant >> a) & 1:
                noise[a] = 0
        stream.add(start, wave + noise)
        active = bin(ant).count("1")
        lag = nfft // 2
        gain = sum(g ** 2 for _, g in channel)
        r_max = (rms ** 2 * gain + sigma ** 2) * lag
        expect = dict(flags=0, start=start, start_tol=start_tol,
                      cfo=int(round(cfo_sc * 2 ** 24 / nfft)),
                      cfo_tol=int(round(cfo_tolerance(nfft, snr_db, active) * 2 ** 24 / nfft)),
                      scale=(1 << scale_stages(r_max, nfft)) - 1,
                      power=int(r_max / lag / 4096),
                      noise=int(active * sigma ** 2 / 256),
                      pre_last=start + nfft + cp - 1)
        post(slot, win, ant, nfft, cp_code, 4, post_index, expect, bank=bank, threshold=threshold)

    def empty(flags):
        return dict(flags=flags, start=0, start_tol=0, cfo=0, cfo_tol=0, scale=0, power=0,
                    noise=0, pre_last=-1)

    full = (1 << nant) - 1
    odd = 2 if nant > 1 else 1
    stream.grow(200)
    if args.scenario == "multipath":
        # Paths at 0 and 31 samples: first 10 dB weaker, second 10 dB weaker,
        # equal. The expected start is the first path's, whatever the powers.
        weak = 10 ** (-10 / 20)
        channels = [((0, weak), (31, 1.0)), ((0, 1.0), (31, weak)), ((0, 1.0), (31, 1.0))]
        slot = 1
        for nfft in (512, 1024):
            for cp_code in (0, 2):
                for channel in channels:
                    stream.grow(slot * SLOT_LEN - 400)
                    offset = int(rng.integers(0, 100))
                    stages = 4 if nfft == 1024 else 3
                    found(slot, offset, 100, full, nfft, cp_code, float(rng.uniform(-0.3, 0.3)), 20,
                          stages, stream.index_of(slot * SLOT_LEN - 500), channel=channel,
                          start_tol=2)
                    slot += 2
        stream.grow(stream.count + 400)
        write(args.out, stream, descs)
        return
    # Preamble at the window's first sample, +0.45 subcarrier
    found(1, 0, 200, full, 1024, 1, 0.45, 20, 4, 0, bank=1)
    # Preamble at the window's last sample, -0.45 subcarrier, one antenna
    found(2, 299, 300, 1, 512, 0, -0.45, 15, 3, stream.index_of(2 * SLOT_LEN - 500))
    # No preamble inside the window (one follows it)
    w0 = 3 * SLOT_LEN
    stream.grow(w0 + 2600)
    wave = burst_waveform(1024, 128, 0, rms_for(4, 1024), 0.1, w0 + 400, ((0, 1.0),), full, nant, rng)
    stream.add(w0 + 400, wave)
    post(3, 100, full, 1024, 1, 4, stream.index_of(w0 - 400), empty(1))
    # Coefficient set missing
    stream.grow(4 * SLOT_LEN + 800)
    post(4, 100, full, 1024, 1, 4, stream.index_of(4 * SLOT_LEN - 400), empty(4), bind_ok=0)
    # Aborted in the queue
    post(5, 100, full, 1024, 1, 4, stream.index_of(4 * SLOT_LEN + 300), empty(8), aborted=1)
    # Window already started
    post(4, 100, full, 1024, 1, 4, stream.index_of(4 * SLOT_LEN + 400), empty(2))
    # Two-path channel, CP 1/4, odd antenna only
    found(6, 50, 120, odd, 1024, 2, 0.2, 12, 5, stream.index_of(4 * SLOT_LEN + 500),
          channel=((0, 1.0), (5, 0.5)), start_tol=2)
    # 0 dB per antenna with a lower detection threshold
    found(7, 70, 150, full, 1024, 1, 0.3, 0, 4, stream.index_of(6 * SLOT_LEN + 2500),
          start_tol=2, threshold=0x3000)
    # Killed while its preamble is being searched
    slot = 8
    start = slot * SLOT_LEN + 30
    stream.grow(start + 2400)
    wave = burst_waveform(1024, 128, 1, rms_for(4, 1024), 0.1, start, ((0, 1.0),), full, nant, rng)
    stream.add(start, wave)
    post(slot, 100, full, 1024, 1, 4, stream.index_of(slot * SLOT_LEN - 400), empty(0),
         kill=slot * SLOT_LEN + 400)
    # Reset while a preamble is being searched, then a post in the first cycle after it
    slot = 9
    start = slot * SLOT_LEN + 20
    stream.grow(start + 700)
    rms = rms_for(4, 1024)
    wave = burst_waveform(1024, 128, 0, rms, 0.0, start, ((0, 1.0),), full, nant, rng)
    stream.add(start, wave[:, :700])
    post(slot, 100, full, 1024, 1, 4, stream.index_of(slot * SLOT_LEN - 400), empty(0))
    descs[-1]["dropped"] = 1
    reset_index = stream.reset(5)
    stream.grow(120)
    found(1, 10, 40, full, 512, 1, -0.2, 20, 3, reset_index)
    # Two paths of similar power inside the prefix, the later one stronger
    stream.grow(2 * SLOT_LEN - 400)
    found(2, 40, 100, full, 1024, 1, 0.1, 25, 4, stream.index_of(2 * SLOT_LEN - 500),
          channel=((0, 0.9), (15, 1.0)))
    stream.grow(stream.count + 400)
    write(args.out, stream, descs)


def write(out_dir, stream, descs):
    out = pathlib.Path(out_dir)
    (out / "samples.txt").write_text("\n".join(stream.finish()) + "\n")
    keys = ["kill", "threshold", "seq", "slot", "win", "ant", "nfft", "cp", "nsym", "coef", "aborted", "bind_ok", "bank",
            "post_index", "flags", "start", "start_tol", "cfo", "cfo_tol", "scale", "power", "noise",
            "pre_last", "dropped"]
    rows = []
    for d in descs:
        d.setdefault("dropped", 0)
        rows.append(" ".join(str(int(d[k])) for k in keys))
    (out / "desc.txt").write_text(f"{len(stream.lines)} {len(descs)}\n" + "\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
