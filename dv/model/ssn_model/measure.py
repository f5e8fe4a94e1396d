"""The completion's noise and sat_count, predicted on the block's 16-bit FFT output."""

import numpy as np
import scipy.signal

from . import rx, tx

FULL_SCALE = 32767
FIELD_MAX = 65535
DC_STEP = 1 / 4096

# The block's arithmetic ahead of the noise sum (derotator, FFT, output rounding) is held
# to 0.1 dB of the noise at 30 dB SNR, the smallest part of the specification's error
# budget for snr_db, which names no error in the noise sum. Taken as a share of the signal,
# that allows 2.33e-5 of the mean bin power, which grows relative to the noise above 30 dB.
ARITH_DB = 0.1
ARITH_SNR_DB = 30.0
ARITH_SHARE = (10 ** (ARITH_DB / 10) - 1) * 10 ** (-ARITH_SNR_DB / 10)

# The scale follows R of the strongest antenna where |P|^2 peaks. The block's fixed-point
# P may peak anywhere the model's |P|^2 is within 10 % of its largest, and its R may differ
# from the model's by the DC average's rounding.
PEAK_SHARE = 0.9
R_MARGIN = 0.005


def dc_removed(ports):
    """Port samples less the specification's DC average, dc <- dc + (x - dc)/4096 from 0."""
    x = np.asarray(ports, dtype=complex)
    dc = scipy.signal.lfilter([0.0, DC_STEP], [1.0, DC_STEP - 1.0], x, axis=-1)
    return x - dc


def scale_stages(r_max, nfft):
    """Halving stages of the FFT: the smallest S with R_max <= 840·2^(15 + 2S), at most log2 N."""
    for stages in range(int(np.log2(nfft)) + 1):
        if r_max <= 840 * 2.0 ** (15 + 2 * stages):
            return stages
    return int(np.log2(nfft))


def stage_choices(x, nfft, starts, cp_len):
    """Every S that the block may take: R_max over the positions where |P|^2 is near its peak."""
    half = nfft // 2
    low = max(0, min(starts) - nfft // 4)
    high = min(x.shape[1] - nfft, max(starts) + cp_len + nfft // 4)
    d = np.arange(low, high + 1)
    kernel = np.ones(half)
    prod = x[:, :-half] * np.conj(x[:, half:])
    p = np.convolve(prod.sum(axis=0), kernel, mode="valid")[d]
    r = np.array([np.convolve(np.abs(x[a, half:]) ** 2, kernel, mode="valid")[d]
                  for a in range(x.shape[0])]).max(axis=0)
    peak = np.abs(p) ** 2 >= PEAK_SHARE * (np.abs(p) ** 2).max()
    r_low, r_high = r[peak].min() * (1 - R_MARGIN), r[peak].max() * (1 + R_MARGIN)
    return sorted({scale_stages(r_low, nfft), scale_stages(r_high, nfft)})


def block_bins(x, desc, start, cfo, stages, backoff):
    """Every bin of the preamble and the data symbols at the block's scale, (antennas, 1 + nsym, N)."""
    n, cp = desc.nfft, desc.cp_len
    back = min(backoff, cp)
    out = np.zeros((x.shape[0], desc.nsym + 1, n), dtype=complex)
    for s in range(desc.nsym + 1):
        t0 = start + s * (n + cp) + cp - back
        t = np.arange(t0, t0 + n)
        seg = x[:, t0:t0 + n] * np.exp(-2j * np.pi * cfo * t)[None, :]
        if seg.shape[1] == n:
            out[:, s] = np.fft.fft(seg, axis=1) / 2.0 ** stages
    return out


def fields(ports, desc, starts, cfo, backoff=rx.BACKOFF):
    """Ranges (noise_lo, noise_hi, sat_lo, sat_hi) that the block's record must meet.

    ports: the burst's active antennas as driven, complex, shape (antennas, samples).
    starts: every burst start that the timing rule allows, since the noise on the
    empty bins changes with the window. cfo: the model's estimate. The block takes the
    angle of the same P, so the leakage of the even bins into the empty ones is common
    to both. A range of -1 is left unchecked.
    """
    x = dc_removed(ports)
    n = desc.nfft
    bins = tx.carrier_bins(n) % n
    empty = bins[rx.preamble_empty(n)]
    count = x.shape[0] * empty.size

    noise, sure, maybe, noise_known = [], [], [], True
    for stages in stage_choices(x, n, sorted(starts), desc.cp_len):
        for start in sorted(starts):
            mag = np.abs(block_bins(x, desc, start, cfo, stages, backoff))
            power = (mag[:, :, bins] ** 2).mean(axis=2).max(axis=0)
            q = np.floor(mag[:, 0, empty] ** 2 / 256 + 0.5).sum()

            # Arithmetic error against the strongest antenna's bin power in each symbol,
            # relative to the noise for the preamble's noise sum and six standard
            # deviations on one bin for saturation
            empty_power = 256 * q / count
            share = ARITH_SHARE * max(power[0] / max(empty_power, 1e-9), 10 ** (ARITH_SNR_DB / 10))
            error = 6 * np.sqrt(ARITH_SHARE * power)[None, :, None]
            noise.append((q / count * (1 - share), q / count * (1 + share)))

            # A bin is surely saturated beyond sqrt(2) of full scale, whatever its phase
            sure.append(int((mag[:, :, bins] > np.sqrt(2) * (FULL_SCALE + 1) + error).sum()))
            maybe.append(int((mag > FULL_SCALE - error).sum()))
            if (mag[:, :1, empty] > FULL_SCALE - error[:, :1]).any():
                noise_known = False

    # Each term and the quotient are rounded, half an LSB each
    noise_lo = min(max(int(np.floor(min(lo for lo, _ in noise) - 1)), 0), FIELD_MAX)
    noise_hi = min(int(np.ceil(max(hi for _, hi in noise) + 1)), FIELD_MAX)
    if not noise_known:
        noise_lo = noise_hi = -1
    return noise_lo, noise_hi, min(min(sure), FIELD_MAX), min(max(maybe), FIELD_MAX)


# Standard deviation of snr_db in dB by antennas and FFT size, then SNR, with four data
# symbols, as the specification's table gives it
SNR_SPREAD_DB = {(4, 1024): {0: 0.31, 10: 0.13, 20: 0.11, 30: 0.11},
                 (2, 1024): {0: 0.44, 10: 0.19, 20: 0.15, 30: 0.15},
                 (1, 1024): {0: 0.62, 10: 0.26, 20: 0.22, 30: 0.21},
                 (1, 512): {0: 0.88, 10: 0.37, 20: 0.31, 30: 0.30}}
# The table rounds to 0.01 dB
SPREAD_ROUNDING_DB = 0.005
SPREAD_CONFIDENCE = 0.999


def spread_formula_db(antennas, nfft, snr_db, nsym=4):
    """The specification's formula for the standard deviation of snr_db."""
    rho = 10 ** (snr_db / 10)
    used = tx.used_count(nfft)
    pilots = antennas * nsym * used // 12
    empty = antennas * (used // 2 - 4)
    return 10 / np.log(10) * np.sqrt((1 + 2 * rho) / (rho ** 2 * pilots) + (1 + 1 / rho) ** 2 / empty)


def spread_bounds(sigma_db, bursts, confidence=SPREAD_CONFIDENCE):
    """Range of the sample standard deviation of bursts estimates whose true standard
    deviation is sigma_db, give or take the table's rounding: the two-sided chi-square
    interval with bursts - 1 degrees of freedom."""
    from scipy import stats
    dof = bursts - 1
    tail = (1 - confidence) / 2
    low = (sigma_db - SPREAD_ROUNDING_DB) * np.sqrt(stats.chi2.ppf(tail, dof) / dof)
    high = (sigma_db + SPREAD_ROUNDING_DB) * np.sqrt(stats.chi2.ppf(1 - tail, dof) / dof)
    return float(low), float(high)


def miss_bounds(mean_db, sigma_db, bursts, limit_db=1.0, confidence=SPREAD_CONFIDENCE):
    """Share of bursts beyond limit_db that a normal spread predicts, and the range of the
    count of such bursts at the confidence."""
    from scipy import stats
    share = float(stats.norm.sf((limit_db - mean_db) / sigma_db) + stats.norm.cdf((-limit_db - mean_db) / sigma_db))
    low, high = stats.binom.interval(confidence, bursts, share)
    return share, int(low), int(high)
