#!/usr/bin/env python3
"""Stimulus and expected pool contents for the deinterleaver testbench."""

import argparse
import pathlib

import numpy as np

POOL_COLS = 104
QM = {0: 2, 1: 4, 2: 6, 3: 8}


def symbol_groups(lanes):
    """Groups that one 256-QAM symbol of 770 carriers can finish at Z=48 and E=8Z."""
    return 1 + -(-(770 * 8 - 8 * 48) // (8 * lanes))


def rate_recover(llr, qm, z, kb, e, llr_w):
    """Combined LLR per circular-buffer position of one codeword.

    llr[j, i] is bit i of QAM symbol j. Stream bit i*(E/Qm)+j is bit i of
    symbol j; stream bit e lands on buffer position e mod Ncb. Copies of one
    position combine by saturating addition in arrival order (symbol, then bit).
    Returns the values and a mask of positions that some stream bit reached.
    """
    ns = e // qm
    ncb = (40 + kb) * z
    limit = (1 << (llr_w - 1)) - 1
    j = np.repeat(np.arange(ns), qm)
    i = np.tile(np.arange(qm), ns)
    pos = (i * ns + j) % ncb
    val = llr[:ns, :qm].reshape(-1).astype(np.int64)
    order = np.argsort(pos, kind="stable")
    pos_sorted = pos[order]
    val_sorted = val[order]
    first = np.ones(len(pos_sorted), dtype=bool)
    first[1:] = pos_sorted[1:] != pos_sorted[:-1]
    group_start = np.maximum.accumulate(np.where(first, np.arange(len(pos_sorted)), 0))
    rank = np.arange(len(pos_sorted)) - group_start
    acc = np.zeros(ncb, dtype=np.int64)
    reached = np.zeros(ncb, dtype=bool)
    for k in range(rank.max() + 1):
        sel = rank == k
        p = pos_sorted[sel]
        if k == 0:
            acc[p] = val_sorted[sel]
            reached[p] = True
        else:
            acc[p] = np.clip(acc[p] + val_sorted[sel], -limit, limit)
    return acc, reached


def groups_of(ncw, per_group):
    q, r = divmod(ncw, per_group)
    sizes = ([r] if r else []) + [per_group] * q
    base = 0
    out = []
    for size in sizes:
        out.append((base, size))
        base += size
    return out


def burst(rng, lanes, llr_w, qam, zc, kb, e, ncw, pad, kill_at=-1, reset_at=-1, seq=0):
    qm = QM[qam]
    z = 48 << zc
    ns = e // qm
    limit = (1 << (llr_w - 1)) - 1
    nsym = ncw * ns + pad
    llr = np.zeros((nsym, 8), dtype=np.int64)
    llr[:, :qm] = rng.integers(-limit, limit + 1, size=(nsym, qm))
    ncb = (40 + kb) * z
    wrapped = e > ncb
    stored = (40 + kb) if wrapped else -(-e // z)
    p = min(e, ncb) - (kb - 2) * z
    layers = min(42, max(4, -(-p // z)))
    per_group = lanes // z
    groups = []
    for base, size in groups_of(ncw, per_group):
        pool = np.zeros((stored, lanes), dtype=np.int64)
        for slot in range(size):
            cw = base + slot
            acc, reached = rate_recover(llr[cw * ns:(cw + 1) * ns], qm, z, kb, e, llr_w)
            acc = np.where(reached, acc, 0)
            for t in range(stored):
                pool[t, slot * z:(slot + 1) * z] = acc[t * z:(t + 1) * z]
        groups.append(dict(stored=stored, group_cw=size, cw_base=base, wrapped=int(wrapped),
                           layers=layers, last=int(base + size == ncw), pool=pool))
    return dict(seq=seq, qam=qam, zc=zc, kb=kb, e=e, ncw=ncw, llr=llr, kill_at=kill_at,
                reset_at=reset_at, groups=groups)


def random_burst(rng, lanes, llr_w, seq, qam=None, zc=None, max_e=3000):
    qam = int(rng.integers(0, 4)) if qam is None else qam
    zmax = {96: 1, 192: 2, 384: 3}[lanes]
    zc = int(rng.integers(0, min(zmax, 1) + 1)) if zc is None else zc
    kb = int(rng.choice([6, 8, 9, 10]))
    qm = QM[qam]
    z = 48 << zc
    low = (kb + 2) * z
    e = int(rng.integers(low, max(low, max_e) + 1))
    e -= e % qm
    if e < low:
        e += qm
    ncw = int(rng.integers(1, 6))
    pad = int(rng.integers(0, 40))
    return burst(rng, lanes, llr_w, qam, zc, kb, e, ncw, pad, seq=seq)


def scenario(name, rng, lanes, llr_w):
    if name == "formats":
        return [burst(rng, lanes, llr_w, 2, 3, 10, 16170, 2, 37, seq=1),
                burst(rng, lanes, llr_w, 3, 2, 8, 5760, 3, 11, seq=2),
                burst(rng, lanes, llr_w, 1, 1, 10, 9240, 5, 3, seq=3)]
    if name == "wrap":
        return [burst(rng, lanes, llr_w, 3, 0, 10, 18432, 2, 5, seq=7),
                burst(rng, lanes, llr_w, 0, 0, 6, 18432, 1, 0, seq=8),
                burst(rng, lanes, llr_w, 1, 1, 10, 9240, 1, 9, seq=9)]
    if name == "rowstart":
        # E chosen so that rows 1 and up start inside a chunk of a wrapped buffer
        return [burst(rng, lanes, llr_w, 2, 0, 6, 2700, 3, 5, seq=10),
                burst(rng, lanes, llr_w, 0, 1, 10, 5000, 2, 0, seq=11),
                burst(rng, lanes, llr_w, 3, 0, 8, 5600, 9, 2, seq=12)]
    if name == "orders":
        return [random_burst(rng, lanes, llr_w, seq=20 + n, qam=n % 4) for n in range(8)]
    if name == "groups":
        return [burst(rng, lanes, llr_w, 3, 0, 6, 384, 11, 21, seq=30),
                burst(rng, lanes, llr_w, 2, 1, 9, 1110, 6, 4, seq=31),
                burst(rng, lanes, llr_w, 0, 0, 8, 482, 7, 1, seq=32)]
    if name == "full":
        return [burst(rng, lanes, llr_w, 3, 0, 10, 2400, 9, 0, seq=40),
                burst(rng, lanes, llr_w, 1, 1, 6, 2016, 5, 2, seq=41)]
    if name == "depth":
        # Smallest groups (8 columns each), so the pool holds more groups than
        # the group path and the hold is not the pool's. The second burst checks
        # that the unit carries on afterwards.
        per_group = lanes // 48
        ngroups = symbol_groups(lanes) + 4
        if (symbol_groups(lanes) + 3) * 8 > POOL_COLS:
            raise SystemExit("depth: the pool would hold the demapper before the group path")
        return [burst(rng, lanes, llr_w, 3, 0, 6, 384, ngroups * per_group, 3, seq=70),
                burst(rng, lanes, llr_w, 2, 0, 9, 1302, 4, 6, seq=71)]
    if name == "kill":
        first = burst(rng, lanes, llr_w, 2, 0, 9, 1302, 6, 10, seq=50)
        ns = first["e"] // QM[first["qam"]]
        first["kill_at"] = int(rng.integers(ns // 2, 4 * ns))
        return [first, burst(rng, lanes, llr_w, 1, 1, 8, 1200, 3, 5, seq=51)]
    if name == "reset":
        first = burst(rng, lanes, llr_w, 3, 0, 10, 3000, 4, 0, seq=60)
        first["reset_at"] = int(rng.integers(100, 900))
        # a burst without data (missed or late upstream) passes as header and trailer
        empty = burst(rng, lanes, llr_w, 1, 0, 8, 960, 2, 0, seq=62)
        empty["llr"] = empty["llr"][:0]
        empty["groups"] = []
        return [first, empty, burst(rng, lanes, llr_w, 2, 1, 10, 2400, 3, 7, seq=61)]
    raise SystemExit(f"unknown scenario {name}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", help="one scenario, or a comma list chosen by seed")
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)
    plan = opts.scenario.split(",")
    name = plan[(opts.seed - 1) % len(plan)]
    bursts = scenario(name, rng, opts.lanes, opts.llr_w)
    out = pathlib.Path(opts.out)
    # testbench settings: decoder hold, pool-full and kill expectations, and the
    # group at whose claim the demapper must be held when the decoder takes no
    # DATA beat (two open groups behind a full output queue), with the first
    # symbol of every group of burst 0
    settings = {"full": (3000, 1, 0), "kill": (0, 0, 1)}.get(name, (0, 0, 0))
    depth_group = symbol_groups(opts.lanes) + 3 if name == "depth" else 0
    starts = []
    first = 0
    ns = bursts[0]["e"] // QM[bursts[0]["qam"]]
    for g in bursts[0]["groups"]:
        starts.append(first)
        first += g["group_cw"] * ns
    (out / "settings.txt").write_text(
        f"{name} {settings[0]} {settings[1]} {settings[2]} {depth_group}\n"
        f"{len(starts)} {' '.join(str(v) for v in starts)}\n")
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as exp:
        for n, b in enumerate(bursts):
            stim.write(f"B {b['seq']} {b['qam']} {b['zc']} {b['kb']} {b['e']} {b['ncw']} "
                       f"{len(b['llr'])} {b['kill_at']} {b['reset_at']}\n")
            for row in b["llr"]:
                stim.write(" ".join(str(v) for v in row) + "\n")
            for g in b["groups"]:
                exp.write(f"G {n} {g['stored']} {g['group_cw']} {g['cw_base']} {g['wrapped']} "
                          f"{g['layers']} {g['last']}\n")
                for col in g["pool"]:
                    exp.write(" ".join(str(v) for v in col) + "\n")
            exp.write(f"T {n}\n")
        stim.write("E\n")
        exp.write("E\n")


if __name__ == "__main__":
    main()
