#!/usr/bin/env python3
"""The equalizer's noise quotient, modelled bit for bit, against round(Q/C) for every count."""

import pathlib
import random
import re
import sys

SUM_W = 34
COUNT_W = 11
MANT_W = 16
NOISE_MAX = 65535
REM_W = 15
STEPS = 6


def seed_table():
    """SEED_TABLE as the RTL holds it."""
    text = (pathlib.Path(__file__).resolve().parents[2] / "rtl/eq/ssn_eq_tables_pkg.sv").read_text()
    body = re.search(r"SEED_TABLE\[SEED_ENTRIES\] = '\{(.*?)\};", text, re.S).group(1)
    return [int(v) for v in re.findall(r"10'd(\d+)", body)]


SEED = seed_table()


def reciprocal(mant):
    """ssn_eq_recip: table seed, one Newton step, 16 bits truncated and held below 2^16."""
    seed = SEED[(mant >> 8) & 0x7F]
    error = (((-seed * mant) & ((1 << 27) - 1)) >> 8) & ((1 << 18) - 1)
    refined = seed * error
    return 0xFFFF if refined >> 27 else (refined >> 11) & 0xFFFF


def estimate(q, c):
    """Floor of the top 16 bits of Q times 1/C, and whether it exceeds 16 bits."""
    q_exp = q.bit_length() - 1
    c_exp = c.bit_length() - 1
    q_mant = (q << (SUM_W - 1 - q_exp)) >> (SUM_W - MANT_W)
    c_mant = c << (MANT_W - 1 - c_exp)
    shift = MANT_W - 1 + 16 + c_exp - q_exp
    if shift <= 0:
        return 0, True
    if shift > 2 * MANT_W:
        return 0, False
    value = (reciprocal(c_mant) * q_mant) >> shift
    return value & NOISE_MAX, value > NOISE_MAX


def report(q, c):
    """ssn_eq_stats from T11 on: estimate, remainder in its low bits, steps, saturation."""
    value, over = estimate(q, c)
    remainder = (q - value * c) % (1 << REM_W)
    steps = sum(2 * remainder >= (2 * j + 1) * c for j in range(STEPS))
    return NOISE_MAX if over or value + steps > NOISE_MAX else value + steps


def main():
    rng = random.Random(1)
    failed = 0
    checked = 0
    worst_low = 0.0
    for m in range(1 << (MANT_W - 1), 1 << MANT_W):
        exact = 2.0 ** 31 / m
        if reciprocal(m) > exact:
            print(f"FAIL reciprocal of {m} above 2^31/m")
            failed += 1
        worst_low = max(worst_low, 1 - reciprocal(m) / exact)
    worst_lag = 0.0
    for c in range(1, 1 << COUNT_W):
        half = c // 2
        tops = [65533, 65534, 65535, 65536, 65537] + [rng.randrange(1, 65533) for _ in range(8)]
        sums = [(1 << SUM_W) - 1, 1, c - 1]
        for k in tops:
            sums += [k * c + half + d for d in (-2, -1, 0, 1, 2)] + [k * c, k * c - 1]
        sums += [rng.randrange(1, 65536 * c) for _ in range(40)]
        sums += [rng.randrange(1, 1 << SUM_W) for _ in range(10)]
        for q in sums:
            expected = min(NOISE_MAX, (2 * q + c) // (2 * c))
            checked += 1
            value, over = estimate(q, c)
            if not over:
                worst_lag = max(worst_lag, q / c - value)
            if report(q, c) != expected:
                failed += 1
                if failed < 20:
                    print(f"FAIL Q {q} C {c}: report {report(q, c)}, expected {expected}")
    print(f"reciprocal at most {worst_low:.3g} below 2^31/m over every mantissa")
    print(f"estimate at most {worst_lag:.2f} below Q/C, {STEPS} steps cover {STEPS + 0.5}")
    if worst_lag >= STEPS + 0.5 or worst_lag * ((1 << COUNT_W) - 1) >= 1 << (REM_W - 1):
        print("FAIL the steps or the remainder's bits do not cover the estimate's shortfall")
        failed += 1
    print(f"{checked} sums over C from 1 to {(1 << COUNT_W) - 1}, {failed} failures")
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
