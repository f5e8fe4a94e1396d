#!/usr/bin/env python3
"""Writes the model's files for one decoder-path stimulus of the top-level tests."""

import argparse
import json
import os
import subprocess
import sys

DV = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(DV, "model"))
from ssn_model import regs  # noqa: E402

COMMON = "win=256 nfft=1024 cp=1/8"

# Each stimulus: descriptors in firmware notation, bursts sent as random bits
# (so that they never converge), guard symbols between bursts, and the build's
# lanes and LLR width
STIMULI = {
    # Every lifting size below 384 with full groups and a short first group,
    # kb 6, 8, 9 and 10, the smallest E and a wrapped stream of 18,432 bits
    "groups": {
        "desc": ["nsym=4 qam=16 z=48 kb=6 ncw=19 e=384 iters=10",
                 "nsym=4 qam=256 z=96 kb=8 ncw=22 e=960 iters=10",
                 "nsym=4 qam=16 z=192 kb=9 ncw=5 e=2112 iters=10",
                 "nsym=6 qam=256 z=96 kb=10 ncw=2 e=18432 iters=10"],
    },
    # Z=48, groups of 8: 3+8+8 at the smallest E, then a short group of two
    # at the largest E, which wraps the buffer almost eight times
    "group_z48": {
        "desc": ["nsym=4 qam=16 z=48 kb=6 ncw=19 e=384 iters=10",
                 "nsym=6 qam=256 z=48 kb=9 ncw=2 e=18432 iters=10"],
    },
    # Z=96, groups of 4: 2+4x5 at the smallest E, then a short group of
    # three with a wrapped stream
    "group_z96": {
        "desc": ["nsym=4 qam=256 z=96 kb=8 ncw=22 e=960 iters=10",
                 "nsym=6 qam=16 z=96 kb=10 ncw=3 e=5200 iters=10"],
    },
    # Z=192, groups of 2: 1+2+2 at the smallest E, then 1+2 wrapped
    "group_z192": {
        "desc": ["nsym=4 qam=16 z=192 kb=9 ncw=5 e=2112 iters=10",
                 "nsym=5 qam=256 z=192 kb=6 ncw=3 e=10240 iters=10"],
    },
    # The two pairs of lifting size and kb that no other stimulus sends: Z=192
    # with kb 6 in groups of 2, Z=48 with kb 9 in a full group and one more
    "lift_cross": {
        "desc": ["nsym=4 qam=256 z=192 kb=6 ncw=3 e=1536 iters=10",
                 "nsym=4 qam=64 z=48 kb=9 ncw=9 e=528 iters=10"],
    },
    # The largest format with every iteration run
    "worst_z384": {
        "desc": ["nsym=12 qam=256 z=384 kb=10 ncw=4 e=18432 iters=10"],
        "corrupt": [0],
    },
    # 17 codewords at Z=48 in groups of 1, 8 and 8, then the smallest
    # codewords, 16 per symbol with every symbol full
    "worst_z48": {
        "desc": ["nsym=7 qam=256 z=48 kb=10 ncw=17 e=2400 iters=10",
                 "nsym=6 qam=256 z=48 kb=6 ncw=96 e=384 iters=10"],
        "corrupt": [0, 1],
    },
    # The same smallest codewords with the highest cap
    "worst_small_cap16": {
        "desc": ["nsym=6 qam=256 z=48 kb=6 ncw=96 e=384 iters=16"],
        "corrupt": [0],
    },
    # A codeword that never converges, then at once a burst at another
    # lifting size, both ways round
    "nonconv_switch": {
        "desc": ["nsym=4 qam=256 z=384 kb=10 ncw=1 e=18432 iters=16",
                 "nsym=4 qam=16 z=48 kb=6 ncw=11 e=384 iters=10",
                 "nsym=4 qam=64 z=96 kb=9 ncw=4 e=2400 iters=16",
                 "nsym=4 qam=256 z=192 kb=8 ncw=3 e=3840 iters=10"],
        "corrupt": [0, 2],
        "guard": 0,
    },
    # Noise instead of random bits: a rate-5/6 burst at 10 dB, framing only,
    # then at once a burst at 30 dB and another lifting size
    "nonconv_lowsnr": {
        "desc": ["nsym=4 qam=256 z=384 kb=10 ncw=4 e=4608 iters=10",
                 "nsym=4 qam=16 z=96 kb=8 ncw=9 e=960 iters=10"],
        "undecodable": {0: 10.0},
        "guard": 0,
    },
    "lanes96": {
        "desc": ["nsym=5 qam=64 z=96 kb=10 ncw=2 e=9600 iters=10",
                 "nsym=4 qam=16 z=48 kb=8 ncw=5 e=480 iters=10",
                 "nsym=4 qam=256 z=96 kb=6 ncw=5 e=768 iters=10"],
        "corrupt": [2],
        "lanes": 96,
    },
    # The smallest codewords at Z=48 and Z=96 in every symbol, for the builds
    # with fewer lanes, where a group holds fewer of them
    "small_full": {
        "desc": ["nsym=6 qam=256 z=48 kb=6 ncw=96 e=384 iters=10",
                 "nsym=6 qam=256 z=96 kb=6 ncw=48 e=768 iters=10",
                 "nsym=6 qam=256 z=48 kb=6 ncw=95 e=384 iters=10"],
        "corrupt": [0, 1, 2],
        "lanes": 96,
    },
    "lanes192": {
        "desc": ["nsym=4 qam=256 z=192 kb=10 ncw=1 e=18432 iters=10",
                 "nsym=4 qam=16 z=96 kb=6 ncw=3 e=768 iters=10",
                 "nsym=4 qam=64 z=48 kb=9 ncw=6 e=528 iters=10",
                 "nsym=4 qam=256 z=192 kb=8 ncw=3 e=1920 iters=10"],
        "corrupt": [3],
        "lanes": 192,
    },
    "llr5": {
        "desc": ["nsym=4 qam=256 z=384 kb=10 ncw=1 e=18432 iters=10",
                 "nsym=6 qam=4 z=96 kb=10 ncw=1 e=9240 iters=10",
                 "nsym=4 qam=16 z=48 kb=6 ncw=9 e=384 iters=10"],
        "corrupt": [2],
        "llr_w": 5,
    },
    "llr7": {
        "desc": ["nsym=4 qam=64 z=192 kb=9 ncw=2 e=9000 iters=10",
                 "nsym=4 qam=16 z=96 kb=8 ncw=6 e=1200 iters=10",
                 "nsym=4 qam=256 z=384 kb=10 ncw=1 e=18432 iters=10"],
        "corrupt": [2],
        "llr_w": 7,
    },
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", choices=sorted(STIMULI))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SSN_SEED", "1")))
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--llr-w", type=int, default=None, help="LLR width of the build, if not the stimulus's own")
    opts = parser.parse_args()
    stimulus = STIMULI[opts.name]
    lanes = stimulus.get("lanes", 384)
    corrupt = stimulus.get("corrupt", [])
    undecodable = stimulus.get("undecodable", {})

    texts = [f"{COMMON} {text}" for text in stimulus["desc"]]
    for text in texts:
        if not regs.desc_legal(regs.parse_descriptor(text), lanes=lanes):
            raise SystemExit(f"{opts.name}: descriptor not legal at {lanes} lanes: {text}")

    cmd = [sys.executable, os.path.join(DV, "model", "gen_burst.py"), "--scenario", "list",
           "--seed", str(opts.seed), "--snr", str(opts.snr), "--guard", str(stimulus.get("guard", 1)),
           "--llr-w", str(opts.llr_w or stimulus.get("llr_w", 6))]
    for text in texts:
        cmd += ["--desc", text]
    for seq in corrupt:
        cmd += ["--corrupt", str(seq)]
    for seq, snr in undecodable.items():
        cmd += ["--undecodable", str(seq), "--burst-snr", f"{seq}:{snr}"]
    subprocess.run(cmd, check=True)

    # The model's own receiver must decode every burst sent as a codeword and
    # converge on none of those sent as random bits or in noise
    with open("summary.json") as f:
        summary = json.load(f)
    for burst in summary["bursts"]:
        model = burst.get("model", {})
        seq = burst["seq"]
        if model.get("start") != burst["preamble_start"]:
            raise SystemExit(f"burst {seq}: the model receiver found the preamble at {model.get('start')}")
        if seq in corrupt or seq in undecodable:
            if any(model["fixed_converged"]):
                raise SystemExit(f"burst {seq}: a corrupted codeword converged in the model")
        elif not all(model["fixed_ok"]):
            raise SystemExit(f"burst {seq}: the model receiver did not decode it: {model}")
    print(f"{opts.name}: {len(texts)} bursts, model receiver as planned")
    return 0


if __name__ == "__main__":
    sys.exit(main())
