#!/usr/bin/env python3
"""Codewords, expected payload packets and trailers for the output testbench."""

import argparse
import pathlib

import numpy as np


def crc16(bits):
    """CRC-16-CCITT, polynomial 0x1021, initial 0xFFFF, MSB first, no final inversion."""
    reg = 0xFFFF
    for b in bits:
        feedback = ((reg >> 15) & 1) ^ int(b)
        reg = (reg << 1) & 0xFFFF
        if feedback:
            reg ^= 0x1021
    return reg


def codeword(rng, k, good):
    payload = rng.integers(0, 2, size=k - 16)
    crc = crc16(payload)
    bits = np.concatenate([payload, [(crc >> (15 - i)) & 1 for i in range(16)]]).astype(np.int64)
    if not good:
        bits[int(rng.integers(0, k))] ^= 1
    return bits


def beats_of(bits):
    """128-bit beats: byte m holds c(8m) in its MSB and goes to lane m mod 16."""
    payload = np.packbits(bits[:-16].astype(np.uint8))
    beats = []
    for start in range(0, len(payload), 16):
        chunk = payload[start:start + 16]
        word = 0
        for lane, value in enumerate(chunk):
            word |= int(value) << (8 * lane)
        beats.append((word, (1 << len(chunk)) - 1))
    return beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=384)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=6)
    parser.add_argument("--kill", action="store_true")
    parser.add_argument("--plan", default="", help="comma list of packets, kill, rate chosen by seed")
    parser.add_argument("--out", default=".")
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)
    out = pathlib.Path(opts.out)
    name = "packets"
    if opts.plan:
        plan = opts.plan.split(",")
        name = plan[(opts.seed - 1) % len(plan)]
    opts.kill = opts.kill or name == "kill"
    if name == "rate":
        opts.bursts = 10
    # testbench settings: ready percentage, abort and rate expectations
    settings = {"kill": (70, 1, 0), "rate": (100, 0, 1)}.get(name, (70 if opts.lanes > 96 else 40, 0, 0))
    (out / "settings.txt").write_text(f"{name} {settings[0]} {settings[1]} {settings[2]}\n")
    zmax = {96: 1, 192: 2, 384: 3}[opts.lanes]
    fill_kill_done = False
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as exp:
        for n in range(opts.bursts):
            seq = (17 * n + opts.seed) % 256
            slot = int(rng.integers(0, 65536))
            zc = n % (zmax + 1) if n < zmax + 1 else int(rng.integers(0, zmax + 1))
            kb = int(rng.choice([6, 8, 9, 10]))
            z = 48 << zc
            k = kb * z
            ncw = 0 if n == 1 else int(rng.integers(1, 5))
            kill_cw = -1
            if opts.kill and n % 2 == 0 and ncw > 0:
                kill_cw = int(rng.integers(0, ncw))
                kb, zc = 10, min(zmax, 1)
                z = 48 << zc
                k = kb * z
            # The first odd burst with data is killed once its first column is taken, so
            # none of its packets leave
            fill_kill = int(opts.kill and n % 2 == 1 and ncw > 0 and not fill_kill_done)
            fill_kill_done = fill_kill_done or fill_kill == 1
            stim.write(f"B {seq} {slot} {zc} {kb} {ncw} {kill_cw} {fill_kill}\n")
            exp.write(f"B {seq} {ncw} {kill_cw}\n")
            iters_max = 0
            crc_pass = 0
            for cw in range(ncw):
                good = rng.random() < 0.7
                iters = int(rng.integers(1, 17))
                converged = int(rng.random() < 0.8)
                iters_max = max(iters_max, iters)
                bits = codeword(rng, k, good)
                stim.write(f"C {iters} {converged}\n")
                for col in range(kb):
                    value = 0
                    for r in range(z):
                        value |= int(bits[col * z + r]) << r
                    stim.write(f"{value:x}\n")
                beats = beats_of(bits)
                crc_ok = int(crc16(bits[:-16]) == int("".join(str(b) for b in bits[-16:]), 2))
                if fill_kill:
                    continue
                crc_pass += crc_ok
                exp.write(f"P {cw} {len(beats)} {crc_ok} {int(cw == ncw - 1)} {converged}\n")
                for word, keep in beats:
                    exp.write(f"{word:032x} {keep:04x}\n")
            exp.write(f"T {iters_max} {crc_pass} {0 if fill_kill else ncw}\n")
        stim.write("E\n")
        exp.write("E\n")


if __name__ == "__main__":
    main()
