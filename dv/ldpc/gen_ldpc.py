#!/usr/bin/env python3
"""Decoder testbench stimulus, model results and iteration-end cycles."""

import argparse
import copy
import os
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
ROOT = pathlib.Path(os.environ.get("SSN_ROOT", pathlib.Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "rtl" / "ldpc"))

from ssn_model import ldpc, soft  # noqa: E402
import gen_ssn_ldpc_table as table  # noqa: E402

Z_CODE = {48: 0, 96: 1, 192: 2, 384: 3}
KILL_NONE, KILL_HEADER, KILL_DECODE, KILL_OUTPUT, RESET_DECODE, TIMED = range(6)
# Soft-buffer events around group kill_arg of a burst: a kill long after the
# previous load's columns were freed, a kill while its load waits on the pool
# port, a drop bit right after the previous load's columns were freed, a
# reset with the decoder idle before the burst, a kill kill_wait cycles after
# the previous load's last column is freed (before it when negative), and a
# drop bit right after the previous load's columns were freed with a kill
# during the next load
KILL_LOAD_BEFORE, KILL_LOAD_DURING, DROP_LOAD_BEFORE, RESET_IDLE, KILL_LOAD_END, \
    DROP_KILL_DURING = range(6, 12)
KILLS = (KILL_LOAD_BEFORE, KILL_LOAD_DURING, KILL_LOAD_END, DROP_KILL_DURING)
DROP_FLAG = 1 << 5
# Kill times around the free of a load's last column, which the testbench
# keeps in the cycle the load ends
KILL_WAITS = range(-3, 5)
# What a soft load leaves in its entry: every column it reads, nothing (drop
# bit), an entry not valid with free LLRs (kill during the load), or one of
# the last two by the timing of a kill at the load's end
WRITE_NONE, WRITE_ALL, WRITE_CUT, WRITE_END = range(4)


class SoftLoad:
    """The model's view of one group's pass through the soft buffer.

    y holds the decoder input of buffer columns 0 to S - 1, which a load that
    writes also leaves in its entry, and high and low the positions whose sum
    saturated. checked is false for a load that a kill cuts short, whose
    decoder input the specification leaves free.
    """

    def __init__(self, buffer, mode, entry, z, kb, x):
        self.combine = mode == soft.COMBINE and buffer.matches(entry, z, kb, len(x))
        self.checked = True
        self.write = WRITE_ALL
        self.entry = entry
        self.high = self.low = ()
        if self.combine:
            before = buffer.read(entry, len(x), z, x.shape[1])
            self.y = buffer.add(before, x)
            self.high = np.nonzero(before + x > buffer.top)
            self.low = np.nonzero(before + x < -buffer.top)
        else:
            self.y = np.asarray(x, dtype=np.int64).copy()
        self.records = None

    def settle(self, buffer, cut=None):
        """Entry record after the load, and after it once a kill cuts it."""
        after = copy.copy(buffer.records[self.entry])
        self.records = (after, copy.copy(cut.records[self.entry]) if cut else after)

    def lines(self, tag, lanes):
        count, stored, z = self.y.shape

        def positions(hits):
            if not len(hits):
                return []
            cw, col, lane = hits
            return [int(c) * lanes + int(w) * z + int(r) for w, c, r in zip(cw, col, lane)]

        high, low = positions(self.high), positions(self.low)
        fields = [int(self.combine), int(self.checked), self.write]
        for record in self.records:
            fields += [int(record.valid), Z_CODE.get(record.z, 0), record.kb, record.count,
                       record.held]
        out = [f"{tag} " + " ".join(str(f) for f in fields) + f" {len(high)} {len(low)}"]
        for t in range(stored):
            out.append(" ".join(str(int(v)) for v in self.y[:, t, :].reshape(-1)))
        out.append(" ".join(str(p) for p in high + low))
        return out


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


def noisy_llrs(stream, snr, llr_w, rng):
    top = 2 ** (llr_w - 1) - 1
    sigma2 = 10 ** (-snr / 10)
    y = (1 - 2 * stream.astype(float)) + rng.normal(0, np.sqrt(sigma2), stream.size)
    # the demapper's step halves with every added bit
    scale = 0.5 * 2.0 ** (llr_w - 6)
    return np.clip(np.round(scale * 2 * y / sigma2), -top, top).astype(np.int64)


class Block:
    """The codewords of one transport block, sent once and then again."""

    def __init__(self, z, kb, ncw, rng):
        self.z = z
        self.kb = kb
        self.ncw = ncw
        self.codewords = [ldpc.encode(ldpc.attach_crc(rng.integers(0, 2, kb * z - 16)), z, kb)
                          for _ in range(ncw)]

    def receive(self, e, llr_w, rng, modes, snrs):
        """Decoder input (52, z) of every codeword of one transmission."""
        top = 2 ** (llr_w - 1) - 1
        apps = []
        for cw, mode, snr in zip(self.codewords, modes, snrs):
            if mode == "random":
                llr = rng.integers(-top, top + 1, e)
            else:
                llr = noisy_llrs(ldpc.rate_match(cw, self.z, self.kb, e), snr, llr_w, rng)
            apps.append(ldpc.rate_recover(llr, self.z, self.kb, e, llr_w))
        return apps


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
            llr = noisy_llrs(stream, snr, llr_w, rng)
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
    def __init__(self, lanes, llr_w, rng, entries=0):
        self.lanes = lanes
        self.llr_w = llr_w
        self.rng = rng
        self.stim = []
        self.expect = []
        self.seq = 0
        self.summary = []
        self.layers = set()
        self.entries = entries
        self.soft = soft.SoftBuffer(entries, lanes, llr_w) if entries else None
        self.doubt = None
        self.settle = None
        # combined sums beyond the largest LLR, positive and negative
        self.saturated = [0, 0]

    def header(self, z, kb, e, iters, ncw, kill, kill_arg, mode=soft.OFF, sbuf=None, flags_in=0,
               fullrate=0, kill_wait=0):
        seq = self.seq
        self.seq = (self.seq + 7) % 256
        if sbuf is None:
            # an entry number that a burst with soft off must ignore
            sbuf = 5 * len(self.summary) % 16
        self.stim.append(f"B {seq} {Z_CODE[z]} {kb} {e} {iters} {ncw} {kill} {kill_arg} "
                         f"{mode} {sbuf} {flags_in} {fullrate} {kill_wait}")
        return seq

    def group(self, size, base, stored, wrapped, layers, last, apps, z):
        top = 2 ** (self.llr_w - 1) - 1
        self.stim.append(f"G {size} {base} {stored} {int(wrapped)} {layers} {last}")
        pool = self.rng.integers(-top, top + 1, (stored, self.lanes))
        for i, app in enumerate(apps):
            pool[:, i * z:(i + 1) * z] = app
        for t in range(stored):
            self.stim.append(" ".join(str(int(v)) for v in pool[t]))

    def results(self, seq, kb, words, combined=0, mismatch=0, other=None):
        """Expected beats: hard decisions per codeword, then the trailer's soft flags.

        other holds the words and flags of a second outcome that the testbench
        accepts instead, chosen by the burst's first data beat.
        """
        self.expect.append(f"H {seq}")
        tags = [("W", "F", words, combined, mismatch)]
        if other:
            tags.append(("V", "Y") + other)
        for word_tag, flag_tag, burst_words, burst_combined, burst_mismatch in tags:
            for i, (info, count, conv) in enumerate(burst_words):
                self.expect.append(f"{word_tag} {seq} {i} {count} {int(conv)}")
                for c in range(kb):
                    value = int("".join(str(int(b)) for b in info[c][::-1]), 2)
                    self.expect.append(f"{value:x}")
            self.expect.append(f"{flag_tag} {seq} {burst_combined} {burst_mismatch}")

    def burst(self, z, kb, e, iters, ncw, kill=KILL_NONE, kill_arg=0, modes=None, snr=None,
              sent_groups=None, empty_groups=0):
        """One burst. With sent_groups, only that many groups carry codewords and
        empty_groups empty ones (group_cw = 0) follow, as when the stream ends early."""
        group = self.lanes // z
        stored, wrapped = stored_columns(z, kb, e)
        layers = ldpc.layers_run(z, kb, e)
        seq = self.header(z, kb, e, iters, ncw, kill, kill_arg)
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
            self.group(size, base, stored, wrapped, layers, last,
                       [words[base + i].app[cols] for i in range(size)], z)
            base += size
        self.stim.append("T")
        words = words[:base]
        self.results(seq, kb, [(w.info, w.count, w.conv) for w in words])
        if kill == TIMED:
            assert all(w.count == iters and not w.conv for w in words)
        if kill in (KILL_NONE, TIMED) and base:
            self.layers.add(layers)
        self.summary.append((z, kb, e, layers, ncw, [w.count for w in words],
                             [int(w.conv) for w in words], kill))

    def soft_burst(self, block, e, iters, mode, sbuf, kill=KILL_NONE, kill_arg=0, modes=None,
                   snr=None, fullrate=0, data=True, kill_wait=0):
        """One transmission of a block with soft on (or off, naming sbuf all the same).

        Without data only the header and the trailer pass, as for a burst
        that was missed, late or aborted in the queue.

        The pool carries each codeword's own LLRs x, and the decoder input
        and the entries follow the soft-buffer model, which sees the burst's
        events in the order the testbench makes them happen.
        """
        z, kb, ncw = block.z, block.kb, block.ncw
        stored, wrapped = stored_columns(z, kb, e)
        assert stored == soft.stored_columns(z, kb, e)
        layers = ldpc.layers_run(z, kb, e)
        sizes = soft.group_sizes(ncw, z, self.lanes)
        entries = range(sbuf, sbuf + len(sizes))
        loaded = sizes if data else []
        if mode != soft.OFF:
            assert sbuf + len(sizes) <= self.entries, "burst beyond the soft buffer"
        flags_in = DROP_FLAG if kill in (DROP_LOAD_BEFORE, DROP_KILL_DURING) else 0
        seq = self.header(z, kb, e, iters, ncw, kill, kill_arg, mode, sbuf, flags_in, fullrate,
                          kill_wait)
        modes = modes or ["noise"] * ncw
        snrs = [snr if snr is not None else float(self.rng.uniform(1.5, 3.0)) for _ in range(ncw)]
        apps = block.receive(e, self.llr_w, self.rng, modes, snrs)
        own = [np.stack([soft.own_llrs(app, z, kb, e) for app in apps[base:base + size]])
               for base, size in zip(np.cumsum([0] + loaded[:-1]), loaded)]
        if kill == RESET_IDLE:
            self.soft.reset()

        # A kill right after a load's last column leaves the entry either not
        # valid or as the load wrote it. A burst that loads it then has two
        # outcomes, of which the testbench picks one by the cycles it sees the
        # load end and the kill arrive, and only a store header over the entry
        # settles the model again.
        other = None
        other_loads = [None] * len(own)
        if self.doubt is not None and mode != soft.OFF and self.doubt in entries:
            assert data
            if mode == soft.STORE:
                self.doubt = None
            else:
                alternative = copy.deepcopy(self.soft)
                alternative.cut(self.doubt)
                *other, other_loads = self.transmit(alternative, own, mode, sbuf, z, kb, ncw,
                                                    layers, iters, kill, kill_arg)
                other = tuple(other)
                self.settle = self.doubt
                self.doubt = None
        elif self.settle is not None and mode != soft.OFF and self.settle in entries:
            assert mode == soft.STORE, "only a store settles an entry with two outcomes"
            self.settle = None
        words, combined, mismatch, loads = self.transmit(self.soft, own, mode, sbuf, z, kb, ncw,
                                                         layers, iters, kill, kill_arg)
        if kill == KILL_LOAD_END and mode != soft.OFF:
            assert self.doubt is None and self.settle is None and kill_arg > 0
            self.doubt = sbuf + kill_arg - 1

        for gi, size in enumerate(loaded):
            self.group(size, sum(sizes[:gi]), stored, wrapped, layers, int(gi == len(sizes) - 1),
                       own[gi], z)
            for tag, load in (("S", loads[gi]), ("A", other_loads[gi])):
                if load is not None:
                    self.stim += load.lines(tag, self.lanes)
        self.stim.append("T")
        self.results(seq, kb, words, combined, mismatch, other)
        if kill not in KILLS and data:
            self.layers.add(layers)
        self.summary.append((z, kb, e, layers, ncw, [w[1] for w in words],
                             [int(w[2]) for w in words], kill))
        tag = {soft.OFF: "off", soft.STORE: "store", soft.COMBINE: "combine"}[mode]
        print(f"  soft {tag} sbuf={sbuf} S={stored} combined={combined} mismatch={mismatch}"
              + (" or other outcome" if other else ""))

    def transmit(self, buffer, own, mode, sbuf, z, kb, ncw, layers, iters, kill, kill_arg):
        """Loads and decodes of one burst on a soft buffer: words, trailer flags and
        the soft loads of its groups (None for a group that no soft load takes)."""
        buffer.header(mode, sbuf, z, ncw)
        flags = soft.BurstFlags()
        words = []
        loads = []
        killed = kill in KILLS
        for gi, x in enumerate(own):
            entry = sbuf + gi
            during = kill in (KILL_LOAD_DURING, DROP_KILL_DURING) and gi == kill_arg
            loaded = mode != soft.OFF and (during or not (killed and gi >= kill_arg))
            loads.append(SoftLoad(buffer, mode, entry, z, kb, x) if loaded else None)
            if during and mode != soft.OFF:
                # The load began before the kill, so it found its entry matching or not
                match = mode == soft.COMBINE and buffer.matches(entry, z, kb, len(x))
                flags.add(soft.Load(x, match, mode == soft.COMBINE and not match))
                buffer.cut(entry, kill == DROP_KILL_DURING)
                loads[-1].checked = False
                loads[-1].write = WRITE_NONE if kill == DROP_KILL_DURING else WRITE_CUT
                loads[-1].settle(buffer)
            if killed and gi >= kill_arg:
                # never decoded in full: any beat that leaves is checked against x
                y = x
            else:
                drop = kill == DROP_LOAD_BEFORE and gi >= kill_arg
                if buffer is self.soft and mode == soft.COMBINE and buffer.matches(entry, z, kb,
                                                                                   len(x)):
                    total = buffer.read(entry, len(x), z, x.shape[1]) + x
                    self.saturated[0] += int(np.count_nonzero(total > buffer.top))
                    self.saturated[1] += int(np.count_nonzero(total < -buffer.top))
                load = buffer.load(mode, entry, z, kb, x, drop)
                flags.add(load)
                y = load.y
                if loads[-1] is not None:
                    assert np.array_equal(loads[-1].y, y)
                    cut = None
                    if drop:
                        loads[-1].write = WRITE_NONE
                    elif kill == KILL_LOAD_END and gi == kill_arg - 1:
                        loads[-1].write = WRITE_END
                        cut = copy.deepcopy(buffer)
                        cut.cut(entry)
                    loads[-1].settle(buffer, cut)
            app = np.stack([soft.decoder_input(v, z, kb, self.llr_w) for v in y])
            hard, count, conv = ldpc.decode_fixed(app, z, kb, layers, iters, self.llr_w)
            for i in range(len(x)):
                words.append((hard[i, :kb * z].reshape(kb, z), int(count[i]), bool(conv[i])))
        return words, int(flags.combined), int(flags.mismatch), loads

    def write(self, folder):
        # layer counts that the run must decode, and whether 42 is among them
        head = [f"L {len(self.layers)} {int(42 in self.layers)}"]
        (folder / "stim.txt").write_text("\n".join(head + self.stim + ["E"]) + "\n")
        (folder / "expect.txt").write_text("\n".join(self.expect + ["E"]) + "\n")
        rows = table.committed_rows()
        lines = []
        for lr in range(4, 43):
            ends = table.iteration_end_times(rows, lr, 17)
            lines.append(f"{lr} " + " ".join(str(t) for t in ends))
        (folder / "cycles.txt").write_text("\n".join(lines) + "\n")
        for row in self.summary:
            print("burst z=%d kb=%d e=%d layers=%d ncw=%d iters=%s conv=%s kill=%d" % row)


def e_for_cols(z, kb, cols, rng):
    """A transmitted length (multiple of 8) that reaches exactly that many buffer columns."""
    lo = max((cols - 1) * z + 1, (kb + 2) * z)
    hi = min(cols * z, ldpc.ncb(z, kb))
    e = int(rng.integers(-(-lo // 8), hi // 8 + 1)) * 8
    assert soft.stored_columns(z, kb, e) == cols, (z, kb, cols, e)
    return e


def mixed(ncw):
    """Random LLRs for the first codeword, noise for the rest."""
    return ["random"] + ["noise"] * (ncw - 1)


def soft_bursts(w, rng):
    """Stores and combines on the soft buffer: chains, hazards, kills, drops and reset."""
    lanes = w.lanes
    g48 = lanes // 48
    g96 = lanes // 96
    store, combine, off = soft.STORE, soft.COMBINE, soft.OFF
    assert w.entries >= 8
    last = w.entries - 1

    # Combine into an entry never stored since reset, then into what it wrote
    blk = Block(96, 8, g96, rng)
    w.soft_burst(blk, e_for_cols(96, 8, 20, rng), 8, combine, last, snr=2.0)
    w.soft_burst(blk, e_for_cols(96, 8, 14, rng), 8, combine, last, snr=2.0)

    # A store and three combines, shorter, wrapped and in between, Z = 96, kb = 10
    blk = Block(96, 10, g96 + 1, rng)
    w.soft_burst(blk, e_for_cols(96, 10, 30, rng), 8, store, 0, modes=mixed(blk.ncw), snr=1.5)
    w.soft_burst(blk, e_for_cols(96, 10, 16, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)
    e = int(rng.integers(ldpc.ncb(96, 10) // 8 + 1, 18432 // 8 + 1)) * 8
    w.soft_burst(blk, e, 8, combine, 0, modes=mixed(blk.ncw), snr=-3.0)
    w.soft_burst(blk, e_for_cols(96, 10, 24, rng), 8, combine, 0, snr=2.0)

    # Entries that held a longer record of another block, then a short store at
    # Z = 48, kb = 9 and a longer combine, which must read the stale columns as 0
    old = Block(96, 10, g96 + 1, rng)
    w.soft_burst(old, ldpc.ncb(96, 10) + 96, 6, store, 2, modes=["random"] * old.ncw)
    blk = Block(48, 9, g48 + 1, rng)
    w.soft_burst(blk, e_for_cols(48, 9, 12, rng), 8, store, 2, modes=mixed(blk.ncw), snr=3.5)
    w.soft_burst(blk, e_for_cols(48, 9, 30, rng), 8, combine, 2, modes=mixed(blk.ncw), snr=1.0)
    w.soft_burst(blk, e_for_cols(48, 9, 20, rng), 8, combine, 2, snr=2.0)

    # Back to back on one entry at full rate: the shortest groups (kb = 6,
    # E = 8·Z), then odd column counts; one iteration keeps the loads close
    blk = Block(48, 6, g48, rng)
    for mode in (store, combine, combine):
        w.soft_burst(blk, 8 * 48, 1, mode, last, modes=["random"] * blk.ncw, fullrate=1)
    blk = Block(96, 9, g96, rng)
    for mode, cols in ((store, 11), (combine, 13), (combine, 11)):
        w.soft_burst(blk, e_for_cols(96, 9, cols, rng), 1, mode, last - 1,
                     modes=["random"] * blk.ncw, fullrate=1)

    # A burst with soft off between a store and its combine leaves the entry
    # alone, and so does its drop bit
    blk = Block(96, 6, g96, rng)
    w.soft_burst(blk, e_for_cols(96, 6, 15, rng), 8, store, 5, snr=1.0)
    w.soft_burst(blk, e_for_cols(96, 6, 20, rng), 8, off, 5, modes=["random"] * blk.ncw)
    w.soft_burst(blk, e_for_cols(96, 6, 17, rng), 8, off, 5, DROP_LOAD_BEFORE, 0,
                 modes=["random"] * blk.ncw)
    w.soft_burst(blk, e_for_cols(96, 6, 18, rng), 8, combine, 5, snr=1.0)

    # Kills around the loads of a three-group burst, kb = 8: a combine killed
    # before its second load, a store killed there (its header cleared the
    # rest of its range), and a combine killed while its second load waits
    blk = Block(48, 8, 2 * g48 + 1, rng)
    w.soft_burst(blk, e_for_cols(48, 8, 14, rng), 8, store, 4, modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 8, 18, rng), 8, combine, 4, KILL_LOAD_BEFORE, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 8, 12, rng), 8, combine, 4, modes=mixed(blk.ncw), snr=2.5)
    blk = Block(48, 8, 2 * g48 + 1, rng)
    w.soft_burst(blk, e_for_cols(48, 8, 16, rng), 8, store, 4, KILL_LOAD_BEFORE, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 8, 14, rng), 8, combine, 4, modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 8, 20, rng), 8, combine, 4, KILL_LOAD_DURING, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 8, 14, rng), 8, combine, 4, modes=mixed(blk.ncw), snr=2.5)

    # A store whose header reaches the decoder while the burst before it still
    # loads the first entry of its range, killed before any load of its own
    blk = Block(96, 10, 2 * g96, rng)
    w.soft_burst(blk, e_for_cols(96, 10, 20, rng), 8, store, 0, modes=mixed(blk.ncw), snr=2.5,
                 fullrate=1)
    other = Block(96, 8, 2 * g96, rng)
    w.soft_burst(other, e_for_cols(96, 8, 20, rng), 8, store, 1, KILL_LOAD_BEFORE, 0, fullrate=1)
    w.soft_burst(blk, e_for_cols(96, 10, 22, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)

    # Combines into records that differ from the group in kb alone, in z alone
    # and in the codeword count alone, the last followed by a combine into
    # what it stored
    def differs(entry, z, kb, count):
        record = w.soft.records[entry]
        changed = [record.z != z, record.kb != kb, record.count != count]
        assert record.valid and changed.count(True) == 1

    differs(3, 48, 8, g48)
    w.soft_burst(Block(48, 8, g48, rng), e_for_cols(48, 8, 12, rng), 8, combine, 3, snr=2.5)
    differs(4, 96, 8, 1)
    w.soft_burst(Block(96, 8, 1, rng), e_for_cols(96, 8, 12, rng), 8, combine, 4, snr=2.5)
    differs(6, 48, 8, 1)
    probe = Block(48, 8, 1, rng)
    w.soft_burst(probe, e_for_cols(48, 8, 13, rng), 8, combine, 6, modes=["random"])
    w.soft_burst(probe, e_for_cols(48, 8, 13, rng), 8, combine, 6, modes=["random"])

    # A drop bit set before the second load: decoded from the sum, written
    # nowhere, as the next combine shows
    w.soft_burst(blk, e_for_cols(96, 10, 18, rng), 8, combine, 0, DROP_LOAD_BEFORE, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(96, 10, 16, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)

    # A drop bit set before the second load and a kill while that load waits:
    # the entry stays as it was
    w.soft_burst(blk, e_for_cols(96, 10, 17, rng), 8, combine, 0, DROP_KILL_DURING, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(96, 10, 15, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)

    # Reset with valid entries, then combines
    w.soft_burst(blk, e_for_cols(96, 10, 18, rng), 8, combine, 0, RESET_IDLE,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(96, 10, 14, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)

    # A store without data still clears its range, a combine without data
    # leaves it alone
    w.soft_burst(Block(96, 8, 2 * g96, rng), 2400, 8, store, 0, data=False)
    w.soft_burst(blk, e_for_cols(96, 10, 18, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(96, 10, 20, rng), 8, combine, 0, data=False)
    w.soft_burst(blk, e_for_cols(96, 10, 16, rng), 8, combine, 0, modes=mixed(blk.ncw), snr=2.5)

    # Kills from three cycles before a load's end to four cycles after, so
    # that some cut the load short and some find it ended. Each kill burst is
    # followed by a combine, checked against the outcome the testbench sees,
    # and a store that settles the entry.
    short = Block(48, 6, g48, rng)
    w.soft_burst(short, e_for_cols(48, 6, 17, rng), 1, store, 0, modes=["random"] * short.ncw,
                 fullrate=1)
    blk = Block(48, 9, 2 * g48, rng)
    for wait in KILL_WAITS:
        mode = combine if wait % 2 == 0 else store
        w.soft_burst(blk, e_for_cols(48, 9, 40, rng), 6, mode, 0, KILL_LOAD_END, 1, snr=2.5,
                     kill_wait=wait)
        w.soft_burst(blk, e_for_cols(48, 9, 23, rng), 6, combine, 0, modes=mixed(blk.ncw),
                     snr=2.5, fullrate=1)
        w.soft_burst(blk, e_for_cols(48, 9, 20, rng), 6, store, 0, snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 9, 25, rng), 6, combine, 0, snr=2.5)


def soft_random(w, rng, count):
    """Random transmissions of a few blocks over overlapping entry ranges, with random events."""
    lanes = w.lanes
    sizes = [z for z in ldpc.Z_SET if z <= lanes]
    blocks = []
    for _ in range(count):
        if not blocks or rng.random() < 0.3:
            z = int(rng.choice(sizes))
            kb = int(rng.choice(ldpc.KB_SET))
            per = lanes // z
            groups = int(rng.integers(1, 4))
            ncw = int(rng.integers((groups - 1) * per + 1, groups * per + 1))
            sbuf = int(rng.integers(0, w.entries - groups + 1))
            blocks.append((Block(z, kb, ncw, rng), sbuf, groups))
            block, sbuf, groups = blocks[-1]
            mode = soft.STORE if rng.random() < 0.8 else soft.COMBINE
        else:
            block, sbuf, groups = blocks[int(rng.integers(len(blocks)))]
            mode = int(rng.choice([soft.COMBINE] * 17 + [soft.STORE] * 2 + [soft.OFF]))
        z, kb = block.z, block.kb
        n = ldpc.ncb(z, kb)
        if rng.random() < 0.15 and n < 18432:
            e = int(rng.integers(n // 8 + 1, min(18432, 3 * n) // 8 + 1)) * 8
        else:
            e = e_for_cols(z, kb, int(rng.integers(kb + 2, 40 + kb + 1)), rng)
        roll = rng.random()
        kill, kill_arg = KILL_NONE, 0
        if roll < 0.08:
            kill, kill_arg = KILL_LOAD_BEFORE, int(rng.integers(groups))
        elif roll < 0.16:
            kill, kill_arg = KILL_LOAD_DURING, int(rng.integers(groups))
        elif roll < 0.26:
            kill, kill_arg = DROP_LOAD_BEFORE, int(rng.integers(groups))
        elif roll < 0.30:
            kill, kill_arg = DROP_KILL_DURING, int(rng.integers(groups))
        elif roll < 0.33:
            kill = RESET_IDLE
        modes = ["random" if rng.random() < 0.3 else "noise" for _ in range(block.ncw)]
        w.soft_burst(block, e, int(rng.integers(1, 9)), mode, sbuf, kill, kill_arg, modes=modes,
                     snr=float(rng.uniform(1.0, 3.5)), fullrate=int(rng.random() < 0.3))


def soft_kill_flags(w, rng):
    """Killed bursts whose groups differ in their flags, three groups at Z = 48, kb = 8."""
    store, combine = soft.STORE, soft.COMBINE
    g48 = w.lanes // 48

    # Entry 2 holds another block, so group 0 combines and group 1 does not match
    def prepare(blk):
        w.soft_burst(blk, e_for_cols(48, 8, 16, rng), 8, store, 1, modes=mixed(blk.ncw), snr=2.5)
        w.soft_burst(Block(96, 8, 1, rng), e_for_cols(96, 8, 14, rng), 8, store, 2,
                     modes=["random"])

    # A store killed while its second load waits raises no flag
    blk = Block(48, 8, 2 * g48 + 1, rng)
    w.soft_burst(blk, e_for_cols(48, 8, 18, rng), 8, store, 1, KILL_LOAD_DURING, 1,
                 modes=mixed(blk.ncw), snr=2.5)

    # A group dropped before its load adds no mismatch, one whose load is under
    # way at the kill does, and the next combine shows entry 2 not valid
    prepare(blk)
    w.soft_burst(blk, e_for_cols(48, 8, 20, rng), 8, combine, 1, KILL_LOAD_BEFORE, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    prepare(blk)
    w.soft_burst(blk, e_for_cols(48, 8, 14, rng), 8, combine, 1, KILL_LOAD_DURING, 1,
                 modes=mixed(blk.ncw), snr=2.5)
    w.soft_burst(blk, e_for_cols(48, 8, 17, rng), 8, combine, 1, modes=mixed(blk.ncw), snr=2.5)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--out", default=os.environ.get("SSN_RUN_DIR", "."))
    parser.add_argument("--filler", action="store_true",
                        help="the layer sweep, then codewords whose checks oppose their filler bits")
    parser.add_argument("--soft", action="store_true",
                        help="stores and combines on the soft buffer instead of the layer sweep")
    parser.add_argument("--entries", type=int, default=8, help="soft-buffer entries of the build")
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)
    lanes = opts.lanes
    w = Writer(lanes, opts.llr_w, rng, opts.entries)
    group96 = lanes // 96

    if opts.soft:
        soft_bursts(w, rng)
        soft_random(w, rng, 30)
        soft_kill_flags(w, rng)
        # Coverage cannot see the saturating arms of the add, so the stimulus must reach them
        print(f"combined LLRs saturated: {w.saturated[0]} high, {w.saturated[1]} low")
        if min(w.saturated) == 0:
            raise SystemExit("no combined LLR saturates on one side")
        w.write(pathlib.Path(opts.out))
        return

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
