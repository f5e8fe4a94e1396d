#!/usr/bin/env python3
"""Self-checks of the LDPC part of the model."""

import os
import sys
import time

import numpy as np
from py3gpp.nrLDPCEncode import _check_cw, _encode_thangaraj, _load_basegraph, nrLDPCEncode

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ssn_model import ldpc  # noqa: E402

failures = []
checks = 0


def expect(ok, what):
    global checks
    checks += 1
    if not ok:
        failures.append(what)
        print("FAIL", what)


def py3gpp_encode(info, z, kb):
    """Punctured codeword from py3gpp, filler bits as -1."""
    msg = np.concatenate([info, -np.ones((10 - kb) * z)]).astype(np.int64)
    if z == 48:
        # py3gpp derives i_LS from K and picks set 7 at K = 480, so drive its
        # encoder core with set 1 directly
        cbs = msg.copy()
        cbs[cbs < 0] = 0
        cw = _encode_thangaraj(_load_basegraph(1, 2), z, cbs).astype(np.int64)
        cw[kb * z:10 * z] = -1
        return cw[2 * z:]
    return nrLDPCEncode(msg[:, None], 2, algo="thangaraj")[:, 0].astype(np.int64)


def reference_decode(app_in, z, kb, layers, iters, llr_w):
    """Literal scalar reading of the decoder rules, for small cases."""
    width = max(llr_w, 6)
    offset = 2 ** (width - 6)
    top = 2 ** width - 1
    amax = 2 ** (width + 2) - 1
    sat = lambda x: max(-amax, min(amax, x))  # noqa: E731
    a = [int(x) * 2 ** (width - llr_w) for x in np.asarray(app_in).reshape(-1)]
    for x in range(kb * z, ldpc.SYS_COLS * z):
        a[x] = amax
    bg = ldpc.base_graph(z)
    r_msg = {}
    for it in range(1, iters + 1):
        stable = True
        for l in range(layers):
            row = bg[l]
            for i in range(z):
                idx = [c * z + (i + v) % z for c, v in row]
                qs = [sat(a[x] - r_msg.get((l, e, i), 0)) for e, x in enumerate(idx)]
                mags = [min(abs(q), top) for q in qs]
                k1 = min(range(len(mags)), key=lambda e: mags[e])
                m1 = mags[k1]
                m2 = min(mags[e] for e in range(len(mags)) if e != k1)
                s = 1
                for q in qs:
                    s *= -1 if q < 0 else 1
                parity = 0
                for e, x in enumerate(idx):
                    m = m2 if e == k1 else m1
                    r = s * (-1 if qs[e] < 0 else 1) * max(m - offset, 0)
                    new = sat(qs[e] + r)
                    if (new < 0) != (a[x] < 0):
                        stable = False
                    parity ^= int(new < 0)
                    r_msg[(l, e, i)] = r
                    a[x] = new
                if parity:
                    stable = False
        if stable:
            return np.array([int(x < 0) for x in a], dtype=np.uint8), it, True
    return np.array([int(x < 0) for x in a], dtype=np.uint8), iters, False


def channel_llrs(bits, snr_db, scale, llr_w, rng):
    """BPSK over AWGN, LLRs scaled and saturated to llr_w bits."""
    sigma2 = 10 ** (-snr_db / 10)
    y = (1 - 2 * bits.astype(float)) + rng.normal(0, np.sqrt(sigma2), bits.size)
    top = 2 ** (llr_w - 1) - 1
    return np.clip(np.round(scale * 2 * y / sigma2), -top, top).astype(np.int64)


def main():
    start = time.time()
    rng = np.random.default_rng(2026)

    # CRC
    msg = np.unpackbits(np.frombuffer(b"123456789", dtype=np.uint8))
    expect(ldpc.crc16(msg) == 0x29B1, "crc16 check value")
    odd = rng.integers(0, 2, 77)
    reg = 0xFFFF
    for b in odd:
        top = ((reg >> 15) & 1) ^ int(b)
        reg = ((reg << 1) & 0xFFFF) ^ (0x1021 if top else 0)
    expect(ldpc.crc16(odd) == reg, "crc16 bitwise tail")
    info = ldpc.attach_crc(rng.integers(0, 2, 944))
    expect(ldpc.check_crc(info), "attach_crc then check_crc")
    info[5] ^= 1
    expect(not ldpc.check_crc(info), "crc catches a flipped bit")

    # encoder against py3gpp, parity checks
    for z in ldpc.Z_SET:
        for kb in ldpc.KB_SET:
            for trial in range(2):
                info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
                cw = ldpc.encode(info, z, kb)
                ref = py3gpp_encode(info, z, kb)
                mine = cw[2 * z:].astype(np.int64)
                filler = ref < 0
                expect(np.array_equal(mine[~filler], ref[~filler]),
                       f"encode vs py3gpp z={z} kb={kb} trial={trial}")
                expect(np.all(mine[filler] == 0) and filler.sum() == (10 - kb) * z,
                       f"filler z={z} kb={kb}")
                expect(not ldpc.syndrome(cw, z).any(), f"syndrome z={z} kb={kb}")
                bm = _load_basegraph(1, 2)
                expect(_check_cw(np.where(bm >= 0, bm % z, -1), z, cw.astype(float)),
                       f"py3gpp parity check z={z} kb={kb}")

    # rate matching and recovery
    z, kb, llr_w = 48, 6, 6
    top = 2 ** (llr_w - 1) - 1
    n = ldpc.ncb(z, kb)
    info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
    cw = ldpc.encode(info, z, kb)
    for e in (8 * z, 20 * z + 6, n, n + 100, 18432):
        stream = ldpc.rate_match(cw, z, kb, e)
        expect(stream.size == e, f"rate_match length e={e}")
        expect(np.array_equal(stream[:min(e, 4 * z)],
                              cw.reshape(52, z)[2:6].reshape(-1)[:min(e, 4 * z)]),
               f"rate_match starts at column 2 e={e}")
        llr = np.where(stream == 0, 1, -1) * 3
        app = ldpc.rate_recover(llr, z, kb, e, llr_w)
        reps = np.bincount(np.arange(e) % n, minlength=n)
        expect(np.all(app[:2] == 0), f"punctured zero e={e}")
        expect(np.all(app[kb:10] == top), f"filler max e={e}")
        buf = app.reshape(-1)[ldpc.buffer_index(z, kb)]
        want = np.clip(reps * 3, 0, top) * np.where(cw[ldpc.buffer_index(z, kb)] == 0, 1, -1)
        expect(np.array_equal(buf, want), f"repeated positions combine e={e}")
    e = 2 * n + 5
    llr = np.zeros(e, dtype=np.int64)
    llr[0], llr[n], llr[2 * n] = top, top, -top
    app = ldpc.rate_recover(llr, z, kb, e, llr_w)
    expect(app[2, 0] == 0, "saturating addition in stream order")
    app = ldpc.rate_recover(llr, z, kb, e, llr_w, order=np.arange(e)[::-1])
    expect(app[2, 0] == top, "saturating addition in a given order")
    arrival = ldpc.arrival_order(12, 4)
    expect(list(arrival[:5]) == [0, 3, 6, 9, 1], "arrival order")

    expect(ldpc.layers_run(96, 10, 9240) == 42, "layers at the QPSK descriptor")
    expect(ldpc.layers_run(384, 10, 16170) == 35, "layers at the 64-QAM descriptor")
    expect(ldpc.layers_run(48, 6, 384) == 4, "layers at minimum E")
    expect(ldpc.layers_run(48, 8, 48 * 48) == 42, "layers at E = 48 Z, kb = 8")
    expect(ldpc.layers_run(96, 6, 20 * 96 + 1) == 17, "layers round up")

    # decoder: vectorized against the literal reading
    z, kb, llr_w = 48, 8, 6
    info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
    cw = ldpc.encode(info, z, kb)
    e = 20 * z
    layers = ldpc.layers_run(z, kb, e)
    cases = ((6, -1.0, 0.5, 4), (6, 1.0, 0.5, 6), (6, -8.0, 0.5, 3), (6, 2.0, 4.0, 4),
             (5, -1.0, 0.25, 4), (5, 2.0, 2.0, 3), (7, -1.0, 1.0, 4), (7, 2.0, 8.0, 3))
    for llr_w, snr, scale, iters in cases:
        llr = channel_llrs(ldpc.rate_match(cw, z, kb, e), snr, scale, llr_w, rng)
        app = ldpc.rate_recover(llr, z, kb, e, llr_w)
        got = ldpc.decode_fixed(app, z, kb, layers, iters, llr_w)
        ref = reference_decode(app, z, kb, layers, iters, llr_w)
        expect(np.array_equal(got[0], ref[0]) and got[1:] == ref[1:],
               f"decode_fixed vs literal w={llr_w} snr={snr}: {got[1:]} {ref[1:]}")

    # decoder: noiseless, noisy, never converging, batch
    for z, kb, e in ((96, 10, 9240), (384, 10, 16170), (48, 6, 384), (192, 9, 40 * 192)):
        for llr_w in (5, 6, 7):
            top = 2 ** (llr_w - 1) - 1
            info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
            cw = ldpc.encode(info, z, kb)
            stream = ldpc.rate_match(cw, z, kb, e)
            layers = ldpc.layers_run(z, kb, e)
            app = ldpc.rate_recover(np.where(stream == 0, top, -top), z, kb, e, llr_w)
            hard, count, conv = ldpc.decode_fixed(app, z, kb, layers, 10, llr_w)
            expect(conv and count <= 3 and np.array_equal(hard[:kb * z], info),
                   f"noiseless z={z} kb={kb} e={e} w={llr_w}: {count} {conv}")
    z, kb, e, llr_w = 96, 10, 9240, 6
    frames = 8
    infos = [ldpc.attach_crc(rng.integers(0, 2, kb * z - 16)) for _ in range(frames)]
    apps = np.stack([ldpc.rate_recover(channel_llrs(ldpc.rate_match(ldpc.encode(i, z, kb), z, kb, e),
                                                    -3.0, 1.0, llr_w, rng), z, kb, e, llr_w)
                     for i in infos])
    apps[-1] = ldpc.rate_recover(rng.integers(-31, 32, e), z, kb, e, llr_w)
    hard, count, conv = ldpc.decode_fixed(apps, z, kb, 42, 10, llr_w)
    good = all(np.array_equal(hard[f, :kb * z], infos[f]) and ldpc.check_crc(hard[f, :kb * z])
               for f in range(frames - 1))
    expect(good and conv[:-1].all(), f"noisy QPSK descriptor decodes: {count} {conv}")
    expect(not conv[-1] and count[-1] == 10 and not ldpc.check_crc(hard[-1, :kb * z]),
           "random input never converges")
    for f in (0, frames - 1):
        single = ldpc.decode_fixed(apps[f], z, kb, 42, 10, llr_w)
        expect(np.array_equal(single[0], hard[f]) and single[1] == count[f],
               f"batch equals single frame {f}")
    # a wrong bit of a degree-1 parity column at full confidence is outvoted
    # by its one check, as in the floating-point decoder
    info = infos[0]
    cw = ldpc.encode(info, z, kb)
    for llr_w in (5, 6, 7):
        top = 2 ** (llr_w - 1) - 1
        for col in (14, 47, 51):
            app = np.where(cw.reshape(52, z) == 0, top, -top)
            app[:2] = 0
            app[col, 5] = -app[col, 5]
            hard, count1, conv1 = ldpc.decode_fixed(app, z, kb, 42, 7, llr_w)
            fl_hard, _, fl_conv = ldpc.decode_float(app.astype(float), z, kb, 42, 7, 1.0)
            expect(conv1 and np.array_equal(hard, cw) and fl_conv and np.array_equal(fl_hard, cw),
                   f"degree-1 parity error at full confidence, w={llr_w} col={col}: "
                   f"{count1} {conv1}")
    llr_w = 6

    fl_hard, fl_count, fl_conv = ldpc.decode_float(apps[:-1].astype(float), z, kb, 42, 10)
    expect(fl_conv.all() and all(np.array_equal(fl_hard[f, :kb * z], infos[f])
                                 for f in range(frames - 1)), "float decoder on noisy frames")

    elapsed = time.time() - start
    print(f"{checks} checks, {len(failures)} failed, {elapsed:.1f} s")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
