#!/usr/bin/env python3
"""Spread of the model's SNR report over independent AWGN bursts against the specification."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from ssn_model import channel, measure, regs, rx, tx, wiener  # noqa: E402

# Formats of the specification's table and the bursts run at each SNR
CASES = (((2, 1024), 0.0, 1000), ((1, 512), 0.0, 1000), ((4, 1024), 0.0, 500), ((1, 1024), 0.0, 500),
         ((2, 1024), 10.0, 300), ((1, 512), 10.0, 300))
DESC = {1024: "win=256 nfft=1024 cp=1/8 nsym=4 qam=4 z=48 kb=10 ncw=1 e=6000 iters=10 coef=0",
        512: "win=256 nfft=512 cp=1/8 nsym=4 qam=4 z=96 kb=10 ncw=1 e=3080 iters=10 coef=0"}
# The SNR scenario's detection threshold, 0.125, which 0 dB clears
DETECT_THRESHOLD = 0x2000
LEAD = 300
TAIL = 200


def taps(d, snr_db):
    back = min(rx.BACKOFF, d.cp_len)
    delays, power = wiener.delay_window(d.cp_len, back)
    t_taps, f_taps = wiener.coefficients(delays, power, 0.0, snr_db, d.nfft, d.cp_len, 0, back)
    return wiener.from_words(wiener.to_words(t_taps, f_taps))


def one_burst(d, antennas, snr_db, t_taps, f_taps, rng):
    """snr_db of the floating-point receiver on one burst, and whether its detection found it."""
    b = tx.burst(d, seed=int(rng.integers(1 << 30)))
    offset = int(rng.integers(0, d.win))
    x = np.concatenate([np.zeros(LEAD + offset, dtype=complex), b.samples, np.zeros(TAIL, dtype=complex)])
    ch = channel.Channel(snr_db=snr_db, seed=int(rng.integers(1 << 30)))
    y, _ = channel.apply(x, ch, antennas, d.nfft)
    i_part, q_part = tx.quantize(y, tx.gain_for_rms(2048, d.nfft))
    ports = i_part + 1j * q_part.astype(float)

    # At 0 dB the coarse peak now and then lands just ahead of the plateau, and fine timing,
    # which searches one prefix either side of it, misses the burst. The block has its own
    # coarse rule, so such a burst is measured at the true start and CFO, as gen_burst.py does.
    found = rx.detect(ports, d, LEAD, threshold=DETECT_THRESHOLD)
    start, cfo = (found.start, found.cfo) if found is not None else (LEAD + offset, ch.cfo)
    symbols = rx.fft_symbols(ports, d, start, cfo)
    return rx.estimate(symbols, d, t_taps, f_taps).snr_db, found is not None


def main():
    seed = int(os.environ.get("SSN_SEED", "1"))
    failed = 0
    for number, ((antennas, nfft), snr_db, bursts) in enumerate(CASES):
        d = regs.parse_descriptor(DESC[nfft])
        d.ant = (1 << antennas) - 1
        t_taps, f_taps = taps(d, snr_db)
        rng = np.random.default_rng([seed, number])
        reports = [one_burst(d, antennas, snr_db, t_taps, f_taps, rng) for _ in range(bursts)]
        missed = sum(not found for _, found in reports)
        error = np.array([report for report, _ in reports]) - snr_db

        # spread against the table, and the table against its formula
        table = measure.SNR_SPREAD_DB[(antennas, nfft)][int(snr_db)]
        formula = measure.spread_formula_db(antennas, nfft, snr_db)
        spread = float(np.std(error, ddof=1))
        low, high = measure.spread_bounds(table, bursts)
        ok = low <= spread <= high
        ok &= abs(formula - table) <= measure.SPREAD_ROUNDING_DB

        # share beyond 1 dB against what the measured spread predicts for a normal error
        beyond = int((np.abs(error) > 1.0).sum())
        share, count_low, count_high = measure.miss_bounds(float(error.mean()), spread, bursts)
        table_share, _, _ = measure.miss_bounds(0.0, table, bursts)
        ok &= count_low <= beyond <= count_high

        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {antennas} antennas {nfft} points {snr_db:.0f} dB: "
              f"{bursts} bursts, {missed} at the true timing, spread {spread:.3f} dB (table {table:.2f}, formula "
              f"{formula:.3f}, accepted {low:.3f} to {high:.3f}), mean error {error.mean():+.3f} dB, "
              f"beyond 1 dB {beyond} ({100 * beyond / bursts:.1f} %, the spread predicts "
              f"{100 * share:.1f} % or {count_low} to {count_high}, the table {100 * table_share:.1f} %)",
              flush=True)
    print("TEST PASSED" if not failed else "TEST FAILED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
