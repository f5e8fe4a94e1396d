#!/usr/bin/env python3
"""Self-checks of the transmitter, channel, coefficients, receiver and vector writer."""

import json
import os
import subprocess
import sys
import tempfile
import time

import numpy as np
from py3gpp.nrSymbolModulate import nrSymbolModulate

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from ssn_model import channel, ldpc, regs, rx, tx, wiener  # noqa: E402

failures = []
checks = 0


def expect(ok, what):
    global checks
    checks += 1
    if not ok:
        failures.append(what)
        print("FAIL", what)


def qpsk_desc(**kw):
    d = regs.parse_descriptor("slot=1190 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=6 qam=4 z=96 "
                              "kb=10 ncw=1 e=9240 iters=10 coef=2")
    for k, v in kw.items():
        setattr(d, k, v)
    return d


def main():
    start_time = time.time()
    rng = np.random.default_rng(7)

    # sequences and carrier map
    c = tx.sequence(tx.PILOT_INIT, 50)
    expect(all(c[n + 9] == c[n + 4] ^ c[n] for n in range(41)) and list(c[:9]) == list(tx.PILOT_INIT),
           "pilot sequence recursion")
    for nfft, nu, pilots in ((1024, 840, 70), (512, 420, 35)):
        bins = tx.carrier_bins(nfft)
        expect(bins.size == nu and 0 not in bins and bins[0] == -nu // 2 and bins[-1] == nu // 2,
               f"used bins {nfft}")
        expect(all(tx.pilot_mask(nfft, n).sum() == pilots for n in range(4)), f"pilot count {nfft}")
        expect(np.array_equal(sum(tx.pilot_mask(nfft, n) for n in range(4)),
                              (np.arange(nu) % 3 == 0).astype(int)), f"pilots cover the grid {nfft}")
        pre = tx.preamble_carriers(nfft)
        expect(np.isclose(np.mean(np.abs(pre) ** 2), 1.0) and np.all(pre[bins % 2 != 0] == 0),
               f"preamble power and even bins {nfft}")
        for cp in (4, 8, 16):
            sym = tx.ofdm_symbol(pre, nfft, nfft // cp)
            body = sym[nfft // cp:]
            expect(np.allclose(body[:nfft // 2], body[nfft // 2:]) and
                   np.allclose(sym[:nfft // cp], body[-(nfft // cp):]), f"preamble halves {nfft}/{cp}")
            expect(np.allclose(np.fft.fft(body)[bins % nfft] / np.sqrt(nfft), pre),
                   f"ofdm round trip {nfft}/{cp}")
    first = tx.sequence(tx.PREAMBLE_INIT, 4).astype(int)
    expect(tx.preamble_carriers(1024)[0] == (1 - 2 * first[0]) + 1j * (1 - 2 * first[1]),
           "preamble starts at the lowest bin")

    # modulation
    for qm, name in ((2, "qpsk"), (4, "16qam"), (6, "64qam"), (8, "256qam")):
        bits = rng.integers(0, 2, qm * 300)
        expect(np.allclose(tx.qam_map(bits, qm), nrSymbolModulate(bits, name)), f"QAM vs py3gpp {name}")
        points, labels = tx.constellation(qm)
        expect(np.isclose(np.mean(np.abs(points) ** 2), 1.0), f"QAM power {name}")
        llr = rx.demap(points, np.ones(points.size), qm)
        expect(np.array_equal(llr < 0, labels == 1), f"demap signs {name}")
    stream = np.arange(24)
    sym = tx.interleave(stream, 4)
    expect(sym[1, 2] == 2 * 6 + 1 and np.array_equal(tx.deinterleave(sym, 4), stream), "interleaver")

    # burst framing and codeword placement
    for d in (qpsk_desc(), qpsk_desc(nfft=512, cp=4, qam=16, z=48, kb=6, e=384, ncw=5, nsym=4)):
        b = tx.burst(d, seed=3)
        expect(b.samples.size == (d.nsym + 1) * (d.nfft + d.cp_len), f"burst length {d.nfft}")
        data = np.concatenate([b.grid[n, ~tx.pilot_mask(d.nfft, n)] for n in range(d.nsym)])
        expect(np.allclose(data, b.data_symbols), f"data carriers in order {d.nfft}")
        per = d.e // d.qm
        for cw_index, cw in enumerate(b.codewords):
            want = tx.qam_map(tx.interleave(ldpc.rate_match(cw, d.z, d.kb, d.e), d.qm).reshape(-1), d.qm)
            expect(np.allclose(data[cw_index * per:(cw_index + 1) * per], want),
                   f"codeword {cw_index} placement {d.nfft}")
            expect(ldpc.check_crc(b.info[cw_index]), "burst codeword CRC")
        expect(b.payloads[0].size == (d.kb * d.z - 16) // 8, "payload bytes")

    # channel
    x = np.zeros(40000, dtype=complex)
    ch = channel.Channel(snr_db=10.0, seed=5)
    y, info = channel.apply(x, ch, 2, 1024)
    expect(abs(np.var(y) / 0.1 - 1) < 0.05, "noise variance")
    ch = channel.Channel(snr_db=200.0, cfo=1e-3)
    y, _ = channel.apply(np.ones(1000, dtype=complex), ch, 1, 1024)
    expect(np.allclose(y[0], np.exp(2j * np.pi * 1e-3 * np.arange(1000)), atol=1e-6), "cfo rotation")
    power = np.mean([np.mean(np.abs(channel.fading_process(20000, 200.0, 16, np.random.default_rng(s))) ** 2)
                     for s in range(40)])
    expect(abs(power - 1) < 0.15, f"fading power {power:.3f}")
    g = channel.fading_process(307200, 100.0, 16, np.random.default_rng(1))
    expect(abs(g[0] - g[1]) < 0.01 and np.std(np.abs(g)) > 0.1, "fading varies slowly")
    d = qpsk_desc()
    b = tx.burst(d, seed=1)
    ch = channel.Channel(snr_db=200.0, fade_antenna=1)
    y, _ = channel.apply(np.concatenate([b.samples, np.zeros(500)]), ch, 2, 1024)
    body = y[:, d.cp_len:d.cp_len + d.nfft]
    spec = np.abs(np.fft.fft(body, axis=1)[:, tx.carrier_bins(1024) % 1024]) ** 2
    mid = slice(300, 540)
    ratio = 10 * np.log10(spec[0, mid].sum() / spec[1, mid].sum())
    edge = 10 * np.log10(spec[0, :250].sum() / spec[1, :250].sum())
    expect(abs(ratio - 30) < 2 and abs(edge) < 0.5, f"faded third {ratio:.1f} dB, rest {edge:.1f} dB")
    ramp = np.exp(2j * np.pi * 0.05 * np.arange(4000))
    res = channel.resample(ramp, 1 + 1e-4)
    expect(np.allclose(res[100:3800], np.exp(2j * np.pi * 0.05 * np.arange(100, 3800) * (1 + 1e-4)),
                       atol=1e-2), "sampling offset by interpolation")

    # coefficients
    idx = [wiener.freq_vector_index(k, 1024) for k in range(840)]
    expect(sorted(set(idx)) == list(range(72)) and sum(39 <= i < 72 for i in idx) == 33,
           "frequency vector map")
    expect(wiener.pilot_window(0, 2, 6, 0) == ([2], 2) and wiener.pilot_window(5, 1, 6, 0) == ([5, 1], 0)
           and wiener.pilot_window(5, 2, 6, 0) == ([2], -3) and wiener.pilot_window(1, 3, 9, 3) == ([3], 2),
           "time filter pilot choice")
    t_taps, f_taps = wiener.coefficients([0, 20], [1.0, 0.5], 50.0, 30.0)
    words = wiener.to_words(t_taps, f_taps)
    t_back, f_back = wiener.from_words(words)
    expect(words.size == 976 and np.allclose(t_back, t_taps, atol=2 ** -14)
           and np.allclose(f_back, f_taps, atol=2 ** -14), "coefficient words")
    expect(wiener.to_words(np.array([[-1.0 + 0.5j, 0, 0, 0]] * 28), np.zeros((72, 12)))[0] == 0x2000C000,
           "word layout")
    expect(abs(t_taps[wiener.time_vector_index(0, 1), 0] - 1) < 0.01, "time tap of a lone pilot")
    delays, power = np.array([8.0, 28.0]), np.array([2 / 3, 1 / 3])
    t_taps, f_taps = wiener.coefficients([0, 20], [1.0, 0.5], 0.0, 60.0)
    worst = 0.0
    for trial in range(5):
        gains = (rng.normal(size=2) + 1j * rng.normal(size=2)) * np.sqrt(power / 2)
        h = (gains[None, :] * np.exp(-2j * np.pi * np.outer(tx.carrier_bins(1024), delays) / 1024)).sum(1)
        for k in range(840):
            s = wiener.window_start(k, 1024)
            est = (f_taps[wiener.freq_vector_index(k, 1024)] * h[3 * (s + np.arange(12))]).sum()
            worst = max(worst, abs(est - h[k]) / np.sqrt(np.mean(np.abs(h) ** 2)))
    expect(worst < 0.01, f"frequency filter interpolates across DC and edges ({worst:.4f})")

    # receiver
    lead = 300
    for nfft, cp, nsym in ((1024, 8, 6), (512, 16, 12)):
        d = qpsk_desc(nfft=nfft, cp=cp, nsym=nsym)
        b = tx.burst(d, seed=2)
        x = np.concatenate([np.zeros(lead, dtype=complex), b.samples, np.zeros(1500)])
        y, _ = channel.apply(x, channel.Channel(snr_db=60.0, seed=1), 2, nfft)
        y *= tx.gain_for_rms(2048, nfft)
        t_taps, f_taps = wiener.coefficients([0], [1.0], 0.0, 60.0, nfft, d.cp_len)
        out = rx.receive(y, d, t_taps, f_taps, window_start=lead - 10)
        expect(out["detected"] and out["start"] == lead, f"timing {nfft}")
        expect(rx.evm_db(out["equalized"], b.data_symbols) < -40, f"noiseless EVM {nfft}")
        expect(all(np.array_equal(h[:d.kb * d.z], i) and v for (h, _, v), i in zip(out["fixed"], b.info)),
               f"noiseless decode {nfft}")
    d = qpsk_desc()
    b = tx.burst(d, seed=2)
    x = np.concatenate([np.zeros(lead, dtype=complex), b.samples, np.zeros(1500)])
    for cfo in (0.45, -0.45):
        y, _ = channel.apply(x, channel.Channel(snr_db=10.0, cfo=cfo / 1024, seed=3), 2, 1024)
        det = rx.detect(y * 2000, d, lead - 100)
        expect(det is not None and abs(det.cfo * 1024 - cfo) < 0.005 and det.start == lead,
               f"cfo {cfo} at 10 dB")
    # fine timing on two paths 31 samples apart: the first is taken within the margin
    for first_db, margin, want in ((-2.0, 3.0, 0), (-6.0, 3.0, 31), (-10.0, rx.PATH_DB, 0),
                                   (-16.0, rx.PATH_DB, 31), (0.0, rx.PATH_DB, 0)):
        ch = channel.Channel(delays=(0, 31), powers_db=(first_db, 0.0), snr_db=30.0, seed=5)
        y, _ = channel.apply(x, ch, 2, 1024)
        det = rx.detect(y * 2000, d, lead - 100, path_db=margin)
        expect(det is not None and det.start == lead + want,
               f"two paths, first {first_db} dB, margin {margin:.1f} dB: start {det and det.start - lead}")
    delays, power = wiener.delay_window(128, 8)
    expect(delays[0] == -2 and delays[-1] == 120 and abs(power.sum() - 1) < 1e-12, "delay window")

    y, _ = channel.apply(x, channel.Channel(snr_db=20.0, seed=3), 2, 1024)
    expect(rx.detect(y * 2000, d, lead - d.win + 1).start == lead, "preamble at the window's last sample")
    expect(rx.detect(y * 2000, d, lead - d.win) is None, "preamble one sample past the window")
    y, _ = channel.apply(np.zeros(12000, dtype=complex), channel.Channel(snr_db=0.0, seed=3), 2, 1024)
    expect(rx.detect(y * 2000, d, 100, threshold=0x2000) is None, "noise alone is not detected")
    y, _ = channel.apply(x, channel.Channel(snr_db=0.0, seed=4), 2, 1024)
    det = rx.detect(y * 2000, d, lead - 100, threshold=0x2000)
    expect(det is not None and abs(det.start - lead) <= 2, "detection at 0 dB")

    # registers
    expect(regs.desc_words(qpsk_desc()) == [0x010004A6, 0x02A43306, 0x000A2418, 0x00000001],
           "descriptor words of the QPSK example")
    expect(regs.desc_legal(qpsk_desc()) and not regs.desc_legal(qpsk_desc(nsym=3))
           and not regs.desc_legal(qpsk_desc(e=9242)) and not regs.desc_legal(qpsk_desc(z=384), lanes=96)
           and not regs.desc_legal(qpsk_desc(ncw=5)), "descriptor field checks")
    soft = regs.parse_descriptor("slot=1184 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=14 qam=64 z=384 kb=10 "
                                 "ncw=4 e=16170 iters=10 coef=2 soft=combine sbuf=3")
    expect(regs.desc_words(soft)[3] == 0x00032004 and soft.groups() == 4 and soft.groups(96) == 4,
           "descriptor words and groups of a combine")
    expect(regs.desc_legal(soft) and not regs.desc_legal(qpsk_desc(soft=1, sbuf=8))
           and not regs.desc_legal(qpsk_desc(soft=3)) and not regs.desc_legal(soft, soft_entries=0)
           and regs.desc_legal(qpsk_desc(sbuf=15), soft_entries=0) and regs.desc_legal(qpsk_desc(soft=2, sbuf=7)), "soft field checks")
    flags = regs.decode_cpl(regs.cpl_words(1, regs.DROP, flags=regs.FLAG_DROP | regs.FLAG_COMBINED
                                           | regs.FLAG_SOFT_MISMATCH))["flags"]
    expect(flags == 0xE0 and regs.build_word(soft_entries=16) >> 24 == 16, "soft flags and BUILD")
    cpl = regs.decode_cpl(regs.cpl_words(7, regs.OK, slot=1184, crc_pass=4, cw_done=4, snr_db=21.3,
                                         cfo=-675, t_done=7910))
    expect(cpl["seq"] == 7 and cpl["crc_pass"] == 4 and cpl["cfo"] == -675 and cpl["snr_db"] == 21.3125
           and cpl["valid"] == 1, "completion words")

    # vector writer
    with tempfile.TemporaryDirectory() as folder:
        for scenario in ("qpsk", "missed"):
            run = subprocess.run([sys.executable, os.path.join(HERE, "gen_burst.py"), "--scenario", scenario,
                                  "--seed", "3"], cwd=folder, capture_output=True, text=True)
            expect(run.returncode == 0 and "warning" not in run.stdout, f"gen_burst {scenario}")
            summary = json.load(open(os.path.join(folder, "summary.json")))
            lines = open(os.path.join(folder, "ant0.hex")).read().split()
            expect(len(lines) == summary["samples"] and all(len(w) == 8 for w in lines[:50]),
                   f"sample file {scenario}")
            payload = open(os.path.join(folder, "payload.txt")).read().split("\n")
            cpl = open(os.path.join(folder, "cpl.txt")).read().split()
            if scenario == "qpsk":
                beats = [p.split() for p in payload if p]
                expect(len(beats) == 8 and beats[-1][4] == "003f" and beats[-1][5] == "1"
                       and beats[0][4] == "ffff" and beats[0][2] == "1", "payload beats")
                user = regs.decode_tuser(int(beats[0][3], 16))
                expect(user["slot"] == 1190 and user["last_cw"] == 1 and user["crc_ok"] == 1, "tuser")
                expect(cpl[1] == "0" and cpl[3] == "1", "OK completion")
            else:
                expect(payload == [""] and cpl[1] == "1", "missed completion")

    print(f"{checks} checks, {len(failures)} failed, {time.time() - start_time:.1f} s")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
