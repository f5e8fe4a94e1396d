"""Transmitter of the air interface: sequences, framing, QAM, interleaver and OFDM."""

from dataclasses import dataclass, field

import numpy as np

from . import ldpc
from .regs import Descriptor

PREAMBLE_INIT = (1, 1, 1, 1, 1, 1, 1, 1, 1)
PILOT_INIT = (1, 0, 1, 0, 0, 1, 0, 1, 0)
QAM_SCALE = {2: np.sqrt(2), 4: np.sqrt(10), 6: np.sqrt(42), 8: np.sqrt(170)}


def sequence(init, length):
    """c(n+9) = c(n+4) xor c(n) from nine initial bits."""
    c = np.zeros(max(length, 9), dtype=np.uint8)
    c[:9] = init
    for n in range(length - 9):
        c[n + 9] = c[n + 4] ^ c[n]
    return c[:length]


def used_count(nfft):
    return 840 if nfft == 1024 else 420


def carrier_bins(nfft):
    """Signed FFT bin of every used carrier k = 0 .. Nu-1."""
    nu = used_count(nfft)
    k = np.arange(nu)
    return np.where(k < nu // 2, k - nu // 2, k - nu // 2 + 1)


def preamble_carriers(nfft):
    """Preamble value on every used carrier (zero on odd bins)."""
    bins = carrier_bins(nfft)
    even = np.flatnonzero(bins % 2 == 0)
    c = sequence(PREAMBLE_INIT, 2 * even.size).astype(float)
    out = np.zeros(bins.size, dtype=complex)
    out[even] = (1 - 2 * c[0::2]) + 1j * (1 - 2 * c[1::2])
    return out


def pilot_values(nfft):
    return 1.0 - 2.0 * sequence(PILOT_INIT, used_count(nfft))


def pilot_mask(nfft, n):
    """Carriers of data symbol n that hold a pilot."""
    return np.arange(used_count(nfft)) % 12 == 3 * (n % 4)


def qam_map(bits, qm):
    """Gray QAM of TS 38.211 section 5.1; bit i of a symbol is b(i)."""
    b = 1 - 2 * np.asarray(bits, dtype=float).reshape(-1, qm)
    re = np.zeros(b.shape[0])
    im = np.zeros(b.shape[0])
    for level in range(qm // 2 - 1, -1, -1):
        amp = 2 ** (qm // 2 - 1 - level)
        re = b[:, 2 * level] * (amp - re) if level < qm // 2 - 1 else b[:, 2 * level] * 1.0
        im = b[:, 2 * level + 1] * (amp - im) if level < qm // 2 - 1 else b[:, 2 * level + 1] * 1.0
    return (re + 1j * im) / QAM_SCALE[qm]


def constellation(qm):
    """All 2^qm points and their bit labels, shape (2^qm,) and (2^qm, qm)."""
    labels = ((np.arange(2 ** qm)[:, None] >> (qm - 1 - np.arange(qm))[None, :]) & 1).astype(np.uint8)
    return qam_map(labels.reshape(-1), qm), labels


def interleave(stream, qm):
    """QAM symbol bits, shape (E/Qm, Qm): bit i of symbol j is stream bit i·E/Qm + j."""
    stream = np.asarray(stream)
    return stream.reshape(qm, -1).T


def deinterleave(symbol_values, qm):
    """Inverse of interleave for per-bit values of shape (E/Qm, Qm)."""
    return np.asarray(symbol_values).T.reshape(-1)


def ofdm_symbol(carriers, nfft, cp_len):
    """Unitary IFFT of the used carriers with the cyclic prefix in front."""
    full = np.zeros(nfft, dtype=complex)
    full[carrier_bins(nfft) % nfft] = carriers
    body = np.fft.ifft(full) * np.sqrt(nfft)
    return np.concatenate([body[nfft - cp_len:], body])


def payload_bytes(info):
    """Payload bytes of a codeword's information bits, c_8m in the MSB of byte m."""
    return np.packbits(np.asarray(info[:-16], dtype=np.uint8))


@dataclass
class Burst:
    desc: Descriptor
    samples: np.ndarray
    info: list = field(default_factory=list)
    codewords: list = field(default_factory=list)
    grid: np.ndarray = None
    data_symbols: np.ndarray = None

    @property
    def symbol_len(self):
        return self.desc.nfft + self.desc.cp_len

    @property
    def payloads(self):
        return [payload_bytes(i) for i in self.info]


def burst(desc, payload=None, seed=0):
    """Burst of desc at unit mean power per used carrier.

    payload is a list of ncw bit arrays of kb·Z - 16 bits, or None for
    random bits from seed. Padding carriers take random bits from seed.
    """
    rng = np.random.default_rng(seed)
    qm, z, kb, e = desc.qm, desc.z, desc.kb, desc.e
    nu = used_count(desc.nfft)

    infos, cws, syms = [], [], []
    for c in range(desc.ncw):
        bits = rng.integers(0, 2, kb * z - 16) if payload is None else payload[c]
        info = ldpc.attach_crc(bits)
        cw = ldpc.encode(info, z, kb)
        stream = ldpc.rate_match(cw, z, kb, e)
        infos.append(info)
        cws.append(cw)
        syms.append(qam_map(interleave(stream, qm).reshape(-1), qm))

    total = desc.nsym * desc.data_carriers
    pad = total - desc.ncw * (e // qm)
    syms.append(qam_map(rng.integers(0, 2, pad * qm), qm))
    data = np.concatenate(syms)

    # resource grid, data in carrier order symbol by symbol
    grid = np.zeros((desc.nsym, nu), dtype=complex)
    pilots = pilot_values(desc.nfft)
    pos = 0
    for n in range(desc.nsym):
        mask = pilot_mask(desc.nfft, n)
        grid[n, mask] = pilots[mask]
        grid[n, ~mask] = data[pos:pos + (~mask).sum()]
        pos += (~mask).sum()

    parts = [ofdm_symbol(preamble_carriers(desc.nfft), desc.nfft, desc.cp_len)]
    parts += [ofdm_symbol(grid[n], desc.nfft, desc.cp_len) for n in range(desc.nsym)]
    return Burst(desc=desc, samples=np.concatenate(parts), info=infos, codewords=cws,
                 grid=grid, data_symbols=data)


def quantize(x, gain):
    """16-bit I/Q of gain·x, rounded and saturated; returns int16 arrays (I, Q)."""
    y = np.asarray(x) * gain
    i = np.clip(np.round(y.real), -32768, 32767).astype(np.int16)
    q = np.clip(np.round(y.imag), -32768, 32767).astype(np.int16)
    return i, q


def gain_for_rms(rms, nfft):
    """Gain that puts a unit-power-per-carrier signal at the given complex RMS."""
    return rms / np.sqrt(used_count(nfft) / nfft)


def sample_words(i, q):
    """Port words, I in bits 15:0 and Q in bits 31:16."""
    return (i.astype(np.int64) & 0xFFFF) | ((q.astype(np.int64) & 0xFFFF) << 16)
