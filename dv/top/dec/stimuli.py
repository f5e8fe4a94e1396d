#!/usr/bin/env python3
"""Writes the model's files for one decoder-path stimulus of the top-level tests."""

import argparse
import json
import os
import subprocess
import sys

DV = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(DV, "model"))
from ssn_model import ldpc, regs  # noqa: E402

COMMON = "win=256 nfft=1024 cp=1/8"

# Steady-state cycles per iteration by layers run, from the Scheduling table of
# the Decoder page, and the load, copy and drain cycles a group adds
ITERATION_CYCLES = ((4, 68), (10, 136), (20, 236), (30, 295), (35, 322), (40, 346), (42, 353))
GROUP_OVERHEAD = 55 + 10 + 13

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
    # The same switches at lifting sizes the lane builds accept: at 96 lanes
    # Z=96 then Z=48 and back, at 192 lanes Z=192 then Z=96 and Z=48 then Z=192
    "nonconv_switch_lanes96": {
        "desc": ["nsym=4 qam=256 z=96 kb=10 ncw=1 e=18432 iters=16",
                 "nsym=4 qam=16 z=48 kb=6 ncw=11 e=384 iters=10",
                 "nsym=4 qam=64 z=48 kb=9 ncw=4 e=2400 iters=16",
                 "nsym=4 qam=256 z=96 kb=8 ncw=3 e=3840 iters=10"],
        "corrupt": [0, 2],
        "guard": 0,
        "lanes": 96,
    },
    "nonconv_switch_lanes192": {
        "desc": ["nsym=4 qam=256 z=192 kb=10 ncw=1 e=18432 iters=16",
                 "nsym=4 qam=16 z=96 kb=8 ncw=9 e=960 iters=10",
                 "nsym=4 qam=64 z=48 kb=9 ncw=4 e=2400 iters=16",
                 "nsym=4 qam=256 z=192 kb=8 ncw=3 e=3840 iters=10"],
        "corrupt": [0, 2],
        "guard": 0,
        "lanes": 192,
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
    # Nine groups end in data symbol 23, the most one symbol can finish at 96
    # lanes: a short group of one codeword ends on carrier 47 and groups of two
    # (96 carriers) follow, so one ends on carrier 1 of symbol 23 and eight more
    # in the same symbol. With lookahead 3 that symbol leaves the estimator
    # together with the last three, after the burst's last sample. The last
    # three carry no codeword, because 24 more groups after the last sample
    # would take the completion past the 12,000 cycles of +bound_every_burst.
    "nine_groups": {
        "desc": ["nsym=27 qam=256 z=48 kb=6 ncw=385 e=384 iters=10"],
        "corrupt": [0],
        "lanes": 96,
        "lookahead": 3,
        "groups": 9,
    },
    # The same burst completes the most groups a data symbol can at 192 and 384
    # lanes as well, five and three in data symbol 23. The one-codeword short
    # group moves every later end to carrier 1 of that symbol. With G = 1 at
    # Z=192 or Z=384 no short group exists, and the first symbol with five or
    # three ends would be data symbol 95 or 191.
    "five_groups": {
        "desc": ["nsym=27 qam=256 z=48 kb=6 ncw=385 e=384 iters=10"],
        "corrupt": [0],
        "lanes": 192,
        "lookahead": 3,
        "groups": 5,
    },
    "three_groups": {
        "desc": ["nsym=27 qam=256 z=48 kb=6 ncw=385 e=384 iters=10"],
        "corrupt": [0],
        "lookahead": 3,
        "groups": 3,
    },
    # With lookahead 3 the last four data symbols leave the estimator after the
    # last sample, so every codeword that ends in them is decoded after it. Four
    # codewords of 18 layers (kb 6, E up to 8,208) end there in the shortest
    # such burst, the most decode work of any 256-QAM format at Z=384.
    "worst_cpl_lookahead3": {
        "desc": ["nsym=21 qam=256 z=384 kb=6 ncw=16 e=8080 iters=10"],
        "corrupt": [0],
        "lookahead": 3,
        "search": True,
    },
    # With lookahead 3 the last four data symbols leave the estimator together
    # after the last sample. A short group of one codeword ends on carrier 47 and
    # 192 groups of two follow, so the burst is full and 33 groups, the most at
    # 96 lanes, end in the last four symbols and are decoded after it.
    "tail_release": {
        "desc": ["nsym=24 qam=256 z=48 kb=6 ncw=385 e=384 iters=10"],
        "corrupt": [0],
        "lanes": 96,
        "lookahead": 3,
        "release": ("tail", 33),
    },
    # With lookahead 0 the first four data symbols leave the estimator together
    # at the last sample of symbol 3. Their 32 groups take longer than a symbol
    # time, so the decoder is still busy when symbol 4 follows. Every symbol is
    # full, so that symbols 4 to 7 find a backlog too.
    "head_release": {
        "desc": ["nsym=8 qam=256 z=48 kb=6 ncw=128 e=384 iters=10"],
        "corrupt": [0],
        "lanes": 96,
        "release": ("head", 32),
    },
    # The latency worst cases once more with every group combined into the entries
    # of a store of the same format just before. The completion of sixteen groups
    # needs the 16-entry build.
    "worst_z384_soft": {
        "desc": ["nsym=12 qam=256 z=384 kb=10 ncw=4 e=18432 iters=10 soft=store sbuf=0",
                 "nsym=12 qam=256 z=384 kb=10 ncw=4 e=18432 iters=10 soft=combine sbuf=0"],
        "corrupt": [0, 1],
    },
    "worst_cpl_lookahead3_soft": {
        "desc": ["nsym=21 qam=256 z=384 kb=6 ncw=16 e=8080 iters=10 soft=store sbuf=0",
                 "nsym=21 qam=256 z=384 kb=6 ncw=16 e=8080 iters=10 soft=combine sbuf=0"],
        "corrupt": [0, 1],
        "lookahead": 3,
        "soft_entries": 16,
    },
    # Combined bursts on each lane build, held to the LLR bound over six to eight
    # symbols: the smallest codewords in as many groups as the entries hold, stored
    # wrapped and then combined at another order, and a second pair at a larger
    # lifting size
    "soft_lanes96": {
        "desc": ["nsym=8 qam=256 z=48 kb=6 ncw=16 e=2304 iters=10 soft=store sbuf=0",
                 "nsym=6 qam=64 z=48 kb=6 ncw=16 e=1728 iters=10 soft=combine sbuf=0",
                 "nsym=8 qam=16 z=96 kb=8 ncw=4 e=4800 iters=10 soft=store sbuf=4",
                 "nsym=6 qam=256 z=96 kb=8 ncw=4 e=4800 iters=10 soft=combine sbuf=4"],
        "lanes": 96,
    },
    "soft_lanes192": {
        "desc": ["nsym=8 qam=256 z=48 kb=6 ncw=30 e=1232 iters=10 soft=store sbuf=0",
                 "nsym=6 qam=64 z=48 kb=6 ncw=30 e=864 iters=10 soft=combine sbuf=0",
                 "nsym=8 qam=16 z=192 kb=10 ncw=3 e=8000 iters=10 soft=store sbuf=5",
                 "nsym=6 qam=256 z=192 kb=10 ncw=3 e=9600 iters=10 soft=combine sbuf=5"],
        "lanes": 192,
    },
    "soft_lanes384": {
        "desc": ["nsym=8 qam=256 z=48 kb=6 ncw=60 e=616 iters=10 soft=store sbuf=0",
                 "nsym=6 qam=64 z=48 kb=6 ncw=60 e=432 iters=10 soft=combine sbuf=0",
                 "nsym=8 qam=16 z=384 kb=10 ncw=3 e=8000 iters=10 soft=store sbuf=5",
                 "nsym=7 qam=256 z=384 kb=10 ncw=3 e=12800 iters=10 soft=combine sbuf=5"],
    },
    # Every entry of the 16-entry build: a pair on entries 12 to 15 and a store of
    # eight groups below them
    "soft16": {
        "desc": ["nsym=6 qam=16 z=96 kb=10 ncw=14 e=1200 iters=10 soft=store sbuf=12",
                 "nsym=4 qam=256 z=48 kb=6 ncw=60 e=384 iters=10 soft=store sbuf=4",
                 "nsym=4 qam=64 z=96 kb=10 ncw=14 e=1200 iters=10 soft=combine sbuf=12"],
        "soft_entries": 16,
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


def iteration_cycles(layers):
    for (low, low_cycles), (high, high_cycles) in zip(ITERATION_CYCLES, ITERATION_CYCLES[1:]):
        if low <= layers <= high:
            return low_cycles + (high_cycles - low_cycles) * (layers - low) / (high - low)
    raise ValueError(f"{layers} layers")


def group_cycles(d):
    return d.iters * iteration_cycles(ldpc.layers_run(d.z, d.kb, d.e)) + GROUP_OVERHEAD


def group_ends(d, lanes):
    """Data symbol of the last QAM symbol of each codeword group, with the
    short group first as the interface specification's Decoder section gives."""
    per_group = max(1, lanes // d.z)
    short = d.ncw % per_group
    sizes = ([short] if short else []) + [per_group] * (d.ncw // per_group)
    per_codeword = d.e // d.qm
    ends = []
    done = 0
    for size in sizes:
        done += size
        ends.append((done * per_codeword - 1) // d.data_carriers)
    return ends


def groups_per_symbol(d, lanes):
    counts = [0] * d.nsym
    for symbol in group_ends(d, lanes):
        counts[symbol] += 1
    return counts


def release_symbol(d, n, lookahead):
    """Data symbol whose pilots the time filter waits for before symbol n."""
    return min(d.nsym - 1, max(n + lookahead, 3))


def released_with(d, n, lookahead):
    """Data symbols that leave the estimator together with symbol n."""
    return [m for m in range(d.nsym) if release_symbol(d, m, lookahead) == release_symbol(d, n, lookahead)]


def check_release(name, d, lanes, lookahead, where, wanted):
    """The burst must be full of codewords and release four data symbols
    together at its start or end, with wanted groups ending in them."""
    symbols = released_with(d, 0 if where == "head" else d.nsym - 1, lookahead)
    counts = groups_per_symbol(d, lanes)
    groups = sum(counts[m] for m in symbols)
    spare = d.nsym * d.data_carriers - d.ncw * (d.e // d.qm)
    if len(symbols) != 4:
        raise SystemExit(f"{name}: {len(symbols)} data symbols released together at the {where}, expected 4")
    if spare >= d.e // d.qm:
        raise SystemExit(f"{name}: {spare} carriers without a codeword, the burst is not full")
    if groups != wanted:
        raise SystemExit(f"{name}: {groups} groups end in data symbols {symbols[0]} to {symbols[-1]}, "
                         f"expected {wanted}")
    symbol_cycles = (d.nfft + d.cp_len) * 575 / 30.72
    print(f"{name}: data symbols {symbols[0]} to {symbols[-1]} released together with {groups} groups, "
          f"about {groups * group_cycles(d):.0f} cycles of decoding against a symbol time of "
          f"{symbol_cycles:.1f}")
    return groups * group_cycles(d) > symbol_cycles


def late_groups(d, lanes, lookahead):
    """Groups that cannot be decoded before the burst's last sample."""
    return sum(1 for n in group_ends(d, lanes) if release_symbol(d, n, lookahead) == d.nsym - 1)


def completion_search(lanes, lookahead, max_nsym=40):
    """256-QAM bursts at Z=384 with the most decode work after their last sample:
    every legal kb and E, the most codewords that fit, nsym up to max_nsym."""
    found = []
    for kb in regs.KB_LEGAL:
        for e in range((kb + 2) * 384, 18432 + 1, 8):
            for nsym in range(4, max_nsym + 1):
                ncw = min(4095, nsym * 770 // (e // 8))
                if ncw < 1:
                    continue
                d = regs.parse_descriptor(f"{COMMON} nsym={nsym} qam=256 z=384 kb={kb} ncw={ncw} e={e} iters=10")
                late = late_groups(d, lanes, lookahead)
                found.append((late * group_cycles(d), -nsym, e, d, late))
    found.sort(key=lambda item: item[:3], reverse=True)
    return found


def check_switch(name, stimulus, descs, summary):
    """Every burst meant not to converge runs to its cap in the model, and a burst
    at another lifting size follows it at once."""
    stuck = sorted(set(stimulus.get("corrupt", [])) | set(stimulus.get("undecodable", {})))
    if not stuck:
        raise SystemExit(f"{name}: no burst is meant to run to its cap")
    if stimulus.get("guard", 1) != 0:
        raise SystemExit(f"{name}: the bursts are {stimulus.get('guard', 1)} symbols apart, not back to back")
    models = {burst["seq"]: burst.get("model", {}) for burst in summary["bursts"]}
    for seq in stuck:
        d = descs[seq]
        if seq + 1 >= len(descs):
            raise SystemExit(f"{name}: no burst follows burst {seq}")
        following = descs[seq + 1]
        if following.z == d.z:
            raise SystemExit(f"{name}: burst {seq + 1} keeps Z={d.z}")
        iters = models[seq].get("fixed_iters", [])
        if len(iters) != d.ncw or any(count != d.iters for count in iters):
            raise SystemExit(f"{name}: burst {seq} ran {iters} iterations in the model, expected its cap "
                             f"{d.iters} on each of {d.ncw} codewords")
        print(f"{name}: burst {seq} runs its cap of {d.iters} at Z={d.z}, burst {seq + 1} follows at "
              f"once at Z={following.z}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", choices=sorted(STIMULI))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("SSN_SEED", "1")))
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--llr-w", type=int, default=None, help="LLR width of the build, if not the stimulus's own")
    parser.add_argument("--switch", action="store_true",
                        help="require every burst that must not converge to run its cap and be "
                             "followed at once by another lifting size")
    opts = parser.parse_args()
    stimulus = STIMULI[opts.name]
    lanes = stimulus.get("lanes", 384)
    soft_entries = stimulus.get("soft_entries", regs.SOFT_ENTRIES)
    corrupt = stimulus.get("corrupt", [])
    undecodable = stimulus.get("undecodable", {})

    texts = [f"{COMMON} {text}" for text in stimulus["desc"]]
    for text in texts:
        if not regs.desc_legal(regs.parse_descriptor(text), lanes=lanes, soft_entries=soft_entries):
            raise SystemExit(f"{opts.name}: descriptor not legal at {lanes} lanes and {soft_entries} "
                             f"soft-buffer entries: {text}")

    cmd = [sys.executable, os.path.join(DV, "model", "gen_burst.py"), "--scenario", "list",
           "--seed", str(opts.seed), "--snr", str(opts.snr), "--guard", str(stimulus.get("guard", 1)),
           "--llr-w", str(opts.llr_w or stimulus.get("llr_w", 6)), "--lanes", str(lanes),
           "--soft-entries", str(soft_entries)]
    for text in texts:
        cmd += ["--desc", text]
    for seq in corrupt:
        cmd += ["--corrupt", str(seq)]
    for seq, snr in undecodable.items():
        cmd += ["--undecodable", str(seq), "--burst-snr", f"{seq}:{snr}"]
    lookahead = stimulus.get("lookahead", 0)
    if lookahead:
        cmd += ["--lookahead", str(lookahead)]

    # Groups per data symbol and decode work after the last sample, from the
    # grouping, data and time filter rules
    descs = [regs.parse_descriptor(text) for text in texts]
    for seq, d in enumerate(descs):
        counts = groups_per_symbol(d, lanes)
        late = late_groups(d, lanes, lookahead)
        print(f"burst {seq}: groups per data symbol " + " ".join(str(c) for c in counts))
        print(f"burst {seq}: {late} groups of {ldpc.layers_run(d.z, d.kb, d.e)} layers decoded after the last "
              f"sample, about {late * group_cycles(d):.0f} cycles at {d.iters} iterations")
    wanted = stimulus.get("groups")
    if wanted is not None:
        d = descs[0]
        bounded = groups_per_symbol(d, lanes)[:d.nsym - 3]
        if max(bounded) != wanted:
            raise SystemExit(f"{opts.name}: at most {max(bounded)} groups end in a data symbol with an "
                             f"LLR bound, expected {wanted}")
        print(f"{opts.name}: {wanted} groups end in data symbol {bounded.index(wanted)}")
    release = stimulus.get("release")
    if release is not None and not check_release(opts.name, descs[0], lanes, lookahead, *release):
        raise SystemExit(f"{opts.name}: the released groups decode within one symbol time")
    if stimulus.get("search"):
        found = completion_search(lanes, lookahead)
        shown = set()
        for work, _, _, d, late in found:
            if (d.kb, late) in shown:
                continue
            shown.add((d.kb, late))
            print(f"candidate: kb={d.kb} e={d.e} nsym={d.nsym} ncw={d.ncw}: {late} codewords of "
                  f"{ldpc.layers_run(d.z, d.kb, d.e)} layers after the last sample, about {work:.0f} cycles")
        chosen = late_groups(descs[0], lanes, lookahead) * group_cycles(descs[0])
        if chosen < found[0][0]:
            raise SystemExit(f"{opts.name}: the burst decodes {chosen:.0f} cycles after its last sample, "
                             f"the search found {found[0][0]:.0f}")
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
    if opts.switch:
        check_switch(opts.name, stimulus, descs, summary)
    print(f"{opts.name}: {len(texts)} bursts, model receiver as planned")
    return 0


if __name__ == "__main__":
    sys.exit(main())
