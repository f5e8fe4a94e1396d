#!/usr/bin/env python3
"""Port stimulus and expected results for the ssn_ingress testbench, from the interface specification."""

import argparse
import os
import pathlib

import numpy as np

SLOT_LEN = 1000
DC_FRAC = 12
IQ_MAX = 32767


def sat16(value):
    return max(-32768, min(IQ_MAX, value))


class DcModel:
    """dc <- dc + (x - dc) / 4096 in 12 fractional bits; the output subtracts the rounded dc."""

    def __init__(self):
        self.acc = 0

    def step(self, x):
        y = sat16(x - ((self.acc + (1 << (DC_FRAC - 1))) >> DC_FRAC))
        self.acc = self.acc + x - (self.acc >> DC_FRAC)
        return y


class TimeModel:
    def __init__(self):
        self.slot = 0
        self.sample = 0
        self.started = False
        self.aligned = False
        self.pending = True
        self.next_slot = 0

    def write(self, value):
        self.pending = True
        self.next_slot = value

    def step(self, mark):
        position = self.sample + 1
        start = False
        fault = False
        if not self.started:
            start = mark
        elif mark:
            start = True
            fault = self.aligned and position < SLOT_LEN
        elif position >= SLOT_LEN:
            start = True
            fault = True
        number = self.next_slot if mark and self.pending else (self.slot + 1) & 0xFFFF
        slot = number if start else self.slot
        sample = 0 if start else (position if self.started else 0)
        if mark:
            self.aligned = True
        if start:
            self.slot = number
            self.sample = 0
        elif self.started:
            self.sample = position
        if mark:
            self.pending = False
        self.started = True
        return slot, sample, fault


def sym_len(nfft, cp_code):
    return nfft + (nfft >> 4 if cp_code == 0 else nfft >> 3 if cp_code == 1 else nfft >> 2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--nant", type=int, default=2)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SSN_SEED", "1")))
    parser.add_argument("--out", default=os.environ.get("SSN_RUN_DIR", "."))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    nant = args.nant
    npipe = (nant + 1) // 2
    full = (1 << nant) - 1
    out = pathlib.Path(args.out)

    # Bursts: epoch, seq, start, present, nsym, nfft, cp, mask, cfo (2^-24), flags, kill, stall, check_iq
    odd_only = 0b1010 & full if nant > 1 else 1
    bursts = [
        dict(epoch=0, seq=10, start=300, present=900, nsym=1, nfft=512, cp=0, mask=full,
             cfo=int(round(0.45 * 2 ** 24 / 512)), flags=0, kill=-1, stall=0),
        dict(epoch=0, seq=11, start=0, present=950, nsym=1, nfft=512, cp=0, mask=full,
             cfo=0, flags=1, kill=-1, stall=0),
        dict(epoch=0, seq=12, start=2000, present=2100, nsym=2, nfft=512, cp=0, mask=odd_only,
             cfo=int(round(-0.3 * 2 ** 24 / 512)), flags=0, kill=-1, stall=0),
        dict(epoch=0, seq=13, start=3900, present=4000, nsym=2, nfft=512, cp=1, mask=full,
             cfo=1234, flags=0, kill=4300, stall=0),
        dict(epoch=0, seq=14, start=4800, present=4900, nsym=1, nfft=512, cp=0, mask=1,
             cfo=0, flags=0, kill=-1, stall=48000),
        dict(epoch=0, seq=15, start=7600, present=7700, nsym=4, nfft=512, cp=0, mask=full,
             cfo=-999, flags=0, kill=-1, stall=0),
        dict(epoch=1, seq=16, start=50, present=-1, nsym=1, nfft=1024, cp=1, mask=full,
             cfo=int(round(0.1 * 2 ** 24 / 1024)), flags=0, kill=-1, stall=0),
    ]
    reset_at = 8000
    epoch_len = [reset_at, 2600]

    # Port stimulus and the sample model
    port = []
    expect = []
    history = [dict(), dict()]
    marks = {100, 1100, 2100, 4100, 4600, 5600, 6600, 7600}
    # The write at 2600 is followed by a missing mark at 3100 and is taken at 4100
    writes = {2000: 500, 2600: 700}
    skews = {777: 0b10, 1500: 0b01, 6100: 0b01}
    dc_level = [(700 - 400 * a, -300 + 250 * a) for a in range(nant)]
    for epoch in (0, 1):
        dc = [(DcModel(), DcModel()) for _ in range(nant)]
        tm = TimeModel()
        if epoch == 1:
            port.append("R 5")
            marks = {20, 1020, 2020}
            writes = {}
            skews = {}
        for n in range(epoch_len[epoch]):
            if n in writes:
                port.append(f"W {writes[n]}")
                tm.write(writes[n])
            valid = full
            if n in skews:
                valid = skews[n] & full if nant > 1 else full
            mark = n in marks
            x = []
            for a in range(nant):
                i = int(np.clip(np.round(rng.normal(0, 1800) + dc_level[a][0]), -32768, 32767))
                q = int(np.clip(np.round(rng.normal(0, 1800) + dc_level[a][1]), -32768, 32767))
                x.append((i, q))
            # A mark on a port without a beat is not a mark
            user = full if mark else 0
            if mark and valid != full:
                user = valid
            port.append(f"S {valid} {user} " + " ".join(f"{i} {q}" for i, q in x))
            slot, sample, fault = tm.step(mark)
            skew = valid != full
            y = []
            for a in range(nant):
                xi, xq = x[a] if (valid >> a) & 1 else (0, 0)
                y.append((dc[a][0].step(xi), dc[a][1].step(xq)))
            history[epoch][n] = y
            expect.append(f"{epoch} {n} {slot} {sample} {int(skew)} {int(fault)} " +
                          " ".join(f"{i} {q}" for i, q in y))

    # Feeder beats per pipeline
    beats = [[] for _ in range(npipe)]
    for b_index, b in enumerate(bursts):
        length = sym_len(b["nfft"], b["cp"])
        for p in range(npipe):
            beats[p].append(f"{b_index} 0 0 0 0 0 0 0")
            cut = False
            if b["flags"] == 0:
                pair = [a for a in (2 * p, 2 * p + 1) if a < nant and (b["mask"] >> a) & 1]
                for sym in range(b["nsym"] + 1):
                    for idx in range(length):
                        rel = sym * length + idx
                        t = b["start"] + rel
                        for a in pair:
                            y = history[b["epoch"]].get(t)
                            if y is None:
                                cut = True
                                break
                            phase = ((b["cfo"] * rel) % 2 ** 24) / 2 ** 24
                            v = complex(*y[a]) * np.exp(-2j * np.pi * phase)
                            beats[p].append(f"{b_index} 1 {a & 1} {int(sym == 0)} {max(sym - 1, 0)} {idx} "
                                            f"{sat16(int(np.round(v.real)))} {sat16(int(np.round(v.imag)))}")
                        if cut:
                            break
                    if cut:
                        break
            if not cut:
                beats[p].append(f"{b_index} 3 0 0 0 0 0 0")

    (out / "port.txt").write_text(f"{len(port)}\n" + "\n".join(port) + "\n")
    (out / "expect.txt").write_text(f"{len(expect)}\n" + "\n".join(expect) + "\n")
    rows = [" ".join(str(b[k]) for k in ("epoch", "seq", "start", "present", "nsym", "nfft", "cp",
                                          "mask", "cfo", "flags", "kill", "stall")) for b in bursts]
    (out / "bursts.txt").write_text(f"{len(bursts)}\n" + "\n".join(rows) + "\n")
    for p in range(npipe):
        (out / f"feed{p}.txt").write_text(f"{len(beats[p])}\n" + "\n".join(beats[p]) + "\n")


if __name__ == "__main__":
    main()
