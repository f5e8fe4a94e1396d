#!/usr/bin/env python3
"""Frame error rate of the fixed-point decoder against floating-point min-sum over AWGN."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ssn_model import ldpc, rx, tx  # noqa: E402


def run_point(opts, snr_db, rng):
    qm = {4: 2, 16: 4, 64: 6, 256: 8}[opts.qam]
    z, kb, e = opts.z, opts.kb, opts.e
    layers = ldpc.layers_run(z, kb, e)
    sigma2 = 10 ** (-snr_db / 10)
    errors = {"fixed": 0, "float": 0}
    done = 0
    while done < opts.frames:
        batch = min(opts.batch, opts.frames - done)
        infos, fixed_in, float_in = [], [], []
        for _ in range(batch):
            info = ldpc.attach_crc(rng.integers(0, 2, kb * z - 16))
            stream = ldpc.rate_match(ldpc.encode(info, z, kb), z, kb, e)
            sym = tx.qam_map(tx.interleave(stream, qm).reshape(-1), qm)
            noisy = sym + (rng.normal(size=sym.size) + 1j * rng.normal(size=sym.size)) * np.sqrt(sigma2 / 2)
            llr = tx.deinterleave(rx.demap(noisy, np.full(sym.size, 1 / sigma2), qm), qm)
            infos.append(info)
            float_in.append(rx.recover_float(llr, z, kb, e))
            fixed_in.append(ldpc.rate_recover(rx.quantize_llr(llr, opts.scale, opts.llr_w), z, kb, e,
                                              opts.llr_w))
        hard_q, _, _ = ldpc.decode_fixed(np.stack(fixed_in), z, kb, layers, opts.iters, opts.llr_w)
        hard_f, _, _ = ldpc.decode_float(np.stack(float_in), z, kb, layers, opts.iters, opts.offset)
        for f, info in enumerate(infos):
            errors["fixed"] += not np.array_equal(hard_q[f, :kb * z], info)
            errors["float"] += not np.array_equal(hard_f[f, :kb * z], info)
        done += batch
    return errors["fixed"] / done, errors["float"] / done


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--qam", type=int, default=4)
    parser.add_argument("--z", type=int, default=96)
    parser.add_argument("--kb", type=int, default=10)
    parser.add_argument("--e", type=int, default=4800, help="4800 gives rate 1/5 at z=96, kb=10")
    parser.add_argument("--iters", type=int, default=10)
    parser.add_argument("--llr-w", type=int, default=6)
    parser.add_argument("--scale", type=float, default=2.0, help="fixed-point LLR per unit of LLR")
    parser.add_argument("--offset", type=float, default=None,
                        help="offset of the float decoder, by default the fixed offset 1 in LLR units")
    parser.add_argument("--snr", default="-5:-3:0.5", help="first:last:step in dB per QAM symbol")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--batch", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args()

    if opts.offset is None:
        opts.offset = 1.0 / opts.scale
    rng = np.random.default_rng(opts.seed)
    first, last, step = (float(v) for v in opts.snr.split(":"))
    print(f"# qam={opts.qam} z={opts.z} kb={opts.kb} e={opts.e} rate={(opts.kb * opts.z) / opts.e:.3f} "
          f"llr_w={opts.llr_w} scale={opts.scale} frames={opts.frames}")
    print("# snr_db fer_fixed fer_float")
    for snr in np.arange(first, last + step / 2, step):
        fixed, floating = run_point(opts, snr, rng)
        print(f"{snr:6.2f} {fixed:.4f} {floating:.4f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
