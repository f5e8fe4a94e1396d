"""Register map, descriptor and completion encodings."""

from dataclasses import dataclass, fields

ID_VALUE = 0x53534E01

ID = 0x000
BUILD = 0x004
SLOT_NEXT = 0x008
SLOT_LEN = 0x00C
TIME = 0x010
SAMPLE_COUNT = 0x014
TIMEOUT = 0x018
BACKOFF = 0x01C
DETECT = 0x020
DESC0 = 0x030
DESC1 = 0x034
DESC2 = 0x038
DESC3 = 0x03C
DESC_POST = 0x040
QUEUE = 0x044
CPL0 = 0x050
CPL1 = 0x054
CPL2 = 0x058
CPL3 = 0x05C
CPL4 = 0x060
CPL5 = 0x064
CPL_POP = 0x068
ABORT = 0x070
ABORT_RESULT = 0x074
COEF_BANK = 0x080
COEF_COMMIT = 0x084
COEF_STATUS = 0x088
IRQ_STATUS = 0x090
IRQ_ENABLE = 0x094
ERROR = 0x098
COUNTERS = ("CNT_REFUSED", "CNT_MISSED", "CNT_LATE", "CNT_DROP", "CNT_TIMEOUT",
            "CNT_ABORTED", "CNT_OVERRUN", "CNT_SKEW", "CNT_SLOT", "CNT_COEF_MISSING",
            "CNT_COMPLETED")
COUNTER = {name: 0x0A0 + 4 * i for i, name in enumerate(COUNTERS)}
COEF_WINDOW = 0x1000
COEF_WORDS = 976

RESET = {ID: ID_VALUE, SLOT_NEXT: 0, SLOT_LEN: 15360, TIME: 0, SAMPLE_COUNT: 0, TIMEOUT: 0,
         BACKOFF: 8, DETECT: 0x0010_8000, DESC0: 0, DESC1: 0, DESC2: 0, DESC3: 0, QUEUE: 0,
         CPL0: 0, CPL1: 0, CPL2: 0, CPL3: 0, CPL4: 0, CPL5: 0, ABORT_RESULT: 0,
         COEF_BANK: 0, COEF_STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0, ERROR: 0}

# IRQ_STATUS and IRQ_ENABLE bits
IRQ_CPL, IRQ_ERROR, IRQ_DROP, IRQ_TIMEOUT, IRQ_MISSED, IRQ_INPUT = (1 << i for i in range(6))

# ERROR bits
ERR_FIELD, ERR_FULL, ERR_CREDIT, ERR_COEF_BOUND, ERR_COEF_COMMIT, ERR_POP_EMPTY, \
    ERR_ACCESS, ERR_SKEW, ERR_SLOT = (1 << i for i in range(9))

# completion status codes, in priority order after OK
OK, MISSED, LATE, COEF_MISSING, ABORTED, TIMEOUT_STATUS, DROP = range(7)
STATUS_NAMES = ("OK", "MISSED", "LATE", "COEF_MISSING", "ABORTED", "TIMEOUT", "DROP")

# completion flags
FLAG_MISSED, FLAG_LATE, FLAG_COEF, FLAG_ABORTED, FLAG_TIMEOUT, FLAG_DROP, FLAG_COMBINED, \
    FLAG_SOFT_MISMATCH = (1 << i for i in range(8))

# ABORT_RESULT codes
ABORT_UNKNOWN, ABORT_QUEUED, ABORT_CHAIN, ABORT_DONE = range(4)

QAM_CODE = {4: 0, 16: 1, 64: 2, 256: 3}
QM = {4: 2, 16: 4, 64: 6, 256: 8}
Z_CODE = {48: 0, 96: 1, 192: 2, 384: 3}
CP_CODE = {16: 0, 8: 1, 4: 2}
KB_LEGAL = (6, 8, 9, 10)

# soft field of DESC3; 3 is reserved and refused
SOFT_OFF, SOFT_STORE, SOFT_COMBINE = range(3)
SOFT_CODE = {"off": SOFT_OFF, "store": SOFT_STORE, "combine": SOFT_COMBINE}
SOFT_NAMES = ("off", "store", "combine", "3")
SOFT_ENTRIES = 8


@dataclass
class Descriptor:
    """One descriptor in natural units: nfft in points, cp as the divisor of nfft, qam as the order."""

    slot: int = 0
    win: int = 256
    ant: int = 0b11
    nfft: int = 1024
    cp: int = 8
    nsym: int = 6
    qam: int = 4
    z: int = 96
    kb: int = 10
    ncw: int = 1
    e: int = 9240
    iters: int = 10
    coef: int = 2
    soft: int = 0
    sbuf: int = 0

    @property
    def qm(self):
        return QM[self.qam]

    @property
    def cp_len(self):
        return self.nfft // self.cp

    @property
    def used(self):
        return 840 if self.nfft == 1024 else 420

    @property
    def data_carriers(self):
        return 770 if self.nfft == 1024 else 385

    def groups(self, lanes=384):
        """Codeword groups of the burst at the build's lanes."""
        per = max(1, lanes // self.z)
        return -(-self.ncw // per)

    def as_dict(self):
        return {f.name: getattr(self, f.name) for f in fields(self)}


def parse_descriptor(text):
    """Descriptor from the firmware notation, e.g. 'slot=1190 win=256 ant=0b11 cp=1/8 qam=4'."""
    values = {}
    for word in text.split():
        key, value = word.split("=", 1)
        if key == "cp":
            value = value.split("/")[1]
        if key == "soft" and value in SOFT_CODE:
            values[key] = SOFT_CODE[value]
            continue
        values[key] = int(value, 0)
    return Descriptor(**values)


def desc_words(d):
    """DESC0 to DESC3."""
    desc0 = (d.slot & 0xFFFF) | ((d.win & 0xFFFF) << 16)
    desc1 = ((d.nsym & 0xFF) | ((d.ant & 0xF) << 8) | ((1 if d.nfft == 1024 else 0) << 12)
             | (CP_CODE[d.cp] << 13) | (QAM_CODE[d.qam] << 16) | (Z_CODE[d.z] << 18)
             | ((d.kb & 0xF) << 20) | ((d.coef & 0xF) << 24))
    desc2 = (d.e & 0x7FFF) | ((d.iters & 0x1F) << 16)
    desc3 = (d.ncw & 0xFFF) | ((d.soft & 0x3) << 12) | ((d.sbuf & 0xF) << 16)
    return [desc0, desc1, desc2, desc3]


def soft_legal(d, lanes=384, soft_entries=SOFT_ENTRIES):
    """The soft and sbuf fields of d pass their checks on a build with soft_entries entries."""
    if d.soft == SOFT_OFF:
        return True
    return d.soft in (SOFT_STORE, SOFT_COMBINE) and soft_entries > 0 and \
        0 <= d.sbuf and d.sbuf + d.groups(lanes) <= soft_entries


def desc_legal(d, nant=2, lanes=384, soft_entries=SOFT_ENTRIES):
    """True when a post of d passes every field check."""
    qm = QM.get(d.qam)
    return (soft_legal(d, lanes, soft_entries) and 1 <= d.win <= 65535 and 4 <= d.nsym <= 255 and d.ant != 0 and d.ant < (1 << nant)
            and d.nfft in (512, 1024) and d.cp in CP_CODE and qm is not None
            and d.z in Z_CODE and d.z <= lanes and d.kb in KB_LEGAL and 0 <= d.coef <= 15
            and (d.kb + 2) * d.z <= d.e <= 18432 and d.e % qm == 0 and 1 <= d.iters <= 16
            and 1 <= d.ncw <= 4095 and d.ncw * (d.e // qm) <= d.nsym * d.data_carriers)


def build_word(nant=2, llr_w=6, lanes=384, desc_depth=16, soft_entries=SOFT_ENTRIES):
    return nant | (llr_w << 4) | ((lanes // 48) << 8) | (desc_depth << 16) | (soft_entries << 24)


def cpl_words(seq, status, flags=0, slot=0, iters_max=0, crc_pass=0, cw_done=0, snr_db=0.0,
              cfo=0, t_done=0, noise=0, sat_count=0):
    """CPL0 to CPL5 of a record; snr_db in dB, cfo in 2^-24 cycles per sample."""
    snr = int(round(snr_db * 16)) & 0xFFFF
    return [(seq & 0xFF) | ((status & 0xF) << 8) | ((flags & 0xFF) << 12) | (1 << 31),
            (slot & 0xFFFF) | ((iters_max & 0x1F) << 16),
            (crc_pass & 0xFFF) | ((cw_done & 0xFFF) << 12),
            snr | ((int(cfo) & 0xFFFF) << 16),
            t_done & 0xFFFFFFFF,
            (noise & 0xFFFF) | ((min(sat_count, 65535) & 0xFFFF) << 16)]


def _signed16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def decode_cpl(words):
    c0, c1, c2, c3, c4, c5 = words
    return {"seq": c0 & 0xFF, "status": (c0 >> 8) & 0xF, "flags": (c0 >> 12) & 0xFF,
            "valid": c0 >> 31, "slot": c1 & 0xFFFF, "iters_max": (c1 >> 16) & 0x1F,
            "crc_pass": c2 & 0xFFF, "cw_done": (c2 >> 12) & 0xFFF,
            "snr_db": _signed16(c3) / 16.0, "cfo": _signed16(c3 >> 16), "t_done": c4,
            "noise": c5 & 0xFFFF, "sat_count": c5 >> 16}


def tuser(seq, slot, cw, last_cw, crc_ok, converged, aborted=0):
    return ((seq & 0xFF) | ((slot & 0xFFFF) << 8) | ((cw & 0xFFF) << 24) | (int(last_cw) << 36)
            | (int(crc_ok) << 37) | (int(converged) << 38) | (int(aborted) << 39))


def decode_tuser(value):
    return {"seq": value & 0xFF, "slot": (value >> 8) & 0xFFFF, "cw": (value >> 24) & 0xFFF,
            "last_cw": (value >> 36) & 1, "crc_ok": (value >> 37) & 1,
            "converged": (value >> 38) & 1, "aborted": (value >> 39) & 1}


def coef_commit_word(set_number, lookahead):
    return (set_number & 0xF) | ((lookahead & 0x3) << 8)


def cfo_field(cfo_cycles_per_sample):
    return int(round(cfo_cycles_per_sample * 2 ** 24))
