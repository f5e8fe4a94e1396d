#!/usr/bin/env python3
"""Writes posts.txt and build.txt for tb_soft_limits: soft-field posts around SOFT_ENTRIES."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ssn_model import regs  # noqa: E402

# Descriptors stay outstanding, so we reset the block before the queue could fill
BATCH = 8


def descriptor(z, ncw, soft, sbuf):
    # E = (kb + 2)·Z at 256-QAM is one QAM symbol per lane, so the largest ncw fits 255 symbols
    text = (f"slot=2000 win=256 ant=0b1 nfft=1024 cp=1/8 nsym=255 qam=256 z={z} kb=6 ncw={ncw} "
            f"e={8 * z} iters=10 coef=0")
    d = regs.parse_descriptor(text)
    d.soft, d.sbuf = soft, sbuf
    return d


def cases(lanes, entries):
    store, combine = regs.SOFT_STORE, regs.SOFT_COMBINE
    out = []
    for z in (48, 96, 192, 384):
        if z > lanes:
            continue
        per = lanes // z
        for mode in (store, combine):
            if entries == 0:
                out += [descriptor(z, 1, mode, 0), descriptor(z, per, mode, 0)]
                continue
            middle = entries // 2
            # One group in the last entry, full and with one codeword, then two groups there
            out += [descriptor(z, 1, mode, entries - 1), descriptor(z, per, mode, entries - 1),
                    descriptor(z, per + 1, mode, entries - 1)]
            # Every entry from 0 and from the middle, the last group full, then one codeword more
            out += [descriptor(z, per * entries, mode, 0), descriptor(z, per * entries + 1, mode, 0),
                    descriptor(z, per * (entries - middle), mode, middle),
                    descriptor(z, per * (entries - middle) + 1, mode, middle)]
            # The largest sbuf with one codeword
            out.append(descriptor(z, 1, mode, 15))
        # With soft off the fields are ignored, and mode 3 is reserved
        out += [descriptor(z, per * 16 + 1, regs.SOFT_OFF, 15), descriptor(z, 1, 3, 0)]
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--nant", type=int, default=2)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--depth", type=int, default=16)
    parser.add_argument("--soft-entries", type=int, default=regs.SOFT_ENTRIES)
    opts = parser.parse_args()

    posts = cases(opts.lanes, opts.soft_entries)
    order = np.random.default_rng(opts.seed).permutation(len(posts))
    lines, accepted, refused = [], 0, 0
    limit = min(BATCH, opts.depth - 1)
    for index in order:
        d = posts[index]
        legal = regs.desc_legal(d, opts.nant, opts.lanes, opts.soft_entries)
        if legal and accepted == limit:
            lines.append("reset")
            accepted = 0
        accepted += legal
        refused += not legal
        words = " ".join(f"{w:08x}" for w in regs.desc_words(d))
        lines.append(f"post {words} {int(legal)} soft={regs.SOFT_NAMES[d.soft]} sbuf={d.sbuf} z={d.z} "
                     f"ncw={d.ncw} groups={d.groups(opts.lanes)}")
    with open("posts.txt", "w") as f:
        f.write("\n".join(lines) + "\n")
    with open("build.txt", "w") as f:
        f.write(f"{regs.build_word(opts.nant, opts.llr_w, opts.lanes, opts.depth, opts.soft_entries):08x}\n")
    print(f"{len(posts)} posts, {len(posts) - refused} accepted, {refused} refused, "
          f"{lines.count('reset')} resets between them")
    return 0


if __name__ == "__main__":
    sys.exit(main())
