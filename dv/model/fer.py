#!/usr/bin/env python3
"""Frame error rate of the decoder arithmetic against floating-point layered min-sum."""

import argparse
import fractions
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ssn_model import ldpc, soft, tx  # noqa: E402

# Codes of the comparison: name, Qm, Z, kb, E
CODES = {
    "qpsk_r1_5": (2, 96, 10, 4800),
    "qam256_r2_3": (8, 96, 10, 1440),
}
ITERS = 10
# Soft buffer of the decoder build in the comparison
SOFT_ENTRIES = 8
SOFT_LANES = 96

# Demapper constants: 1/A in Q.12 and 1/A^2
INV_A_Q12 = {2: 5793, 4: 12953, 6: 26545, 8: 53405}
INV_A2 = {2: 2, 4: 10, 6: 42, 8: 170}

# Receiver operating point of the channel: one antenna, a flat channel of
# power D in FFT output units squared, 1024-point transform
NFFT = 1024
CHANNEL_POWER = 1 << 24
NOISE_MAX = 65535
HALVINGS_MAX = 10


def frame_seed(code, snr_db, base, transmissions=1):
    """Fixed seed per code and SNR point, so that any point can be rerun alone.

    Points of combined decoding draw from seeds of their own.
    """
    index = list(CODES).index(code)
    seed = [base, index, int(round(snr_db * 1000)) + 100000]
    return seed if transmissions == 1 else seed + [transmissions]


# Demapper
def csi_word(power):
    """Channel-state weight of the equalizer notes: exponent and truncated mantissa."""
    lead = 33 - int(power).bit_length() + 1
    exp = max(0, 14 - lead)
    return exp, power >> (exp + 8)


def noise_report(sigma2, power):
    """Header fields for a bin noise of sigma2·power: sync_noise and the halving count S.

    We take the largest S that keeps sync_noise within 16 bits, so that the
    noise reaches the demapper with the best precision the header allows.
    """
    bin_noise = sigma2 * power
    for halvings in range(HALVINGS_MAX, -1, -1):
        sync = int(round(bin_noise * 4 ** halvings / (NFFT * 256)))
        if sync <= NOISE_MAX:
            return max(sync, 0), halvings
    raise ValueError("noise beyond the header's range")


def pam_tables(qm):
    """Levels of one Gray PAM dimension (in units of A) and bit labels, shape (M,), (M, Qm/2)."""
    points, labels = tx.constellation(qm)
    scale = tx.QAM_SCALE[qm]
    levels = np.rint(points.real * scale).astype(np.int64)
    order = np.unique(levels, return_index=True)[1]
    return levels[order], labels[order][:, 0::2]


def demap_fixed(x_i, x_q, qm, llr_w, csi, sync_noise, halvings, ants=1, step_shift=0):
    """LLRs of the demapper's scaling rule, shape (symbols, Qm), positive for a 0 bit.

    x_i and x_q are the equalizer output in Q3.12 integers. Every step is exact
    except the final scaling, which is done in double precision and redone
    with rational arithmetic where the value lies near a rounding tie.
    step_shift other than 0 departs from the rule: it makes the LLR step
    2^(5 - LLR_W - step_shift) nats, to probe a finer channel LLR.
    """
    exp, mant = csi
    top = 2 ** (llr_w - 1) - 1
    levels, labels = pam_tables(qm)
    num_scale = 2 ** (llr_w - 5 + step_shift) * mant * 2 ** exp * 4 ** halvings * ants
    den_scale = max(sync_noise, 1) * NFFT * INV_A2[qm] * 2 ** 24
    out = np.zeros((x_i.size, qm), dtype=np.int64)
    for dim, x in enumerate((x_i, x_q)):
        xp = (np.asarray(x, dtype=np.int64) * INV_A_Q12[qm] + 2048) >> 12
        dist = (xp[:, None] - levels[None, :] * 4096) ** 2
        for k in range(qm // 2):
            one = labels[:, k] == 1
            diff = dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)
            value = diff.astype(np.float64) * (num_scale / den_scale)
            lam = np.floor(value + 0.5)
            near = np.abs(value - np.floor(value) - 0.5) < 1e-6
            for j in np.nonzero(near)[0]:
                exact = fractions.Fraction(int(diff[j]) * num_scale, den_scale)
                lam[j] = (exact + fractions.Fraction(1, 2)).__floor__()
            out[:, 2 * k + dim] = np.clip(lam, -top, top).astype(np.int64)
    return out


def demap_float(symbols, sigma2, qm):
    """Max-log LLRs in nats, shape (symbols, Qm)."""
    points, labels = tx.constellation(qm)
    dist = np.abs(symbols[:, None] - points[None, :]) ** 2
    llr = np.zeros((symbols.size, qm))
    for i in range(qm):
        one = labels[:, i] == 1
        llr[:, i] = dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)
    return llr / sigma2


# Frames
class Point:
    """Frames of one code and SNR, with both decoders' inputs.

    The channel does not depend on the LLR width, so one point serves every
    width through fixed(llr_w). With llr_w given, app_fixed holds that width's
    decoder input. With two or more transmissions every frame is sent again
    at the same code and SNR with noise of its own, app_float holds the sum
    of the transmissions' LLRs, and fixed() and combined() give the fixed-point
    input of one transmission and of the soft buffer's combine.
    """

    def __init__(self, code, snr_db, frames, llr_w=None, seed=1, step_shift=0, transmissions=1):
        qm, z, kb, e = CODES[code]
        self.code, self.snr_db, self.llr_w = code, snr_db, llr_w
        self.qm, self.z, self.kb, self.e = qm, z, kb, e
        self.step_shift = step_shift
        self.transmissions = transmissions
        self.layers = ldpc.layers_run(z, kb, e)
        rng = np.random.default_rng(frame_seed(code, snr_db, seed, transmissions))
        sigma2 = 10 ** (-snr_db / 10)
        self.csi = csi_word(CHANNEL_POWER)
        sync_noise, halvings = noise_report(sigma2, CHANNEL_POWER)
        self.header = (sync_noise, halvings)
        self.info = np.zeros((frames, kb * z), dtype=np.uint8)
        self.app_float = np.zeros((frames, ldpc.COLS, z))
        self.received = [[] for _ in range(transmissions)]
        self.equalized = self.received[0]
        filler = np.zeros(ldpc.COLS, dtype=bool)
        filler[kb:ldpc.SYS_COLS] = True
        pos = ldpc.buffer_index(z, kb)[np.arange(e) % ldpc.ncb(z, kb)]
        for f in range(frames):
            info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
            stream = ldpc.rate_match(ldpc.encode(info, z, kb), z, kb, e)
            sym = tx.qam_map(tx.interleave(stream, qm).reshape(-1), qm)
            self.info[f] = info
            app = np.zeros(ldpc.COLS * z)
            for sent in self.received:
                noise = rng.normal(size=(2, sym.size)) * np.sqrt(sigma2 / 2)
                y = sym + noise[0] + 1j * noise[1]
                x_i = np.clip(np.rint(y.real * 4096), -32767, 32767).astype(np.int64)
                x_q = np.clip(np.rint(y.imag * 4096), -32767, 32767).astype(np.int64)
                sent.append((x_i, x_q))
                np.add.at(app, pos, tx.deinterleave(demap_float(y, sigma2, qm), qm))
            app = app.reshape(ldpc.COLS, z)
            # Filler bits are known zeros: a large finite LLR keeps min-sum exact
            app[filler] = 1e3
            self.app_float[f] = app
        self.app_fixed = None if llr_w is None else self.fixed(llr_w)

    def fixed(self, llr_w, transmission=0):
        """Decoder input of every frame at one LLR width, shape (frames, 52, z)."""
        qm, z, kb, e = self.qm, self.z, self.kb, self.e
        order = ldpc.arrival_order(e, qm)
        sync_noise, halvings = self.header
        app_fixed = np.zeros((len(self.equalized), ldpc.COLS, z), dtype=np.int64)
        for f, (x_i, x_q) in enumerate(self.received[transmission]):
            llr_q = demap_fixed(x_i, x_q, qm, llr_w, self.csi, sync_noise, halvings,
                                step_shift=self.step_shift)
            app_fixed[f] = ldpc.rate_recover(tx.deinterleave(llr_q, qm), z, kb, e, llr_w, order)
        assert np.all(app_fixed[:, kb:ldpc.SYS_COLS] == 2 ** (llr_w - 1) - 1)
        return app_fixed

    def combined(self, llr_w, entries=SOFT_ENTRIES, lanes=SOFT_LANES):
        """Every transmission at one LLR width, through the soft buffer.

        The frames go through the soft buffer's model in bursts of one
        codeword group per entry: the first transmission of a burst stores
        into entries 0 to g - 1 and every later one combines with them.
        Returns the transmissions' own inputs and the decoder inputs of their
        bursts, both of shape (transmissions, frames, 52, z), and the flags of
        every burst in the order sent, as (soft, first frame, ncw, combined,
        mismatch).
        """
        sent = np.stack([self.fixed(llr_w, t) for t in range(self.transmissions)])
        inputs, flags = self.through_buffer(sent, llr_w, entries, lanes)
        return sent, inputs, flags

    def through_buffer(self, sent, llr_w, entries=SOFT_ENTRIES, lanes=SOFT_LANES):
        """The soft buffer's part of combined(), from the transmissions' own inputs."""
        z, kb, e = self.z, self.kb, self.e
        frames = sent.shape[1]
        per_burst = entries * (lanes // z)
        buffer = soft.SoftBuffer(entries, lanes, llr_w)
        inputs = np.zeros_like(sent)
        flags = []
        for first in range(0, frames, per_burst):
            ncw = min(per_burst, frames - first)
            for t in range(self.transmissions):
                mode = soft.STORE if t == 0 else soft.COMBINE
                buffer.header(mode, 0, z, ncw)
                burst = soft.BurstFlags()
                start = first
                for entry, count in enumerate(soft.group_sizes(ncw, z, lanes)):
                    x = np.stack([soft.own_llrs(sent[t, f], z, kb, e)
                                  for f in range(start, start + count)])
                    load = buffer.load(mode, entry, z, kb, x)
                    burst.add(load)
                    for c in range(count):
                        inputs[t, start + c] = soft.decoder_input(load.y[c], z, kb, llr_w)
                    start += count
                flags.append((mode, first, ncw, burst.combined, burst.mismatch))
        return inputs, flags

    def frame_errors(self, hard):
        return np.any(hard.reshape(hard.shape[0], -1)[:, :self.kb * self.z] != self.info, axis=1)

    def decode_model(self, llr_w=None, app_fixed=None):
        llr_w = self.llr_w if llr_w is None else llr_w
        app_fixed = self.app_fixed if app_fixed is None else app_fixed
        hard, count, conv = ldpc.decode_fixed(app_fixed, self.z, self.kb, self.layers, ITERS,
                                              llr_w)
        return hard, count, conv

    def decode_float(self, offset=0.0):
        hard, _, _ = ldpc.decode_float(self.app_float, self.z, self.kb, self.layers, ITERS,
                                       offset)
        return hard


# Arithmetic variants of the fixed-point decoder
def decode_variant(app_in, z, kb, layers, iters, app_w, check_w, offset, in_shift=0):
    """Layered offset min-sum with chosen widths, for locating a loss.

    app_w is the APP and Q width, check_w the width of a check magnitude, and
    offset is in LSBs. in_shift scales the channel LLRs up by 2^in_shift before
    decoding, which gives the arithmetic finer steps than the channel LLRs.
    Filler columns start at the APP's largest value. With app_w = D + 3,
    check_w = D, offset 2^(D - 6) and in_shift D - LLR_W this is the decoder
    of the specification.
    """
    amax = 2 ** (app_w - 1) - 1
    cmax = 2 ** check_w - 1
    a_all = np.asarray(app_in, dtype=np.int64) << in_shift
    a_all[..., kb:ldpc.SYS_COLS, :] = amax
    a_all = np.clip(a_all.reshape(-1, ldpc.COLS * z), -amax, amax)
    frames = a_all.shape[0]
    index = ldpc.layer_index(z)[:layers]
    r_msg = [np.zeros((frames,) + idx.shape, dtype=np.int64) for idx in index]
    active = np.ones(frames, dtype=bool)
    for _ in range(iters):
        changed = np.zeros(frames, dtype=bool)
        bad = np.zeros(frames, dtype=bool)
        for layer, idx in enumerate(index):
            a = a_all[:, idx]
            q = np.clip(a - r_msg[layer], -amax, amax)
            mag = np.minimum(np.abs(q), cmax)
            first = np.argmin(mag, axis=1)
            min1 = np.take_along_axis(mag, first[:, None, :], axis=1)
            rest = mag.copy()
            np.put_along_axis(rest, first[:, None, :], cmax + 1, axis=1)
            min2 = rest.min(axis=1, keepdims=True)
            edge = np.arange(mag.shape[1])[None, :, None]
            m = np.maximum(np.where(edge == first[:, None, :], min2, min1) - offset, 0)
            neg = q < 0
            flip = np.logical_xor.reduce(neg, axis=1, keepdims=True) ^ neg
            r_new = np.where(flip, -m, m)
            a_new = np.clip(q + r_new, -amax, amax)
            hard = a_new < 0
            changed |= np.any(hard != (a < 0), axis=(1, 2))
            bad |= np.any(np.logical_xor.reduce(hard, axis=1), axis=1)
            keep = active[:, None, None]
            a_all[:, idx] = np.where(keep, a_new, a)
            r_msg[layer] = np.where(keep, r_new, r_msg[layer])
        active &= changed | bad
        if not active.any():
            break
    return (a_all < 0).astype(np.uint8)


# Interpolation
def snr_at(points, target=1e-2):
    """SNR where the FER falls through target, linear in log10(FER) between the bracketing points.

    points is a list of (snr, errors, frames) in increasing SNR. Returns None
    when no pair of neighbours brackets the target with errors on both sides.
    """
    for (s0, e0, n0), (s1, e1, n1) in zip(points, points[1:]):
        f0, f1 = e0 / n0, e1 / n1
        if f0 >= target > f1:
            if e1 == 0:
                return None
            t = (np.log10(f0) - np.log10(target)) / (np.log10(f0) - np.log10(f1))
            return s0 + t * (s1 - s0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--code", choices=list(CODES), default="qpsk_r1_5")
    parser.add_argument("--snr", required=True, help="comma-separated SNR points in dB per QAM symbol")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--transmissions", type=int, default=1,
                        help="transmissions of every frame, combined in the soft buffer")
    parser.add_argument("--step-shift", type=int, default=0,
                        help="channel LLR step of 2^(5 - llr_w - shift) nats instead of the rule's")
    parser.add_argument("--variant", action="append", default=[],
                        help="app_w,check_w,offset,in_shift of an extra fixed-point decoder")
    parser.add_argument("--float-offset", type=float, action="append", default=[],
                        help="extra floating-point offset min-sum, offset in nats")
    parser.add_argument("--float-quantized", type=float, action="append", default=[],
                        help="floating-point offset min-sum on the fixed-point channel LLRs")
    parser.add_argument("--unsaturated", action="store_true",
                        help="with two or more transmissions, the extra decoders take the plain "
                        "sum of their LLRs, as an entry without a width limit would hold it")
    opts = parser.parse_args()

    snrs = [float(s) for s in opts.snr.split(",")]
    variants = [tuple(int(v) for v in text.split(",")) for text in opts.variant]
    columns = ["model", "minsum"] + [f"float_off{o:g}" for o in opts.float_offset] + \
        [f"floatq_off{o:g}" for o in opts.float_quantized] + \
        [f"var{'_'.join(str(v) for v in var)}" for var in variants]
    qm, z, kb, e = CODES[opts.code]
    print(f"# {opts.code}: Qm={qm} Z={z} kb={kb} E={e} rate={kb * z / e:.3f} llr_w={opts.llr_w} "
          f"step_shift={opts.step_shift} iters={ITERS} frames={opts.frames} "
          f"transmissions={opts.transmissions}")
    print("# snr_db " + " ".join(columns) + "  (frame errors)")
    table = {c: [] for c in columns}
    for snr in snrs:
        point = Point(opts.code, snr, opts.frames, opts.llr_w, opts.seed, opts.step_shift,
                      opts.transmissions)
        extra = point.app_fixed
        if opts.transmissions > 1:
            sent, inputs, _ = point.combined(opts.llr_w)
            point.app_fixed = extra = inputs[-1]
            cols = ldpc.buffer_columns(kb)[:-(-e // z)]
            total = sent.sum(axis=0)[:, cols]
            print(f"# {snr:.2f} dB: {np.mean(np.abs(total) > 2 ** (opts.llr_w - 1) - 1):.4f} of "
                  f"the summed LLRs beyond the LLR_W range, {np.mean(total == 0):.3f} at 0")
            if opts.unsaturated:
                extra = sent.sum(axis=0)
        counts = [int(point.frame_errors(point.decode_model()[0]).sum()),
                  int(point.frame_errors(point.decode_float()).sum())]
        counts += [int(point.frame_errors(point.decode_float(o)).sum()) for o in opts.float_offset]
        step = 2.0 ** (5 - opts.llr_w - opts.step_shift)
        for o in opts.float_quantized:
            hard, _, _ = ldpc.decode_float(extra * step, z, kb, point.layers, ITERS, o)
            counts.append(int(point.frame_errors(hard).sum()))
        for var in variants:
            hard = decode_variant(extra, z, kb, point.layers, ITERS, *var)
            counts.append(int(point.frame_errors(hard).sum()))
        for c, n in zip(columns, counts):
            table[c].append((snr, n, opts.frames))
        print(f"{snr:6.2f} " + " ".join(f"{n:5d}" for n in counts), flush=True)
    for c in columns:
        at = snr_at(table[c])
        print(f"# {c}: FER 1e-2 at " + ("not bracketed" if at is None else f"{at:.3f} dB"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
