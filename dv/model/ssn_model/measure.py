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
