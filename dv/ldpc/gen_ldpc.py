#!/usr/bin/env python3
"""Decoder testbench stimulus, model results and iteration-end cycles."""

import argparse
import os
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
ROOT = pathlib.Path(os.environ.get("SSN_ROOT", pathlib.Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "rtl" / "ldpc"))

from ssn_model import ldpc  # noqa: E402
import gen_ssn_ldpc_table as table  # noqa: E402

Z_CODE = {48: 0, 96: 1, 192: 2, 384: 3}
KILL_NONE, KILL_HEADER, KILL_DECODE, KILL_OUTPUT, RESET_DECODE, TIMED = range(6)


def e_for_layers(z, kb, layers, rng, wrapped=False):
    """A transmitted length (multiple of 8) whose stream runs exactly that many layers."""
    n = ldpc.ncb(z, kb)
    if wrapped:
        e = int(rng.integers(n // 8 + 1, min(18432, 3 * n) // 8 + 1)) * 8
        assert e > n
        return e
    lo = (kb - 2) * z + max(layers - 1, 3) * z + 1
    hi = min((kb - 2) * z + layers * z, n)
    if layers == 4:
        lo = (kb + 2) * z
    cands = [e for e in range(lo, hi + 1) if e % 8 == 0]
    e = int(rng.choice(cands))
    assert ldpc.layers_run(z, kb, e) == layers and e <= n, (z, kb, layers, e)
    return e


class Codeword:
    def __init__(self, z, kb, e, iters, llr_w, rng, mode, snr):
        top = 2 ** (llr_w - 1) - 1
        info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
        cw = ldpc.encode(info, z, kb)
        stream = ldpc.rate_match(cw, z, kb, e)
        layers = ldpc.layers_run(z, kb, e)
        if mode == "random":
            llr = rng.integers(-top, top + 1, e)
        elif mode == "oppose":
            # random LLRs drawn until some check message against a filler bit
            # exceeds the filler's channel-LLR level, which must not flip it
            level = top * 2 ** (ldpc.decoder_width(llr_w) - llr_w)
            for _ in range(50):
                llr = rng.integers(-top, top + 1, e)
                app = ldpc.rate_recover(llr, z, kb, e, llr_w)
                if ldpc.filler_opposition(app, z, kb, layers, iters, llr_w)[0] > level:
                    break
            else:
                raise RuntimeError(f"no frame opposes a filler bit, z={z} kb={kb} e={e}")
        elif mode == "flip":
            # every LLR right at full confidence but one bit of a degree-one
            # parity column, which only its single check can correct
            llr = np.where(stream == 0, top, -top)
            col = int(rng.integers(14, ldpc.SYS_COLS + layers))
            pos = (kb - 2 + col - ldpc.SYS_COLS) * z + int(rng.integers(0, z))
            assert pos < e
            llr[pos] = -llr[pos]
        else:
            sigma2 = 10 ** (-snr / 10)
            y = (1 - 2 * stream.astype(float)) + rng.normal(0, np.sqrt(sigma2), e)
            # the demapper's step halves with every added bit
            scale = 0.5 * 2.0 ** (llr_w - 6)
            llr = np.clip(np.round(scale * 2 * y / sigma2), -top, top).astype(np.int64)
        self.app = ldpc.rate_recover(llr, z, kb, e, llr_w)
        hard, count, conv = ldpc.decode_fixed(self.app, z, kb, layers, iters, llr_w)
        if mode == "flip":
            run = (ldpc.SYS_COLS + layers) * z
            assert conv and np.array_equal(hard[:run], cw[:run]), "model left the flipped bit"
        self.info = hard[:kb * z].reshape(kb, z)
        self.count = count
        self.conv = conv


def stored_columns(z, kb, e):
    wrapped = e > ldpc.ncb(z, kb)
    return (40 + kb) if wrapped else -(-e // z), wrapped


class Writer:
    def __init__(self, lanes, llr_w, rng):
        self.lanes = lanes
        self.llr_w = llr_w
        self.rng = rng
        self.stim = []
        self.expect = []
        self.seq = 0
        self.summary = []

    def burst(self, z, kb, e, iters, ncw, kill=KILL_NONE, kill_arg=0, modes=None, snr=None,
              sent_groups=None, empty_groups=0):
        """One burst. With sent_groups, only that many groups carry codewords and
        empty_groups empty ones (group_cw = 0) follow, as when the stream ends early."""
        seq = self.seq
        self.seq = (self.seq + 7) % 256
        group = self.lanes // z
        top = 2 ** (self.llr_w - 1) - 1
        stored, wrapped = stored_columns(z, kb, e)
        layers = ldpc.layers_run(z, kb, e)
        self.stim.append(f"B {seq} {Z_CODE[z]} {kb} {e} {iters} {ncw} {kill} {kill_arg}")
        words = []
        for i in range(ncw):
            mode = modes[i] if modes else "noise"
            s = snr if snr is not None else float(self.rng.uniform(0.5, 3.5))
            words.append(Codeword(z, kb, e, iters, self.llr_w, self.rng, mode, s))
        q, r = divmod(ncw, group)
        sizes = ([r] if r else []) + [group] * q
        if sent_groups is not None:
            assert sent_groups + empty_groups <= len(sizes) and empty_groups > 0
            sizes = sizes[:sent_groups] + [0] * empty_groups
        base = 0
        cols = ldpc.buffer_columns(kb)[:stored]
        for gi, size in enumerate(sizes):
            last = int(gi == len(sizes) - 1)
            self.stim.append(f"G {size} {base} {stored} {int(wrapped)} {layers} {last}")
            pool = self.rng.integers(-top, top + 1, (stored, self.lanes))
            for i in range(size):
                pool[:, i * z:(i + 1) * z] = words[base + i].app[cols]
            for t in range(stored):
                self.stim.append(" ".join(str(int(v)) for v in pool[t]))
            base += size
        self.stim.append("T")
        self.expect.append(f"H {seq}")
        words = words[:base]
        for i, w in enumerate(words):
            self.expect.append(f"W {seq} {i} {w.count} {int(w.conv)}")
            for c in range(kb):
                value = int("".join(str(int(b)) for b in w.info[c][::-1]), 2)
                self.expect.append(f"{value:x}")
        if kill == TIMED:
            assert all(w.count == iters and not w.conv for w in words)
        self.summary.append((z, kb, e, layers, ncw, [w.count for w in words],
                             [int(w.conv) for w in words], kill))

    def write(self, folder):
        (folder / "stim.txt").write_text("\n".join(self.stim + ["E"]) + "\n")
        (folder / "expect.txt").write_text("\n".join(self.expect + ["E"]) + "\n")
        rows = table.committed_rows()
        lines = []
        for lr in range(4, 43):
            ends = table.iteration_end_times(rows, lr, 17)
            lines.append(f"{lr} " + " ".join(str(t) for t in ends))
        (folder / "cycles.txt").write_text("\n".join(lines) + "\n")
        for row in self.summary:
            print("burst z=%d kb=%d e=%d layers=%d ncw=%d iters=%s conv=%s kill=%d" % row)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--out", default=os.environ.get("SSN_RUN_DIR", "."))
    parser.add_argument("--filler", action="store_true",
                        help="the layer sweep, then codewords whose checks oppose their filler bits")
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)
    lanes = opts.lanes
    w = Writer(lanes, opts.llr_w, rng)
    group96 = lanes // 96

    # Every layer count at Z = 96, one burst each; the 42-layer cases include a
    # stream that ends exactly at Ncb and one that wraps
    for layers in rng.permutation(np.arange(4, 43)):
        layers = int(layers)
        kb = int(rng.choice(ldpc.KB_SET))
        wrapped = layers == 42 and rng.random() < 0.5
        e = e_for_layers(96, kb, layers, rng, wrapped)
        ncw = int(rng.integers(1, group96 + 1)) if group96 > 1 else 1
        w.burst(96, kb, e, int(rng.integers(3, 9)), ncw)

    # Checks that oppose the filler bits, after the layer sweep that every run times
    if opts.filler:
        for kb in (6, 8, 9):
            for layers in (30, 42):
                e = e_for_layers(96, kb, layers, rng)
                w.burst(96, kb, e, 10, group96, modes=["oppose"] * group96)
        w.burst(48, 6, 2208, 8, lanes // 48, modes=["oppose"] * (lanes // 48))
        w.write(pathlib.Path(opts.out))
        return

    w.burst(96, 8, 48 * 96, 6, group96)
    w.burst(96, 10, 9240, 8, 1)
    w.burst(96, 9, 2400, 1, group96, snr=1.0)
    w.burst(96, 6, 1000, 2, 1, snr=6.0)

    # Groups of every size at Z = 96, and a partial first group
    if group96 > 1:
        for ncw in range(1, group96 + 2):
            kb = int(rng.choice(ldpc.KB_SET))
            e = e_for_layers(96, kb, int(rng.integers(4, 43)), rng)
            w.burst(96, kb, e, 8, ncw)

    # A codeword that never converges, then at once another lifting size
    w.burst(96, 10, 9240, 16, 1, modes=["random"])
    w.burst(48, 6, 1200, 6, lanes // 48 + 1)
    w.burst(192 if lanes >= 192 else 48, 9, 2400 if lanes >= 192 else 1600, 6, 2)
    if lanes >= 384:
        w.burst(384, 10, 16170 - 16170 % 8, 8, 1)
        w.burst(384, 6, 18432, 5, 1, modes=["random"])
        w.burst(96, 6, 800, 6, 3)

        # Four largest codewords that run every iteration, timed with the
        # ports at full rate, at 40 and at 42 layers
        w.burst(384, 10, 18432, 10, 4, kill=TIMED, modes=["random"] * 4)
        w.burst(384, 8, 18432, 10, 4, kill=TIMED, modes=["random"] * 4)

    # One wrong parity bit at full confidence per codeword, at 42 layers and fewer
    w.burst(96, 10, 9240, 6, group96, modes=["flip"] * group96)
    w.burst(96, 8, 3000, 6, 1, modes=["flip"])

    # Streams that end early: empty groups after some or none with codewords
    w.burst(96, 9, 2000, 6, 3 * group96, sent_groups=1, empty_groups=2)
    w.burst(96, 6, 1200, 6, group96 + 1, sent_groups=0, empty_groups=1)
    w.burst(48, 8, 1600, 6, lanes // 48 + 1, sent_groups=1, empty_groups=1)

    # Kill before the groups, during a decode, during the output
    w.burst(96, 8, 3000, 10, group96 + 1, kill=KILL_HEADER)
    w.burst(96, 9, 4000, 12, 2 * group96 + 1, kill=KILL_DECODE, kill_arg=int(rng.integers(5, 300)))
    w.burst(96, 6, 2000, 6, 2 * group96, kill=KILL_OUTPUT, kill_arg=int(rng.integers(1, 12)))
    w.burst(96, 10, 4800, 6, 1)

    # Reset in mid-decode, then a burst in the first cycle after it
    w.burst(96, 10, 9240, 10, group96, kill=RESET_DECODE, kill_arg=int(rng.integers(20, 600)),
            snr=0.3)
    w.burst(48, 8, 2000, 6, 2)

    w.write(pathlib.Path(opts.out))


if __name__ == "__main__":
    main()
