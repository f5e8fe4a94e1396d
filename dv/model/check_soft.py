#!/usr/bin/env python3
"""Self-checks of the soft-buffer model against hand-worked LLRs and a scalar reading."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ssn_model import ldpc, soft  # noqa: E402

failures = []
checks = 0


def expect(ok, what):
    global checks
    checks += 1
    if not ok:
        failures.append(what)
        print("FAIL", what)


def group(z, cols, values):
    """One codeword's x of cols buffer columns, zero but for {(column, row): llr}."""
    x = np.zeros((1, cols, z), dtype=np.int64)
    for (col, row), llr in values.items():
        x[0, col, row] = llr
    return x


def hand_worked():
    """A few LLRs through store, combines, mismatch, drop, cut and reset, at LLR_W = 6."""
    buf = soft.SoftBuffer(4, 96, 6)

    # Entry 1 first holds a wrapped record of another block in every column
    buf.header(soft.STORE, 1, 96, 1)
    buf.load(soft.STORE, 1, 96, 10, np.full((1, 50, 96), -9))

    # Store S = 10 at z = 48, kb = 6, a group of two codewords
    buf.header(soft.STORE, 1, 48, 2)
    expect(not buf.records[1].valid, "a store header clears its entry")
    x1 = np.concatenate([group(48, 10, {(0, 0): 10, (0, 1): -20, (1, 0): 31, (7, 47): -31,
                                        (9, 5): 12}),
                         group(48, 10, {(2, 3): -4})])
    load = buf.load(soft.STORE, 1, 48, 6, x1)
    expect(np.array_equal(load.y, x1) and not load.combined and not load.mismatch,
           "a store decodes its own LLRs and raises no flag")
    expect(buf.records[1] == soft.Record(True, 48, 6, 2, 10), "store record")

    # Combine S = 8: 10 + 25 and -20 - 15 saturate, 31 - 31 cancels, column 9 is kept
    x2 = np.concatenate([group(48, 8, {(0, 0): 25, (0, 1): -15, (1, 0): -31, (7, 47): 5}),
                         group(48, 8, {(2, 3): -30})])
    load = buf.load(soft.COMBINE, 1, 48, 6, x2)
    want = {(0, 0, 0): 31, (0, 0, 1): -31, (0, 1, 0): 0, (0, 7, 47): -26, (1, 2, 3): -31}
    expect(load.combined and not load.mismatch, "matching combine flags")
    expect(load.y.shape == (2, 8, 48), "combine input covers its own columns")
    expect(all(load.y[k] == v for k, v in want.items()), f"combine sums {load.y[0, :2, :2]}")
    expect(np.count_nonzero(load.y) == len(want) - 1, "combine touches no other LLR")
    expect(buf.records[1].held == 10, "held columns stay at the longer count")

    # Combine S = 12: column 9 still holds 12, columns 10 and 11 read 0 and not the old -9
    x3 = np.concatenate([group(48, 12, {(0, 0): -1, (9, 5): 3, (10, 0): 7, (11, 47): -2}),
                         group(48, 12, {})])
    load = buf.load(soft.COMBINE, 1, 48, 6, x3)
    expect(load.y[0, 0, 0] == 30 and load.y[0, 9, 5] == 15, "combine reads what was written back")
    expect(load.y[0, 10, 0] == 7 and load.y[0, 11, 47] == -2 and load.y[0, 10, 1] == 0,
           "columns beyond the held count read 0")
    expect(load.y[1, 2, 3] == -31 and load.y[0, 7, 47] == -26, "earlier sums carried")
    expect(buf.records[1].held == 12, "held columns grow to the longer count")

    # A drop leaves the entry as it was but decodes from the sum
    x4 = np.concatenate([group(48, 8, {(0, 0): -20}), group(48, 8, {})])
    load = buf.load(soft.COMBINE, 1, 48, 6, x4, drop=True)
    expect(load.combined and load.y[0, 0, 0] == 10, "a dropped group decodes from the sum")
    load = buf.load(soft.COMBINE, 1, 48, 6, x4)
    expect(load.y[0, 0, 0] == 10 and buf.llr[1, 9, 5] == 15, "a dropped group writes nothing back")

    # Records of another kb, z or codeword count do not match and are written as a store
    for z, kb, count in ((48, 8, 2), (96, 6, 1), (48, 6, 1)):
        probe = soft.SoftBuffer(4, 96, 6)
        probe.header(soft.STORE, 0, 48, 2)
        probe.load(soft.STORE, 0, 48, 6, np.full((2, 8, 48), 5))
        x = np.full((count, 9, z), 3)
        load = probe.load(soft.COMBINE, 0, z, kb, x)
        expect(load.mismatch and not load.combined and np.array_equal(load.y, x),
               f"mismatch at z={z} kb={kb} count={count}")
        expect(probe.records[0] == soft.Record(True, z, kb, count, 9), "mismatch stored")

    # Never stored, off, cut, reset and a combine header
    load = buf.load(soft.COMBINE, 3, 48, 6, x4)
    expect(load.mismatch and np.array_equal(load.y, x4), "an entry never stored does not match")
    before = buf.llr.copy()
    load = buf.load(soft.OFF, 1, 48, 6, x4)
    expect(not load.combined and not load.mismatch and np.array_equal(buf.llr, before) and
           buf.records[1].held == 12, "soft off touches no entry")
    buf.header(soft.COMBINE, 1, 48, 2)
    expect(buf.records[1].valid, "a combine header clears nothing")
    buf.cut(1, drop=True)
    expect(buf.records[1].valid, "a cut load that started under a drop bit changes nothing")
    buf.cut(1)
    expect(buf.load(soft.COMBINE, 1, 48, 6, x4, drop=True).mismatch, "a cut load leaves no match")
    buf.load(soft.STORE, 2, 48, 6, x4)
    buf.reset()
    expect(not any(r.valid for r in buf.records) and np.array_equal(buf.llr[1], before[1]),
           "reset clears the valid bits and keeps the LLRs")


class Scalar:
    """The entry rules read literally, one LLR at a time, for random sequences."""

    def __init__(self, top):
        self.top = top
        self.rec = {}
        self.llr = {}

    def header(self, mode, sbuf, groups):
        if mode == soft.STORE:
            for entry in range(sbuf, sbuf + groups):
                if entry in self.rec:
                    self.rec[entry] = dict(self.rec[entry], valid=False)

    def load(self, mode, entry, z, kb, x, drop):
        count, cols, _ = x.shape
        if mode == soft.OFF:
            return x, False, False
        r = self.rec.get(entry, {"valid": False})
        match = (mode == soft.COMBINE and r["valid"] and r["z"] == z and r["kb"] == kb and
                 r["count"] == count)
        y = np.zeros_like(x)
        for c in range(count):
            for b in range(cols):
                for i in range(z):
                    own = int(x[c, b, i])
                    if match:
                        kept = self.llr.get((entry, b, c * z + i), 0) if b < r["held"] else 0
                        y[c, b, i] = max(-self.top, min(self.top, kept + own))
                    else:
                        y[c, b, i] = own
        if not drop:
            for c in range(count):
                for b in range(cols):
                    for i in range(z):
                        self.llr[(entry, b, c * z + i)] = int(y[c, b, i])
            held = max(r["held"], cols) if match else cols
            self.rec[entry] = {"valid": True, "z": z, "kb": kb, "count": count, "held": held}
        return y, match, mode == soft.COMBINE and not match


def random_sequences(seed):
    rng = np.random.default_rng(seed)
    lanes, entries, top = 96, 4, 31
    model = soft.SoftBuffer(entries, lanes, 6)
    scalar = Scalar(top)
    formats = [(48, 6), (48, 8), (96, 6)]
    for step in range(150):
        z, kb = formats[int(rng.integers(len(formats)))]
        count = int(rng.integers(1, lanes // z + 1))
        mode = int(rng.choice([soft.OFF, soft.STORE, soft.COMBINE, soft.COMBINE]))
        entry = int(rng.integers(entries))
        roll = rng.random()
        if roll < 0.04:
            model.reset()
            for key in scalar.rec:
                scalar.rec[key]["valid"] = False
            continue
        if roll < 0.08:
            model.cut(entry)
            if entry in scalar.rec:
                scalar.rec[entry]["valid"] = False
            continue
        if roll < 0.14:
            model.header(mode, entry, z, count)
            scalar.header(mode, entry, 1)
        cols = int(rng.integers(kb + 2, 40 + kb + 1))
        x = rng.integers(-top, top + 1, (count, cols, z))
        drop = bool(rng.random() < 0.15)
        got = model.load(mode, entry, z, kb, x, drop)
        y, match, mismatch = scalar.load(mode, entry, z, kb, x, drop)
        expect(np.array_equal(got.y, y) and got.combined == match and got.mismatch == mismatch,
               f"seed {seed} step {step}: model and scalar reading differ")


def combining_gain():
    """Two noisy transmissions of one codeword that each fail and decode when combined."""
    rng = np.random.default_rng(11)
    z, kb, llr_w, iters, snr = 96, 10, 6, 8, 1.5
    top = 2 ** (llr_w - 1) - 1
    wins = alone = 0
    for frame in range(8):
        info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
        cw = ldpc.encode(info, z, kb)
        buf = soft.SoftBuffer(1, z, llr_w)
        ok = []
        for tx, (cols, mode) in enumerate(((30, soft.STORE), (26, soft.COMBINE))):
            e = cols * z - 8 * tx
            stream = ldpc.rate_match(cw, z, kb, e)
            sigma2 = 10 ** (-snr / 10)
            rx = (1 - 2 * stream.astype(float)) + rng.normal(0, np.sqrt(sigma2), e)
            llr = np.clip(np.round(rx / sigma2), -top, top).astype(np.int64)
            x = soft.own_llrs(ldpc.rate_recover(llr, z, kb, e, llr_w), z, kb, e)[None]
            layers = ldpc.layers_run(z, kb, e)
            decode = ldpc.decode_fixed(soft.decoder_input(x[0], z, kb, llr_w), z, kb, layers,
                                       iters, llr_w)
            ok.append(decode[2] and np.array_equal(decode[0][:kb * z], info))
            y = buf.load(mode, 0, z, kb, x).y[0]
            hard, _, conv = ldpc.decode_fixed(soft.decoder_input(y, z, kb, llr_w), z, kb, layers,
                                              iters, llr_w)
        both = conv and np.array_equal(hard[:kb * z], info) and ldpc.check_crc(hard[:kb * z])
        alone += sum(ok)
        if both and not any(ok):
            wins += 1
        print(f"frame {frame}: alone {ok}, combined {bool(both)}")
    expect(wins >= 4, f"only {wins} of 8 frames decode combined and fail alone")
    expect(alone == 0, f"{alone} single transmissions decoded at {snr} dB")


def main():
    hand_worked()
    for seed in (1, 2, 3):
        random_sequences(seed)
    combining_gain()
    print(f"{checks} checks, {len(failures)} failed")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
