"""NR base graph 2 code, CRC, rate matching and the decoder of the specification."""

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

Z_SET = (48, 96, 192, 384)
KB_SET = (6, 8, 9, 10)
ROWS = 42
COLS = 52
SYS_COLS = 10

_TABLE = None


def _table():
    global _TABLE
    if _TABLE is None:
        # TS 38.212 Table 5.3.2-3, base graph 2, shift set i_LS = 1
        bm = _load_basegraph(1, 2)
        _TABLE = [[(c, int(bm[r, c])) for c in range(COLS) if bm[r, c] >= 0]
                  for r in range(ROWS)]
        assert sum(len(row) for row in _TABLE) == 197
    return _TABLE


def base_graph(z):
    """Rows of base graph 2 as lists of (column, shift V mod z), row l = layer l."""
    return [[(c, v % z) for c, v in row] for row in _table()]


def _rot(x, s):
    """Circulant I(s) times x: y[i] = x[(i + s) mod Z]."""
    return np.roll(x, -s, axis=-1)


def syndrome(codeword, z):
    """Parity of every check row, shape (42, z); all zero for a codeword."""
    cols = np.asarray(codeword, dtype=np.uint8).reshape(COLS, z)
    out = np.zeros((ROWS, z), dtype=np.uint8)
    for r, row in enumerate(base_graph(z)):
        for c, v in row:
            out[r] ^= _rot(cols[c], v)
    return out


def encode(info_bits, z, kb):
    """52·z-bit codeword of kb·z information bits; filler columns kb..9 are zero."""
    info = np.asarray(info_bits, dtype=np.uint8)
    assert info.size == kb * z
    cols = np.zeros((COLS, z), dtype=np.uint8)
    cols[:kb] = info.reshape(kb, z)
    bg = base_graph(z)

    # core parity, columns 10 to 13
    lam = []
    for r in range(4):
        acc = np.zeros(z, dtype=np.uint8)
        for c, v in bg[r]:
            if c < SYS_COLS:
                acc ^= _rot(cols[c], v)
        lam.append(acc)
    core = {r: dict(bg[r]) for r in range(4)}
    va0, vb, va3 = core[0][10], core[2][10], core[3][10]
    assert va0 == va3 and all(core[r].get(c, 0) == 0 for r in range(4) for c in (11, 12, 13))
    cols[10] = np.roll(lam[0] ^ lam[1] ^ lam[2] ^ lam[3], vb)
    cols[11] = lam[0] ^ _rot(cols[10], va0)
    cols[12] = lam[1] ^ cols[11]
    cols[13] = lam[3] ^ _rot(cols[10], va3)

    # extension parity, one column per row
    for r in range(4, ROWS):
        acc = np.zeros(z, dtype=np.uint8)
        for c, v in bg[r]:
            if c == SYS_COLS + r:
                assert v == 0
            else:
                acc ^= _rot(cols[c], v)
        cols[SYS_COLS + r] = acc
    return cols.reshape(-1)


def _crc_table():
    table = []
    for byte in range(256):
        reg = byte << 8
        for _ in range(8):
            reg = ((reg << 1) ^ 0x1021) if reg & 0x8000 else (reg << 1)
        table.append(reg & 0xFFFF)
    return table


_CRC_TABLE = _crc_table()


def crc16(bits):
    """CRC-16-CCITT (0x1021, init 0xFFFF, unreflected, no final xor) over bits, first bit first."""
    bits = np.asarray(bits, dtype=np.uint8)
    reg = 0xFFFF
    whole = bits.size - bits.size % 8
    for byte in np.packbits(bits[:whole]).tolist():
        reg = ((reg << 8) & 0xFFFF) ^ _CRC_TABLE[(reg >> 8) ^ byte]
    for b in bits[whole:].tolist():
        top = ((reg >> 15) & 1) ^ b
        reg = (reg << 1) & 0xFFFF
        if top:
            reg ^= 0x1021
    return reg


def crc_bits(value):
    return np.array([(value >> (15 - i)) & 1 for i in range(16)], dtype=np.uint8)


def attach_crc(payload_bits):
    """Payload followed by its CRC, most significant bit first."""
    payload = np.asarray(payload_bits, dtype=np.uint8)
    return np.concatenate([payload, crc_bits(crc16(payload))])


def check_crc(info_bits):
    info = np.asarray(info_bits, dtype=np.uint8)
    return crc16(info[:-16]) == int(np.packbits(info[-16:]).view(">u2")[0])


def ncb(z, kb):
    return (40 + kb) * z


def buffer_columns(kb):
    """Codeword columns of the circular buffer, in buffer order."""
    return list(range(2, kb)) + list(range(SYS_COLS, COLS))


def buffer_index(z, kb):
    """Codeword bit index of every circular-buffer position."""
    cols = np.array(buffer_columns(kb))
    return (cols[:, None] * z + np.arange(z)[None, :]).reshape(-1)


def rate_match(codeword, z, kb, e):
    """First e bits of the circular buffer (k0 = 0), wrapping past Ncb."""
    cw = np.asarray(codeword, dtype=np.uint8)
    return cw[buffer_index(z, kb)][np.arange(e) % ncb(z, kb)]


def arrival_order(e, qm):
    """Stream indices in the order the demapper delivers them (QAM symbol, then bit)."""
    per = e // qm
    return (np.arange(qm)[None, :] * per + np.arange(per)[:, None]).reshape(-1)


def rate_recover(stream_llrs, z, kb, e, llr_w, order=None):
    """Decoder input per codeword column and row, shape (52, z).

    Repeated buffer positions are added with saturation to +-(2^(llr_w-1)-1)
    one at a time, in increasing stream index unless order (a permutation of
    the stream indices) gives another sequence. Columns 0 and 1 and positions
    no stream bit reached are 0, filler columns are the largest positive LLR.
    """
    top = 2 ** (llr_w - 1) - 1
    llr = np.clip(np.asarray(stream_llrs, dtype=np.int64), -top, top)
    assert llr.size == e
    n = ncb(z, kb)
    seq = np.arange(e) if order is None else np.asarray(order)
    pos = seq % n
    vals = llr[seq]

    # occurrence number of each position along the sequence
    sort = np.argsort(pos, kind="stable")
    first = np.searchsorted(pos[sort], pos[sort], side="left")
    rank = np.empty(e, dtype=np.int64)
    rank[sort] = np.arange(e) - first

    buf = np.zeros(n, dtype=np.int64)
    for k in range(int(rank.max()) + 1 if e else 0):
        sel = rank == k
        buf[pos[sel]] = np.clip(buf[pos[sel]] + vals[sel], -top, top)

    app = np.zeros(COLS * z, dtype=np.int64)
    app[buffer_index(z, kb)] = buf
    app = app.reshape(COLS, z)
    app[kb:SYS_COLS] = top
    return app


def layers_run(z, kb, e):
    """Lr = min(42, max(4, ceil(p/Z))), p = min(E, Ncb) - (kb-2)·Z."""
    p = min(e, ncb(z, kb)) - (kb - 2) * z
    return min(ROWS, max(4, -(-p // z)))


def _layer_index(z):
    return [np.array([[c * z + (i + v) % z for i in range(z)] for c, v in row])
            for row in base_graph(z)]


_INDEX = {}


def layer_index(z):
    """Per layer, flat APP index of every edge and check row, shape (degree, z)."""
    if z not in _INDEX:
        _INDEX[z] = _layer_index(z)
    return _INDEX[z]


def _decode(app, z, layers, iters, check_update, amax, observe=None):
    batch = app.ndim == 3
    a_all = app.reshape(-1, COLS * z).copy()
    frames = a_all.shape[0]
    index = layer_index(z)[:layers]
    r_msg = [np.zeros((frames,) + idx.shape, dtype=a_all.dtype) for idx in index]
    active = np.ones(frames, dtype=bool)
    count = np.full(frames, iters)
    conv = np.zeros(frames, dtype=bool)

    # Only the frames still running are decoded, a stopped frame keeps its state
    for it in range(1, iters + 1):
        run = np.flatnonzero(active)
        a_run = a_all[run]
        changed = np.zeros(run.size, dtype=bool)
        bad = np.zeros(run.size, dtype=bool)
        for l, idx in enumerate(index):
            a = a_run[:, idx]
            q = a - r_msg[l][run]
            if amax is not None:
                q = np.clip(q, -amax, amax)
            r_new = check_update(q)
            if observe is not None:
                observe(idx, r_new, run)
            a_new = q + r_new
            if amax is not None:
                a_new = np.clip(a_new, -amax, amax)
            hard = a_new < 0
            changed |= np.any(hard != (a < 0), axis=(1, 2))
            bad |= np.any(np.logical_xor.reduce(hard, axis=1), axis=1)
            a_run[:, idx] = a_new
            r_msg[l][run] = r_new
        a_all[run] = a_run
        done = run[~changed & ~bad]
        count[done] = it
        conv[done] = True
        active[done] = False
        if not active.any():
            break

    hard = (a_all < 0).astype(np.uint8)
    if batch:
        return hard, count, conv
    return hard[0], int(count[0]), bool(conv[0])


def _min_sum(q, mag, offset, floor):
    i1 = np.argmin(mag, axis=1)
    m1 = np.take_along_axis(mag, i1[:, None, :], axis=1)
    rest = mag.copy()
    np.put_along_axis(rest, i1[:, None, :], np.iinfo(np.int64).max if mag.dtype.kind == "i"
                      else np.inf, axis=1)
    m2 = rest.min(axis=1, keepdims=True)
    edge = np.arange(mag.shape[1])[None, :, None]
    m = np.where(edge == i1[:, None, :], m2, m1)
    m = np.maximum(m - offset, floor)
    neg = q < 0
    flip = np.logical_xor.reduce(neg, axis=1, keepdims=True) ^ neg
    return np.where(flip, -m, m)


def decoder_width(llr_w):
    """Decoder width D = max(llr_w, 6); its LSB is 0.5 nat at D = 6."""
    return max(llr_w, 6)


def decode_fixed(app_in, z, kb, layers, iters, llr_w, observe=None):
    """Bit-exact layered offset min-sum of the specification.

    app_in holds the llr_w-bit decoder input and has shape (52, z) or
    (frames, 52, z). It enters scaled by 2^(D - llr_w), and the offset is
    2^(D - 6). Filler columns kb to 9 start at the APP's largest value, which
    no check message can overturn. Returns the hard decisions of the 52·z
    codeword bits, the iteration count and the convergence flag (arrays over
    frames for a batch).
    """
    width = decoder_width(llr_w)
    mag_top = 2 ** width - 1
    amax = 2 ** (width + 2) - 1
    offset = 2 ** (width - 6)
    app = np.asarray(app_in, dtype=np.int64) * 2 ** (width - llr_w)
    app[..., kb:SYS_COLS, :] = amax

    def update(q):
        return _min_sum(q, np.minimum(np.abs(q), mag_top), offset, 0)

    return _decode(app, z, layers, iters, update, amax, observe)


def filler_opposition(app_in, z, kb, layers, iters, llr_w):
    """Strongest check message against a filler bit during decode_fixed, per frame.

    This is the largest -R on an edge of columns kb to 9, in decoder LSBs (0
    where every such message agrees with the known zero).
    """
    frames = np.asarray(app_in).reshape(-1, COLS * z).shape[0]
    peak = np.zeros(frames, dtype=np.int64)

    def observe(idx, r_new, run):
        filler = (idx[:, 0] // z >= kb) & (idx[:, 0] // z < SYS_COLS)
        if filler.any():
            against = (-r_new[:, filler]).max(axis=(1, 2))
            peak[run] = np.maximum(peak[run], against)

    decode_fixed(app_in, z, kb, layers, iters, llr_w, observe)
    return peak


def decode_float(app_in, z, kb, layers, iters, offset=0.0, scale=1.0):
    """Floating-point layered min-sum with the schedule and stopping rule of decode_fixed.

    Check messages are scale·max(m - offset, 0), with no clipping anywhere.
    """
    del kb
    app = np.asarray(app_in, dtype=np.float64)

    def update(q):
        return scale * _min_sum(q, np.abs(q), offset, 0.0)

    return _decode(app, z, layers, iters, update, None)
