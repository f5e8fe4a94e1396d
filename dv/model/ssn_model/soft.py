"""Soft-buffer entries of the decoder: store, combine and their records."""

from dataclasses import dataclass

import numpy as np

from . import ldpc

OFF, STORE, COMBINE = 0, 1, 2
# Buffer columns of the largest circular buffer (kb = 10)
COLS = ldpc.COLS - 2


def group_sizes(ncw, z, lanes):
    """Codewords per decoder group, the partial group first."""
    per = lanes // z
    q, r = divmod(ncw, per)
    return ([r] if r else []) + [per] * q


def group_count(ncw, z, lanes):
    return -(-ncw // (lanes // z))


def stored_columns(z, kb, e):
    """S = ceil(min(E, Ncb)/Z), the buffer columns one transmission reaches."""
    return -(-min(e, ldpc.ncb(z, kb)) // z)


def own_llrs(app, z, kb, e):
    """x of one codeword: its decoder input (52, z) cut to buffer columns 0 to S - 1."""
    cols = ldpc.buffer_columns(kb)[:stored_columns(z, kb, e)]
    return np.asarray(app, dtype=np.int64)[cols]


def decoder_input(y, z, kb, llr_w):
    """Decoder input (52, z) of one codeword from its buffer columns y (S, z).

    Columns 0 and 1 and buffer columns from S on are 0, filler columns the
    largest positive LLR.
    """
    top = 2 ** (llr_w - 1) - 1
    app = np.zeros((ldpc.COLS, z), dtype=np.int64)
    app[ldpc.buffer_columns(kb)[:len(y)]] = y
    app[kb:ldpc.SYS_COLS] = top
    return app


@dataclass
class Record:
    valid: bool = False
    z: int = 0
    kb: int = 0
    count: int = 0
    held: int = 0


@dataclass
class Load:
    """Outcome of one group's load: the decoder input per codeword and the flags."""
    y: np.ndarray
    combined: bool
    mismatch: bool
    # Positions whose sum saturated, in all and per codeword
    clipped: int = 0
    clipped_each: tuple = ()


class SoftBuffer:
    """The entries of one build, each holding LANES LLRs per buffer column.

    Codeword i of a group sits in lanes i·Z to i·Z + Z - 1 of its entry. The
    LLRs start at 0 here, but nothing may depend on that: a record only
    becomes valid through a store, which writes every column it covers.
    """

    def __init__(self, entries, lanes, llr_w):
        self.entries = entries
        self.lanes = lanes
        self.llr_w = llr_w
        self.top = 2 ** (llr_w - 1) - 1
        self.llr = np.zeros((entries, COLS, lanes), dtype=np.int64)
        self.records = [Record() for _ in range(entries)]

    def reset(self):
        """Reset clears every valid bit and keeps the LLRs."""
        for record in self.records:
            record.valid = False

    def header(self, soft, sbuf, z, ncw):
        """A store header clears the valid bits of its whole range."""
        if soft != STORE:
            return
        g = group_count(ncw, z, self.lanes)
        assert sbuf + g <= self.entries, (sbuf, g, self.entries)
        for entry in range(sbuf, sbuf + g):
            self.records[entry].valid = False

    def matches(self, entry, z, kb, count):
        r = self.records[entry]
        return r.valid and (r.z, r.kb, r.count) == (z, kb, count)

    def read(self, entry, count, z, stored):
        """Entry LLRs of a group, shape (count, stored, z); 0 in columns it does not hold."""
        held = self.records[entry].held
        e = self.llr[entry, :stored, :count * z].reshape(stored, count, z).transpose(1, 0, 2).copy()
        e[:, held:, :] = 0
        return e

    def add(self, stored, x):
        """Decoder input of a combine from the entry's and the new LLRs."""
        return np.clip(stored + x, -self.top, self.top)

    def load(self, soft, entry, z, kb, x, drop=False):
        """One group's load, x of shape (count, S, z) holding its codewords' own LLRs.

        Returns the decoder input y of its buffer columns 0 to S - 1. A combine
        into a matching entry adds the entry with saturation, anything else is
        decoded as a store. With drop the entry and its record are left as they
        were.
        """
        x = np.asarray(x, dtype=np.int64)
        count, stored, _ = x.shape
        assert count * z <= self.lanes and stored <= ldpc.ncb(z, kb) // z
        if soft == OFF:
            return Load(x.copy(), False, False)
        match = soft == COMBINE and self.matches(entry, z, kb, count)
        clipped = (0,) * count
        if match:
            before = self.read(entry, count, z, stored)
            clipped = tuple(int(n) for n in np.count_nonzero(np.abs(before + x) > self.top, axis=(1, 2)))
            y = self.add(before, x)
            held = max(self.records[entry].held, stored)
        else:
            y = x.copy()
            held = stored
        if not drop:
            self.llr[entry, :stored, :count * z] = y.transpose(1, 0, 2).reshape(stored, count * z)
            self.records[entry] = Record(True, z, kb, count, held)
        return Load(y, match, soft == COMBINE and not match, sum(clipped), clipped)

    def cut(self, entry, drop=False):
        """A load under way when its burst is killed leaves its entry not valid,
        unless it started under the burst's drop bit and so changes nothing."""
        if not drop:
            self.records[entry].valid = False


class BurstFlags:
    """Completion flags of one burst, gathered over its loaded groups."""

    def __init__(self):
        self.combined = False
        self.mismatch = False

    def add(self, load):
        self.combined |= load.combined
        self.mismatch |= load.mismatch
