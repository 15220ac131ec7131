"""Transaction-level reference model of the Anemone-CFAR angle block."""

import math
from dataclasses import dataclass, field

import numpy as np

# Sizes and encodings, as in rtl/anm_angle_defs.vh
MAX_RECORDS = 4096
MAX_LOOKS = 4
CHANNELS = 192
COEFS = 768
MAX_NA_LOG2 = 7
MIN_NA_LOG2 = 4
MAX_NE_LOG2 = 3
MAX_SLOTS = 16
MAX_DSIZE = 256
BINS = 1024
SNAP_BEATS = 24
SNAP_BYTES = 768
BEAT_BYTES = 32
RECORD_BYTES = 32
PAGE_BYTES = 4096
ADDR_MASK = (1 << 40) - 1
WORD_MAX = (1 << 32) - 1

SAMPLE_BITS = 16
X1_BITS = 17
GRID_BITS = 24
FFT_BITS = 25
U_BITS = 25
POWER_BITS = 49
OFFSET_FRACTION = 12

CODE_DONE, CODE_CONFIG, CODE_BUS, CODE_TIMEOUT, CODE_ABORTED = 1, 2, 3, 4, 5

# Job-end bound terms of the specification: the config check reads one
# channel entry a cycle, and a look and a record have fixed allowances
T_CHK = 192


def t_look(na, ne):
    return 2 * na * ne + 400


def t_rec(na, ne):
    return 2 * na * ne + 200


def t_done(count, looks, na, ne, read, write):
    """Cycle by which a job that nothing stops ends DONE."""
    per_record = (looks + 5) * read + looks * t_look(na, ne) + t_rec(na, ne) + write + 32
    return T_CHK + 3 + count * per_record

CFG_COUNT = 0
CFG_LOOKS = 1
CFG_MASK = 2
CFG_GRID = 3
CFG_COMP = 4
CFG_ALIGN = 5
CFG_POS = 6

ARID_RECORD = 0
ARID_SNAP = 1

ST_UNRESOLVED, ST_RESOLVED, ST_AMBIGUOUS = 0, 1, 2

# APB register offsets
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_EN = 0x00C
REG_IRQ_STATUS = 0x010
REG_WATCHDOG = 0x014
REG_ERR_INFO = 0x018
REG_ERR_ADDR_LO = 0x01C
REG_ERR_ADDR_HI = 0x020
REG_OUTSTANDING = 0x024
REG_RESULT_TAG = 0x028
REG_RESULT_STATUS = 0x02C
REG_RESULT_RECORDS = 0x030
REG_TABLE_ADDR = 0x038
REG_TABLE_DATA = 0x03C
REG_CFG_ERR = 0x040
REG_JOB_CTRL = 0x100
REG_JOB_GRID = 0x104
REG_JOB_COMP = 0x108
REG_JOB_SCALE = 0x10C
REG_JOB_THRESH = 0x110
REG_JOB_TAG = 0x114
REG_JOB_RHO1 = 0x118
REG_REC_BASE_LO = 0x128
REG_REC_BASE_HI = 0x12C
REG_SNAP_BASE_LO = 0x130
REG_SNAP_BASE_HI = 0x134
REG_ANG_BASE_LO = 0x138
REG_ANG_BASE_HI = 0x13C
ID_VALUE = 0x414E4701

TABLE_KIND_COEF = 1 << 12
TABLE_BANK_LSB = 13


class RangeError(ArithmeticError):
    """A value left the range the specification gives it."""


def _check(value, bits, what):
    """Raise unless every element fits `bits` signed bits."""
    limit = 1 << (bits - 1)
    if isinstance(value, np.ndarray):
        if value.size == 0:
            return
        low, high = int(value.min()), int(value.max())
    else:
        low = high = int(value)
    if low < -limit or high >= limit:
        raise RangeError("%s outside %d signed bits (%d to %d)" % (what, bits, low, high))


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Constant tables

QUARTER = [int(math.floor(32768 * math.sin(math.pi * i / 512) + 0.5)) for i in range(257)]
TWIDDLE_C = [int(math.floor(65536 * math.cos(2 * math.pi * k / 128) + 0.5)) for k in range(64)]
TWIDDLE_S = [int(math.floor(65536 * math.sin(2 * math.pi * k / 128) + 0.5)) for k in range(64)]
LOG2_T = [int(math.floor((1 << 18) * math.log2(1 + i / 64) + 0.5)) for i in range(65)]
DB_SCALE = 3156528


def phasor(k):
    """(C, N) of index k on the 1,024-point circle."""
    k %= BINS
    quadrant, r = k >> 8, k & 0xFF
    if quadrant == 0:
        return QUARTER[256 - r], QUARTER[r]
    if quadrant == 1:
        return -QUARTER[r], QUARTER[256 - r]
    if quadrant == 2:
        return -QUARTER[256 - r], -QUARTER[r]
    return QUARTER[r], -QUARTER[256 - r]


_PHASOR_C = np.array([phasor(k)[0] for k in range(BINS)], dtype=np.int64)
_PHASOR_N = np.array([phasor(k)[1] for k in range(BINS)], dtype=np.int64)
_TW_C = np.array(TWIDDLE_C, dtype=np.int64)
_TW_S = np.array(TWIDDLE_S, dtype=np.int64)


# Job and table banks

@dataclass
class AngleJob:
    """The staging fields of one job, raw as software writes them."""
    count: int = 1
    looks: int = 1
    mask: int = 0xF
    stagger: int = 0
    bank: int = 0
    comp: int = 0
    na_log2: int = 7
    ne_log2: int = 3
    slots: int = 12
    dsize: int = 256
    scale: int = 0
    thr: int = 0
    tag: int = 0
    rho1: int = 0
    rho2: int = 0
    rho3: int = 0
    rbase: int = 0
    sbase: int = 0
    abase: int = 0

    @property
    def na(self):
        return 1 << self.na_log2

    @property
    def ne(self):
        return 1 << self.ne_log2

    def rho(self, look):
        """rho[l] in 2^-16, with rho[0] = 65,536."""
        if look == 0:
            return 1 << 16
        return (self.rho1, self.rho2, self.rho3)[look - 1] & 0x3FFFF

    def regs(self):
        """Staging register writes (offset, value), all of them."""
        return [
            (REG_JOB_CTRL, (self.count & 0x1FFF) | (self.looks & 7) << 16
             | (self.mask & 0xF) << 20 | (self.stagger & 1) << 24
             | (self.bank & 1) << 25 | (self.comp & 1) << 26),
            (REG_JOB_GRID, (self.na_log2 & 7) | (self.ne_log2 & 7) << 4),
            (REG_JOB_COMP, (self.slots & 0x1F) | (self.dsize & 0x1FF) << 16),
            (REG_JOB_SCALE, self.scale & WORD_MAX),
            (REG_JOB_THRESH, self.thr & 0xFFFF),
            (REG_JOB_TAG, self.tag & 0xFFFF),
            (REG_JOB_RHO1, self.rho1 & 0x3FFFF),
            (REG_JOB_RHO1 + 4, self.rho2 & 0x3FFFF),
            (REG_JOB_RHO1 + 8, self.rho3 & 0x3FFFF),
            (REG_REC_BASE_LO, self.rbase & WORD_MAX),
            (REG_REC_BASE_HI, (self.rbase >> 32) & 0xFF),
            (REG_SNAP_BASE_LO, self.sbase & WORD_MAX),
            (REG_SNAP_BASE_HI, (self.sbase >> 32) & 0xFF),
            (REG_ANG_BASE_LO, self.abase & WORD_MAX),
            (REG_ANG_BASE_HI, (self.abase >> 32) & 0xFF),
        ]

    @classmethod
    def from_regs(cls, regs):
        """The job that the staging registers hold, from (offset, value) pairs
        or a dict. Missing registers read as their reset value 0."""
        values = dict(regs)
        get = lambda offset: values.get(offset, 0) & WORD_MAX  # noqa: E731
        ctrl = get(REG_JOB_CTRL)
        grid = get(REG_JOB_GRID)
        comp = get(REG_JOB_COMP)
        return cls(
            count=ctrl & 0x1FFF, looks=(ctrl >> 16) & 7, mask=(ctrl >> 20) & 0xF,
            stagger=(ctrl >> 24) & 1, bank=(ctrl >> 25) & 1, comp=(ctrl >> 26) & 1,
            na_log2=grid & 7, ne_log2=(grid >> 4) & 7,
            slots=comp & 0x1F, dsize=(comp >> 16) & 0x1FF,
            scale=get(REG_JOB_SCALE), thr=get(REG_JOB_THRESH) & 0xFFFF,
            tag=get(REG_JOB_TAG) & 0xFFFF,
            rho1=get(REG_JOB_RHO1) & 0x3FFFF, rho2=get(REG_JOB_RHO1 + 4) & 0x3FFFF,
            rho3=get(REG_JOB_RHO1 + 8) & 0x3FFFF,
            rbase=get(REG_REC_BASE_LO) | (get(REG_REC_BASE_HI) & 0xFF) << 32,
            sbase=get(REG_SNAP_BASE_LO) | (get(REG_SNAP_BASE_HI) & 0xFF) << 32,
            abase=get(REG_ANG_BASE_LO) | (get(REG_ANG_BASE_HI) & 0xFF) << 32)


def scale_for(slots, dsize):
    """S = round(2^32/(SLOTS*D)), as software sets it."""
    return ((1 << 33) // (slots * dsize) + 1) >> 1


def chan_word(apos, epos, slot, en=1):
    return (apos & 0x7F) | (epos & 7) << 8 | (slot & 0xF) << 16 | (en & 1) << 31


def coef_word(cr, ci):
    return (cr & 0xFFFF) | (ci & 0xFFFF) << 16


@dataclass
class TableBank:
    """One bank: 192 channel entries and 768 coefficients, raw TABLE_DATA words."""
    chan: list = field(default_factory=lambda: [0] * CHANNELS)
    coef: list = field(default_factory=lambda: [coef_word(32767, 0)] * COEFS)

    def fields(self):
        """Arrays apos, epos, slot, en of the 192 channels."""
        words = np.array(self.chan, dtype=np.int64) & WORD_MAX
        return words & 0x7F, (words >> 8) & 7, (words >> 16) & 0xF, (words >> 31) & 1

    def coefficients(self):
        """Arrays CR, CI of shape (4, 192)."""
        words = np.array(self.coef, dtype=np.int64).reshape(MAX_LOOKS, CHANNELS) & WORD_MAX
        cr = words & 0xFFFF
        ci = (words >> 16) & 0xFFFF
        return cr - ((cr >> 15) << 16), ci - ((ci >> 15) << 16)

    def table_writes(self, bank):
        """APB writes (offset, value) that load this bank as `bank`."""
        writes = [(REG_TABLE_ADDR, bank << TABLE_BANK_LSB)]
        writes += [(REG_TABLE_DATA, word & WORD_MAX) for word in self.chan]
        writes.append((REG_TABLE_ADDR, bank << TABLE_BANK_LSB | TABLE_KIND_COEF))
        writes += [(REG_TABLE_DATA, word & WORD_MAX) for word in self.coef]
        return writes


# Config check

def config_errors(job, bank):
    """CFG_ERR bits of a job on the raw fields and its bank's channel entries."""
    errors = 0
    if job.count == 0 or job.count > MAX_RECORDS:
        errors |= 1 << CFG_COUNT
    if job.looks == 0 or job.looks > MAX_LOOKS:
        errors |= 1 << CFG_LOOKS
    if (job.mask & 0xF) >> job.looks:
        errors |= 1 << CFG_MASK
    if job.na_log2 < MIN_NA_LOG2 or job.na_log2 > MAX_NA_LOG2 or job.ne_log2 > MAX_NE_LOG2:
        errors |= 1 << CFG_GRID
    if job.comp and (job.slots == 0 or job.slots > MAX_SLOTS
                     or job.dsize == 0 or job.dsize > MAX_DSIZE):
        errors |= 1 << CFG_COMP
    if job.rbase % BEAT_BYTES or job.sbase % BEAT_BYTES or job.abase % BEAT_BYTES:
        errors |= 1 << CFG_ALIGN
    apos, epos, slot, en = bank.fields()
    bad = (apos >= (1 << job.na_log2)) | (epos >= (1 << job.ne_log2))
    if job.comp:
        bad |= slot >= job.slots
    if np.any(bad & (en == 1)):
        errors |= 1 << CFG_POS
    return errors


# Record fields and looks used

def record_fields(cword0, cword1, cword2):
    """The fields of a CFAR record that the angle block reads."""
    return dict(doppler=(cword0 >> 16) & 0x1FF, matched=(cword0 >> 25) & 7,
                blank=(cword0 >> 28) & 0xF, state=(cword1 >> 26) & 3,
                fold=_signed(cword1 >> 28, 4), doff=_signed(cword2 >> 16, 16))


def looks_used(job, cword0, cword1):
    """U, bit l for look l."""
    blank = (cword0 >> 28) & 0xF
    used = job.mask & ~blank & ((1 << job.looks) - 1) & 0xF
    if job.stagger:
        matched = (cword0 >> 25) & 7
        state = (cword1 >> 26) & 3
        keep = 1
        if state in (ST_RESOLVED, ST_AMBIGUOUS):
            keep |= matched << 1
        used &= keep
    return used


# Doppler compensation

def phase_step(job, look, d, doff, fold):
    """psi[l] in 2^-32 turn. fold is the signed FOLD field, used only with STAGGER."""
    m = fold if job.stagger else 0
    u = 4096 * d + doff + 4096 * m * job.dsize
    _check(u, U_BITS, "u")
    return ((u * job.rho(look) * job.scale) >> 28) % (1 << 32)


def phase_index(slot, psi):
    phi = (slot * psi) % (1 << 32)
    return ((phi + (1 << 21)) >> 22) % BINS


def compensate(i, q, slot, psi):
    """x' of the sample I + jQ of a channel in `slot`."""
    c, n = phasor(phase_index(slot, psi))
    re = (i * c + q * n + (1 << 14)) >> 15
    im = (q * c - i * n + (1 << 14)) >> 15
    _check(re, X1_BITS, "compensated sample")
    _check(im, X1_BITS, "compensated sample")
    return re, im


def _sat16(value):
    if isinstance(value, np.ndarray):
        return np.clip(value, -32768, 32767)
    return max(-32768, min(32767, value))


def calibrate(x, coef):
    """y = sat(x' times the coefficient). coef is a raw word or (CR, CI)."""
    a, b = x
    if isinstance(coef, tuple):
        cr, ci = coef
    else:
        cr, ci = _signed(coef, 16), _signed(coef >> 16, 16)
    return (_sat16((a * cr - b * ci + (1 << 14)) >> 15),
            _sat16((a * ci + b * cr + (1 << 14)) >> 15))


def _compensate_arrays(i, q, slot, psi):
    """Batch form: i, q (B, C), slot (C,), psi (B,) of Python ints."""
    psi = np.array([int(p) for p in psi], dtype=np.int64)[:, None]
    phi = (slot[None, :] * psi) & WORD_MAX
    k = ((phi + (1 << 21)) >> 22) & (BINS - 1)
    c, n = _PHASOR_C[k], _PHASOR_N[k]
    re = (i * c + q * n + (1 << 14)) >> 15
    im = (q * c - i * n + (1 << 14)) >> 15
    _check(re, X1_BITS, "compensated sample")
    _check(im, X1_BITS, "compensated sample")
    return re, im


class _Layout:
    """The enabled channels of a bank on one grid, with their coefficients."""

    def __init__(self, bank, na, ne):
        apos, epos, slot, en = bank.fields()
        self.na, self.ne = na, ne
        self.used = np.nonzero(en == 1)[0]
        self.position = (epos * na + apos)[self.used]
        self.slot = slot[self.used]
        cr, ci = bank.coefficients()
        self.cr = cr[:, self.used]
        self.ci = ci[:, self.used]


def _grids(layout, samples, looks, psi):
    """Grids (re, im) of shape (B, Ne, Na) for B snapshots.
    samples (B, 192, 2), looks (B,), psi (B,) or None without compensation."""
    count = samples.shape[0]
    i = samples[:, layout.used, 0].astype(np.int64)
    q = samples[:, layout.used, 1].astype(np.int64)
    if psi is not None:
        i, q = _compensate_arrays(i, q, layout.slot, psi)
    cr, ci = layout.cr[looks], layout.ci[looks]
    y_re = np.clip((i * cr - q * ci + (1 << 14)) >> 15, -32768, 32767)
    y_im = np.clip((i * ci + q * cr + (1 << 14)) >> 15, -32768, 32767)

    # Every partial sum is an integer below 2^53, so the float sums are exact
    cells = layout.na * layout.ne
    index = (np.arange(count)[:, None] * cells + layout.position[None, :]).ravel()
    shape = (count, layout.ne, layout.na)
    re = np.bincount(index, weights=y_re.ravel(), minlength=count * cells)
    im = np.bincount(index, weights=y_im.ravel(), minlength=count * cells)
    re = re.astype(np.int64).reshape(shape)
    im = im.astype(np.int64).reshape(shape)
    _check(re, GRID_BITS, "grid")
    _check(im, GRID_BITS, "grid")
    return re, im


def build_grid(job, bank, look, samples, psi=None):
    """Grid g[e][a] of one look as (re, im) int64 arrays (Ne, Na).
    samples holds the 192 raw (I, Q) pairs of the snapshot. With COMP = 1 the
    caller passes psi of the look (phase_step)."""
    if job.comp and psi is None:
        raise ValueError("compensation needs psi")
    layout = _Layout(bank, job.na, job.ne)
    samples = np.asarray(samples, dtype=np.int64).reshape(1, CHANNELS, 2)
    re, im = _grids(layout, samples, np.array([look]),
                    [psi] if job.comp else None)
    return re[0], im[0]


# Two-dimensional FFT

def twiddle_mul(a, b, k):
    """t(a + jb, k)."""
    wc, ws = TWIDDLE_C[k], TWIDDLE_S[k]
    return (a * wc + b * ws + (1 << 15)) >> 16, (b * wc - a * ws + (1 << 15)) >> 16


def _bit_reverse(n_log2):
    size = 1 << n_log2
    return np.array([int(format(k, "0%db" % n_log2)[::-1], 2) if n_log2 else 0
                     for k in range(size)], dtype=np.int64)


def _fft_last_axis(re, im):
    """DIF FFT along the last axis of int64 arrays, every value range-checked."""
    size = re.shape[-1]
    n_log2 = size.bit_length() - 1
    lead = re.shape[:-1]
    re = re.copy()
    im = im.copy()
    for stage in range(n_log2):
        h = size >> (stage + 1)
        re = re.reshape(lead + (size // (2 * h), 2, h))
        im = im.reshape(lead + (size // (2 * h), 2, h))
        a_re, b_re = re[..., 0, :], re[..., 1, :]
        a_im, b_im = im[..., 0, :], im[..., 1, :]
        sum_re, sum_im = a_re + b_re, a_im + b_im
        diff_re, diff_im = a_re - b_re, a_im - b_im
        for part in (sum_re, sum_im, diff_re, diff_im):
            _check(part, FFT_BITS, "FFT value")
        k = np.arange(h) * (64 // h)
        wc, ws = _TW_C[k], _TW_S[k]
        turn_re = (diff_re * wc + diff_im * ws + (1 << 15)) >> 16
        turn_im = (diff_im * wc - diff_re * ws + (1 << 15)) >> 16
        _check(turn_re, FFT_BITS, "FFT value")
        _check(turn_im, FFT_BITS, "FFT value")
        re = np.stack((sum_re, turn_re), axis=-2).reshape(lead + (size,))
        im = np.stack((sum_im, turn_im), axis=-2).reshape(lead + (size,))
    order = _bit_reverse(n_log2)
    return re[..., order], im[..., order]


def fft_dif(values, n):
    """Transform of size n of a list of (re, im) pairs, in natural order."""
    if len(values) != n or n & (n - 1) or n > 128:
        raise ValueError("size must be a power of two up to 128")
    re = np.array([int(v[0]) for v in values], dtype=np.int64)
    im = np.array([int(v[1]) for v in values], dtype=np.int64)
    _check(re, FFT_BITS, "FFT input")
    _check(im, FFT_BITS, "FFT input")
    re, im = _fft_last_axis(re, im)
    return [(int(r), int(i)) for r, i in zip(re, im)]


def _transform(re, im):
    """Azimuth then elevation pass on (..., Ne, Na) arrays."""
    re, im = _fft_last_axis(re, im)
    re, im = _fft_last_axis(np.swapaxes(re, -1, -2), np.swapaxes(im, -1, -2))
    return np.ascontiguousarray(np.swapaxes(re, -1, -2)), \
        np.ascontiguousarray(np.swapaxes(im, -1, -2))


def transform_2d(grid, na, ne):
    """F[e][a] as (re, im) int64 arrays from the grid (re, im) of shape (Ne, Na)."""
    re = np.asarray(grid[0], dtype=np.int64).reshape(ne, na)
    im = np.asarray(grid[1], dtype=np.int64).reshape(ne, na)
    _check(re, GRID_BITS, "grid")
    _check(im, GRID_BITS, "grid")
    return _transform(re, im)


def power_map(spectra):
    """P[e][a], the exact power summed over a list of spectra (re, im)."""
    total = None
    for re, im in spectra:
        re = np.asarray(re, dtype=np.int64)
        im = np.asarray(im, dtype=np.int64)
        _check(re, FFT_BITS, "spectrum")
        _check(im, FFT_BITS, "spectrum")
        part = re * re + im * im
        total = part if total is None else total + part
    if total.min() < 0 or total.max() >= 1 << POWER_BITS:
        raise RangeError("power outside %d bits" % POWER_BITS)
    return total


# Peaks

def neighbour_steps(na, ne):
    """The distinct steps (da, de) to the neighbours of a bin."""
    steps = set()
    for i in (-1, 0, 1):
        for k in (-1, 0, 1):
            step = (i % na, k % ne)
            if step != (0, 0):
                steps.add(step)
    return sorted(steps)


def _precedes(a2, e2, a, e):
    return a2 < a or (a2 == a and e2 < e)


def is_local_max(power, a, e, na, ne):
    """The rule of the CFAR local-maximum filter on P[e][a], every bin declared."""
    centre = int(power[e][a])
    for da, de in neighbour_steps(na, ne):
        a2, e2 = (a + da) % na, (e + de) % ne
        value = int(power[e2][a2])
        if value > centre or (value == centre and _precedes(a2, e2, a, e)):
            return False
    return True


def _local_max_mask(power, na, ne):
    """Local maxima of (..., Ne, Na) int64 powers."""
    a = np.arange(na)[None, :]
    e = np.arange(ne)[:, None]
    mask = np.ones(power.shape, dtype=bool)
    for da, de in neighbour_steps(na, ne):
        other = np.roll(power, shift=(-de, -da), axis=(-2, -1))
        a2, e2 = (a + da) % na, (e + de) % ne
        before = (a2 < a) | ((a2 == a) & (e2 < e))
        mask &= ~((other > power) | ((other == power) & before))
    return mask


def _first_max(values, na, ne):
    """Index (a, e) of the largest value of (..., Ne, Na), first in order."""
    order = np.swapaxes(values, -1, -2).reshape(values.shape[:-2] + (na * ne,))
    flat = np.argmax(order, axis=-1)
    return flat // ne, flat % ne


def _second_ok(p2, p1, thr):
    return p2 * (1 << 16) >= thr * p1


def find_peaks(power, na, ne, thr):
    """(peak1 (a, e), peak2 (a, e) or None, valid2) of one power map P[e][a]."""
    power = np.asarray(power, dtype=np.int64).reshape(ne, na)
    a1, e1 = (int(v) for v in _first_max(power, na, ne))
    candidates = _local_max_mask(power, na, ne)
    candidates[e1, a1] = False
    if not candidates.any():
        return (a1, e1), None, False
    a2, e2 = (int(v) for v in _first_max(np.where(candidates, power, -1), na, ne))
    valid = _second_ok(int(power[e2, a2]), int(power[e1, a1]), thr)
    return (a1, e1), (a2, e2), valid


# Offsets and dB

def axis_offset(pm, p0, pp):
    """Parabolic offset in 2^-12 bin from the powers left, centre and right."""
    pm, p0, pp = int(pm), int(p0), int(pp)
    c = 2 * p0 - pm - pp
    if p0 < pm or p0 < pp or c <= 0:
        return 0
    q = (abs(pp - pm) << 13) // (2 * c)
    o = (q + 1) >> 1
    return o if pp >= pm else -o


def peak_offsets(power, a, e, na, ne):
    """(AOFF, EOFF) of the peak at (a, e)."""
    aoff = axis_offset(power[e][(a - 1) % na], power[e][a], power[e][(a + 1) % na])
    eoff = 0
    if ne > 2:
        eoff = axis_offset(power[(e - 1) % ne][a], power[e][a], power[(e + 1) % ne][a])
    return aoff, eoff


def power_db(p):
    """DB, 10*log10(P) in 256ths of a dB through the log2 table."""
    p = int(p)
    if p <= 0:
        return 0
    x = p.bit_length() - 1
    f = ((p << 18) >> x) & ((1 << 18) - 1)
    i, r = f >> 12, f & 0xFFF
    g = (x << 18) + LOG2_T[i] + ((r * (LOG2_T[i + 1] - LOG2_T[i])) >> 12)
    return (g * DB_SCALE + (1 << 29)) >> 30


# Angle record

def angle_record(index, looks, cword0, cword1, peak1=None, peak2=None):
    """The eight words of an angle record. A peak is (az, el, db, aoff, eoff);
    peak1 None with looks = 0 is an empty record, peak2 None leaves VALID2 clear."""
    words = [0] * 8
    empty = looks == 0
    words[0] = (looks & 0xF) | empty << 4 | (index & 0x1FFF) << 16
    if not empty:
        words[0] |= 1 << 5
        az, el, db, aoff, eoff = peak1
        words[1] = (az & 0x7F) | (el & 7) << 8 | (db & 0xFFFF) << 16
        words[2] = (aoff & 0xFFFF) | (eoff & 0xFFFF) << 16
        if peak2 is not None:
            words[0] |= 1 << 6
            az, el, db, aoff, eoff = peak2
            words[3] = (az & 0x7F) | (el & 7) << 8 | (db & 0xFFFF) << 16
            words[4] = (aoff & 0xFFFF) | (eoff & 0xFFFF) << 16
    words[5] = cword0 & WORD_MAX
    words[6] = cword1 & WORD_MAX
    return words


def record_bytes(words):
    return b"".join((w & WORD_MAX).to_bytes(4, "little") for w in words)


def decode_angle_record(data):
    """Fields of a 32-byte angle record, signed where the field is signed."""
    w = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(8)]

    def peak(word_bins, word_offsets):
        return dict(az=word_bins & 0x7F, el=(word_bins >> 8) & 7, db=word_bins >> 16,
                    aoff=_signed(word_offsets, 16), eoff=_signed(word_offsets >> 16, 16))

    return dict(looks=w[0] & 0xF, empty=(w[0] >> 4) & 1, valid1=(w[0] >> 5) & 1,
                valid2=(w[0] >> 6) & 1, index=(w[0] >> 16) & 0x1FFF,
                peak1=peak(w[1], w[2]), peak2=peak(w[3], w[4]),
                cword0=w[5], cword1=w[6], words=w)


# Reads

def snapshot_address(job, j, look):
    return (job.sbase + SNAP_BYTES * (j * job.looks + look)) & ADDR_MASK


def bursts(address, beats):
    """(address, beats) of a read split at 4 KB boundaries."""
    out = []
    while beats:
        room = (PAGE_BYTES - address % PAGE_BYTES) // BEAT_BYTES
        take = min(room, beats)
        out.append((address, take))
        address = (address + take * BEAT_BYTES) & ADDR_MASK
        beats -= take
    return out


# Whole job

@dataclass
class AngleResult:
    code: int
    cfg_err: int = 0
    tag: int = 0
    count: int = 0
    records: list = field(default_factory=list)   # (address, 32 bytes) in j order
    reads: list = field(default_factory=list)     # (arid, address, beats)
    fields: list = field(default_factory=list)    # per record: dict of the work
    detail: dict = field(default_factory=dict)    # j -> grids and power, with keep


def _peak_tuple(power, a, e, na, ne):
    aoff, eoff = peak_offsets(power, a, e, na, ne)
    return a, e, power_db(power[e][a]), aoff, eoff


def _finish_records(job, layout, items, chunk_records, keep, result):
    """Transform the snapshots of a run of records and write their records."""
    na, ne = job.na, job.ne
    nonempty = [rec for rec in chunk_records if rec["used"]]
    power = None
    if nonempty:
        samples = np.stack([item["samples"] for item in items])
        looks = np.array([item["look"] for item in items], dtype=np.int64)
        psi = [item["psi"] for item in items] if job.comp else None
        g_re, g_im = _grids(layout, samples, looks, psi)
        f_re, f_im = _transform(g_re, g_im)
        part = f_re * f_re + f_im * f_im
        starts = np.array([rec["first"] for rec in nonempty])
        power = np.add.reduceat(part, starts, axis=0)
        if power.max() >= 1 << POWER_BITS:
            raise RangeError("power outside %d bits" % POWER_BITS)
        local = _local_max_mask(power, na, ne)
        a1, e1 = _first_max(power, na, ne)
        rows = np.arange(len(nonempty))
        local[rows, e1, a1] = False
        a2, e2 = _first_max(np.where(local, power, -1), na, ne)
        has2 = local.any(axis=(-2, -1))

    for rec in chunk_records:
        j = rec["index"]
        if not rec["used"]:
            words = angle_record(j, 0, rec["cword0"], rec["cword1"])
            info = dict(index=j, looks=0, empty=True)
        else:
            n = rec["slot"]
            p = power[n]
            peak1 = _peak_tuple(p, int(a1[n]), int(e1[n]), na, ne)
            peak2 = None
            found2 = bool(has2[n])
            if found2:
                candidate = _peak_tuple(p, int(a2[n]), int(e2[n]), na, ne)
                if _second_ok(int(p[int(e2[n]), int(a2[n])]),
                              int(p[int(e1[n]), int(a1[n])]), job.thr):
                    peak2 = candidate
            words = angle_record(j, rec["used"], rec["cword0"], rec["cword1"],
                                 peak1, peak2)
            info = dict(index=j, looks=rec["used"], empty=False, peak1=peak1,
                        peak2=peak2, found2=found2, psi=rec["psi"])
            if keep:
                lo, hi = rec["first"], rec["first"] + rec["nlooks"]
                result.detail[j] = dict(grid=(g_re[lo:hi], g_im[lo:hi]),
                                        spectrum=(f_re[lo:hi], f_im[lo:hi]),
                                        power=p.copy(), looks=rec["looks"])
        address = (job.abase + RECORD_BYTES * j) & ADDR_MASK
        result.records.append((address, record_bytes(words)))
        result.fields.append(info)


def run_angle_job(job, banks, mem, keep=False, chunk=256):
    """Run one job on the memory as it stands at job start. banks[b] is bank b.
    With keep, result.detail[j] holds the grids, spectra and power of record j."""
    bank = banks[job.bank & 1]
    result = AngleResult(code=CODE_DONE, tag=job.tag)
    result.cfg_err = config_errors(job, bank)
    if result.cfg_err:
        result.code = CODE_CONFIG
        return result
    layout = _Layout(bank, job.na, job.ne)

    items, chunk_records = [], []
    slot = 0
    for j in range(job.count):
        address = (job.rbase + RECORD_BYTES * j) & ADDR_MASK
        result.reads.append((ARID_RECORD, address, 1))
        beat = mem.read(address, BEAT_BYTES)
        cwords = [int.from_bytes(beat[4 * i:4 * i + 4], "little") for i in range(3)]
        fields = record_fields(*cwords)
        used = looks_used(job, cwords[0], cwords[1])
        rec = dict(index=j, used=used, cword0=cwords[0], cword1=cwords[1],
                   first=len(items), looks=[], psi=[], slot=None)
        for look in range(MAX_LOOKS):
            if not used >> look & 1:
                continue
            data = b""
            for burst_address, beats in bursts(snapshot_address(job, j, look), SNAP_BEATS):
                result.reads.append((ARID_SNAP, burst_address, beats))
                data += mem.read(burst_address, beats * BEAT_BYTES)
            psi = None
            if job.comp:
                psi = phase_step(job, look, fields["doppler"], fields["doff"], fields["fold"])
            samples = np.frombuffer(data, dtype="<i2").reshape(CHANNELS, 2)
            items.append(dict(samples=samples, look=look, psi=psi))
            rec["looks"].append(look)
            rec["psi"].append(psi)
        rec["nlooks"] = len(rec["looks"])
        if used:
            rec["slot"] = slot
            slot += 1
        chunk_records.append(rec)
        if len(chunk_records) == chunk or j == job.count - 1:
            _finish_records(job, layout, items, chunk_records, keep, result)
            items, chunk_records, slot = [], [], 0
    result.count = job.count
    return result


# Double-precision path

def float_spectrum(grids):
    """Complex spectra of grids (re, im) of shape (..., Ne, Na): azimuth and
    elevation transforms in double precision."""
    values = np.asarray(grids[0], dtype=np.float64) + 1j * np.asarray(grids[1], dtype=np.float64)
    return np.fft.fft2(values, axes=(-2, -1))


def float_power(spectra):
    """Power summed over the looks of (L, Ne, Na) complex spectra."""
    spectra = np.asarray(spectra)
    return (spectra.real ** 2 + spectra.imag ** 2).reshape((-1,) + spectra.shape[-2:]).sum(axis=0)


def float_offset(pm, p0, pp):
    c = 2 * p0 - pm - pp
    if p0 < pm or p0 < pp or c <= 0:
        return 0.0
    return 4096.0 * (pp - pm) / (2 * c)


def float_peaks(power, na, ne, at=None):
    """Peak of a double power map P[e][a]: its bin, the largest and the second
    largest bin power, and offsets and dB at `at` (default the peak)."""
    power = np.asarray(power, dtype=np.float64).reshape(ne, na)
    a1, e1 = (int(v) for v in _first_max(power, na, ne))
    ordered = np.sort(power.ravel())
    a, e = at if at is not None else (a1, e1)
    aoff = float_offset(power[e, (a - 1) % na], power[e, a], power[e, (a + 1) % na])
    eoff = 0.0
    if ne > 2:
        eoff = float_offset(power[(e - 1) % ne, a], power[e, a], power[(e + 1) % ne, a])
    p = power[e, a]
    db = 2560.0 * math.log10(p) if p > 0 else 0.0
    return dict(peak=(a1, e1), top=float(ordered[-1]),
                second=float(ordered[-2]) if ordered.size > 1 else 0.0,
                aoff=aoff, eoff=eoff, db=db)
