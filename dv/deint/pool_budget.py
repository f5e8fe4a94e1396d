#!/usr/bin/env python3
"""Groups per data symbol and pool columns in flight, over every legal format."""

import argparse
import math
import sys

POOL_COLS = 104
CARRIERS = 770
QM = (2, 4, 6, 8)
KB = (6, 8, 9, 10)
LIFT = (48, 96, 192, 384)
E_MAX = 18432
LANE_BUILDS = (96, 192, 384)


def symbol_groups(lanes):
    """Output queue depth: a short first group, then groups of 8*LANES bits."""
    return 1 + math.ceil((CARRIERS * 8 - 8 * 48) / (8 * lanes))


def stored_cols(z, kb, e):
    ncb = (40 + kb) * z
    return 40 + kb if e > ncb else math.ceil(e / z)


def symbol_window(lanes, z, e, qm):
    """Most groups one data symbol completes and touches, anywhere and in
    the burst's first data symbol.

    Groups are ``G = LANES/Z`` codewords of ``E`` bits, except the burst's
    first, which holds ``r`` codewords. A symbol carries ``770*Qm`` bits.
    """
    bits = CARRIERS * qm
    full = (lanes // z) * e
    done = math.ceil(bits / full)
    touched = math.ceil((bits - 1) / full) + 1
    first_touched = math.ceil(bits / full)
    for first in range(1, lanes // z):
        short = first * e
        if short <= bits:
            done = max(done, 1 + (bits - short) // full)
        if short < bits:
            first_touched = max(first_touched, 1 + math.ceil((bits - short) / full))
    return done, max(touched, first_touched), first_touched


def budget(lanes):
    depth = max(2, symbol_groups(lanes))
    places = 2 + depth + 2 + 1
    worst_done = (0, None)
    worst_first = (0, None)
    worst_steady = (0, None)
    worst_touched = (0, None)
    load_margin = None
    for z in (z for z in LIFT if z <= lanes):
        for kb in KB:
            for qm in QM:
                assert (kb + 2) * z >= 8 * z
                for e in range((kb + 2) * z, E_MAX + 1, qm):
                    cols = stored_cols(z, kb, e)
                    done, touched, first_touched = symbol_window(lanes, z, e, qm)
                    fmt = (z, kb, qm, e, cols, done, touched)
                    worst_done = max(worst_done, (done, fmt))
                    worst_first = max(worst_first, (cols * (first_touched - 1), fmt))
                    worst_steady = max(worst_steady, (cols * (touched - 1), fmt))
                    worst_touched = max(worst_touched, (cols * touched, fmt))
                    # cycles of one whole group at two symbols a cycle, less its load
                    if touched >= 3:
                        margin = (lanes // z) * e // (2 * qm) - cols
                        load_margin = margin if load_margin is None else min(load_margin, margin)
    return depth, places, worst_done, worst_first, worst_steady, worst_touched, load_margin


def describe(entry):
    value, (z, kb, qm, e, cols, done, touched) = entry
    return (f"{value} (Z={z} kb={kb} Qm={qm} E={e}, {cols} stored columns, "
            f"{done} groups completed and {touched} touched per symbol)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, nargs="*", default=list(LANE_BUILDS))
    args = parser.parse_args()

    failed = False
    for lanes in args.lanes:
        depth, places, done, first, steady, touched, margin = budget(lanes)
        print(f"LANES {lanes}: queue depth {depth}, {places} places from the open groups "
              f"to the decoder's load")
        print(f"  groups completed by one data symbol: {describe(done)}")
        print(f"  columns of data symbol 0, its first group loaded: {describe(first)}")
        print(f"  columns of any symbol, its first group loaded: {describe(steady)}")
        print(f"  columns of any symbol, every group held: {describe(touched)}")
        print(f"  cycles of a whole group beyond the load of its stored columns: {margin}")
        print(f"  columns of every place held by the smallest groups: {places * 8}")
        if done[0] > depth:
            print(f"FAIL LANES {lanes}: a symbol completes {done[0]} groups, queue holds {depth}")
            failed = True
        for name, need in (("data symbol 0", first[0]), ("a steady stream", steady[0])):
            if need > POOL_COLS:
                print(f"FAIL LANES {lanes}: {name} needs {need} of {POOL_COLS} columns")
                failed = True
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
