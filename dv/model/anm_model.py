"""Transaction-level reference model of the Anemone-CFAR block."""

import math
from dataclasses import dataclass, field

import numpy as np

# Sizes and encodings, as in rtl/anm_defs.vh
MAX_LOOKS = 4
MAX_RANGE = 512
MAX_DOPPLER = 256
CHANNELS = 192
CELL_BEATS = 24
CELL_BYTES = 768
BEAT_BYTES = 32
MAP_PITCH = 2048
RECORD_BYTES = 32
MAX_TR = 32
MAX_GR = 4
MAX_TD = 8
MAX_GD = 3
MAX_CAP = 4096
TROW_ENTRIES = 128
POOL_ENTRIES = 512
TABLE_ENTRIES = 4096
TENTRY_MAX = (1 << 24) - 1
ADDR_MASK = (1 << 40) - 1
WORD_MAX = (1 << 32) - 1
FILL_BYTE = 0xA5
CMAP_PITCH = 4096
CMAP_WORD_BYTES = 8
CMAP_CHUNK_WORDS = 64
CMAP_MAX_SHIFT = 8
LEVEL_BITS = 64
LEVEL_MAX = (1 << LEVEL_BITS) - 1
LEVEL_FRACTION = 32
TEST_FRACTION = 16
TC_MAX = (1 << 24) - 1
TI_MAX = (1 << 24) - 1
MASK_BYTES = 64
MASK_ALIGN = 64
RHO_BITS = 18
RHO_FRACTION = 16
TAU_MAX = 0xFF
MAX_FOLDS = 7
TABLE_SLOTS = 8
POSITION_FRACTION = 16
TAU_ACCEPT_SHIFT = 11
TAU_ALIAS_SHIFT = 12

EST_CA, EST_GO, EST_SO, EST_WCA, EST_CC, EST_OS, EST_CMLD, EST_OS2D, EST_CMLD2D = range(9)
EST_NAMES = {"CA": EST_CA, "GO": EST_GO, "SO": EST_SO, "WCA": EST_WCA,
             "CC": EST_CC, "OS": EST_OS, "CMLD": EST_CMLD, "OS2D": EST_OS2D,
             "CMLD2D": EST_CMLD2D}
EST_MASK = 0xF

CMODE_OFF, CMODE_INIT, CMODE_LEARN, CMODE_DETECT, CMODE_ALONE = range(5)
CMODE_NAMES = {"OFF": CMODE_OFF, "INIT": CMODE_INIT, "LEARN": CMODE_LEARN,
               "DETECT": CMODE_DETECT, "ALONE": CMODE_ALONE}
CMODES_READING = (CMODE_LEARN, CMODE_DETECT, CMODE_ALONE)
CMODES_WRITING = (CMODE_INIT, CMODE_LEARN, CMODE_DETECT, CMODE_ALONE)
CMODES_TESTING = (CMODE_DETECT, CMODE_ALONE)

IMODE_OFF, IMODE_ABSOLUTE, IMODE_CROSS = range(3)
IMODE_NAMES = {"OFF": IMODE_OFF, "ABSOLUTE": IMODE_ABSOLUTE, "CROSS": IMODE_CROSS}

RES_NONE, RES_DONE, RES_CONFIG, RES_BUS, RES_TIMEOUT, RES_ABORTED = range(6)

CFGERR_LOOKS = 0
CFGERR_RANGE = 1
CFGERR_DOPPLER = 2
CFGERR_WINDOW = 3
CFGERR_RSPAN = 4
CFGERR_DSPAN = 5
CFGERR_EST = 6
CFGERR_FUSE = 7
CFGERR_OSK = 8
CFGERR_CAP = 9
CFGERR_ALIGN = 10
CFGERR_STRIDE = 11
CFGERR_CMODE = 12
CFGERR_CSHIFT = 13
CFGERR_CALIGN = 14
CFGERR_IMODE = 15
CFGERR_ICROSS = 16
CFGERR_IEST = 17
CFGERR_IALIGN = 18
CFGERR_SLOOKS = 19
CFGERR_SPOOL = 20
CFGERR_SALIAS = 21

ST_UNRESOLVED, ST_RESOLVED, ST_AMBIGUOUS = range(3)
ST_NAMES = {ST_UNRESOLVED: "UNRESOLVED", ST_RESOLVED: "RESOLVED",
            ST_AMBIGUOUS: "AMBIGUOUS"}

# ERR_INFO SOURCE codes, bits [6:4]
ERR_SOURCE_LSB = 4
ERR_SRC_CUBE = 0
ERR_SRC_SNAP = 1
ERR_SRC_MAP = 2
ERR_SRC_GATHER = 3
ERR_SRC_CMAP_READ = 4
ERR_SRC_CMAP_WRITE = 5
ERR_SRC_MASK_WRITE = 6

ARID_CUBE = 0
ARID_SNAP = 1
ARID_CMAP = 2

# APB register offsets
REG_ID = 0x0000
REG_CTRL = 0x0004
REG_STATUS = 0x0008
REG_IRQ_EN = 0x000C
REG_IRQ_STATUS = 0x0010
REG_WATCHDOG = 0x0014
REG_ERR_INFO = 0x0018
REG_ERR_ADDR_LO = 0x001C
REG_ERR_ADDR_HI = 0x0020
REG_OUTSTANDING = 0x0024
REG_RESULT_TAG = 0x0028
REG_RESULT_STATUS = 0x002C
REG_RESULT_RECORDS = 0x0030
REG_RESULT_SAT = 0x0034
REG_TABLE_ADDR = 0x0038
REG_TABLE_DATA = 0x003C
REG_CFG_ERR = 0x0040
REG_JOB_CTRL = 0x0100
REG_JOB_SIZE = 0x0104
REG_JOB_WINDOW = 0x0108
REG_JOB_INTEG = 0x010C
REG_JOB_CENSOR = 0x0110
REG_JOB_OSRANK = 0x0114
REG_JOB_WEIGHTS = 0x0118
REG_JOB_CAP = 0x011C
REG_JOB_TROWS = 0x0120
REG_JOB_TAG = 0x0124
REG_REC_BASE_LO = 0x0128
REG_REC_BASE_HI = 0x012C
REG_SNAP_BASE_LO = 0x0130
REG_SNAP_BASE_HI = 0x0134
REG_JOB_CMAP = 0x0138
REG_JOB_CMAP_TC = 0x013C
REG_CHMASK0 = 0x0140
REG_JOB_INTF = 0x0158
REG_JOB_INTF_TI = 0x015C
REG_JOB_INTF_PC = 0x0160
REG_MASK_BASE_LO = 0x0164
REG_MASK_BASE_HI = 0x0168
REG_JOB_STAGGER = 0x016C
REG_JOB_RHO1 = 0x0170
REG_JOB_RHO2 = 0x0174
REG_JOB_RHO3 = 0x0178
REG_LOOK0 = 0x0180
REG_LOOK_STRIDE = 0x0020
LOOK_NFLOOR = 0x0018
REG_CMAP0 = 0x0200
REG_CMAP_STRIDE = 0x0010
REG_CMAP_CIN_LO = 0x0000
REG_CMAP_CIN_HI = 0x0004
REG_CMAP_COUT_LO = 0x0008
REG_CMAP_COUT_HI = 0x000C
ID_VALUE = 0x414E4D05

CTRL_PUSH = 1 << 0
CTRL_ABORT = 1 << 1
CTRL_RESUME = 1 << 2
CTRL_POP = 1 << 3

STATUS_BUSY = 1 << 0
STATUS_HALTED = 1 << 1
STATUS_UNWINDING = 1 << 3
IRQ_JOB_END = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_TIMEOUT = 1 << 2
RESULT_VALID = 1 << 31
RESULT_OVF = 1 << 8
RESULT_BLANK = 1 << 9
RESULT_TOVF = 1 << 10
RESULT_NBLANK_LSB = 16

# Sentinel above every map word, for padding the OS window
_VOID = 1 << 40


@dataclass
class Job:
    """Every field a job carries, as software stages it."""
    looks: int = 1
    est: int = EST_CA
    fuse_k: int = 1
    pooled: int = 0
    filter: int = 1
    range: int = 32
    doppler: int = 4
    tr: int = 8
    gr: int = 1
    td: int = 1
    gd: int = 0
    shift: int = 0
    censor: int = WORD_MAX
    osk: int = 0
    wa: int = 1 << 14
    wb: int = 1 << 14
    cap: int = MAX_CAP
    trow: int = 0
    pregion: int = 0
    tag: int = 0
    rec_base: int = 0
    snap_base: int = 0
    chmask: int = (1 << CHANNELS) - 1
    cube_base: list = field(default_factory=lambda: [0] * MAX_LOOKS)
    dstride: list = field(default_factory=lambda: [0] * MAX_LOOKS)
    rstride: list = field(default_factory=lambda: [CELL_BYTES] * MAX_LOOKS)
    map_base: list = field(default_factory=lambda: [0] * MAX_LOOKS)
    cmode: int = CMODE_OFF
    cshift: int = 0
    tc: int = 0
    cin: list = field(default_factory=lambda: [0] * MAX_LOOKS)
    cout: list = field(default_factory=lambda: [0] * MAX_LOOKS)
    imode: int = IMODE_OFF
    ti: int = 0
    pc: int = WORD_MAX
    nf: list = field(default_factory=lambda: [0] * MAX_LOOKS)
    mask_base: int = 0
    smode: int = 0
    folds: int = 0
    tau: int = 0
    rho: list = field(default_factory=lambda: [0] * (MAX_LOOKS - 1))

    @classmethod
    def from_dict(cls, fields):
        job = cls()
        for key, value in fields.items():
            if key == "comment":
                continue
            if not hasattr(job, key):
                raise KeyError("job has no field %r" % key)
            if key == "est" and isinstance(value, str):
                value = EST_NAMES[value.upper()]
            elif key == "cmode" and isinstance(value, str) and value.upper() in CMODE_NAMES:
                value = CMODE_NAMES[value.upper()]
            elif key == "imode" and isinstance(value, str) and value.upper() in IMODE_NAMES:
                value = IMODE_NAMES[value.upper()]
            elif isinstance(value, str):
                value = int(value, 0)
            elif isinstance(value, list):
                value = [int(v, 0) if isinstance(v, str) else v for v in value]
            if key in ("cube_base", "dstride", "rstride", "map_base", "cin", "cout", "nf"):
                value = list(value) + [0] * (MAX_LOOKS - len(value))
            if key == "rho":
                value = [rho_raw(v) for v in value]
                value = value + [0] * (MAX_LOOKS - 1 - len(value))
            setattr(job, key, value)
        return job

    def register_writes(self):
        """Staging register writes (offset, value) for this job, all of them."""
        writes = [
            (REG_JOB_CTRL, (self.looks & 7) | (self.est & EST_MASK) << 4
             | (self.fuse_k & 7) << 8 | (self.pooled & 1) << 11
             | (self.filter & 1) << 12),
            (REG_JOB_SIZE, (self.range & 0x3FF) | (self.doppler & 0x1FF) << 16),
            (REG_JOB_WINDOW, (self.tr & 0x3F) | (self.gr & 7) << 8
             | (self.td & 0xF) << 16 | (self.gd & 3) << 24),
            (REG_JOB_INTEG, self.shift & 0x1F),
            (REG_JOB_CENSOR, self.censor & WORD_MAX),
            (REG_JOB_OSRANK, self.osk & 0x7F),
            (REG_JOB_WEIGHTS, (self.wa & 0xFFFF) | (self.wb & 0xFFFF) << 16),
            (REG_JOB_CAP, self.cap & 0x1FFF),
            (REG_JOB_TROWS, (self.trow & 0x1F) | (self.pregion & 7) << 8),
            (REG_JOB_TAG, self.tag & 0xFFFF),
            (REG_REC_BASE_LO, self.rec_base & WORD_MAX),
            (REG_REC_BASE_HI, (self.rec_base >> 32) & 0xFF),
            (REG_SNAP_BASE_LO, self.snap_base & WORD_MAX),
            (REG_SNAP_BASE_HI, (self.snap_base >> 32) & 0xFF),
            (REG_JOB_CMAP, (self.cmode & 7) | (self.cshift & 0xF) << 8),
            (REG_JOB_CMAP_TC, self.tc & TC_MAX),
            (REG_JOB_INTF, self.imode & 3),
            (REG_JOB_INTF_TI, self.ti & TI_MAX),
            (REG_JOB_INTF_PC, self.pc & WORD_MAX),
            (REG_MASK_BASE_LO, self.mask_base & WORD_MAX),
            (REG_MASK_BASE_HI, (self.mask_base >> 32) & 0xFF),
            (REG_JOB_STAGGER, (self.smode & 1) | (self.folds & 7) << 8
             | (self.tau & TAU_MAX) << 16),
        ]
        for look in range(1, MAX_LOOKS):
            writes.append((REG_JOB_RHO1 + 4 * (look - 1), self.ratio(look)))
        for index in range(CHANNELS // 32):
            writes.append((REG_CHMASK0 + 4 * index,
                           (self.chmask >> (32 * index)) & WORD_MAX))
        for look in range(MAX_LOOKS):
            base = REG_LOOK0 + REG_LOOK_STRIDE * look
            writes += [
                (base + 0x00, self.cube_base[look] & WORD_MAX),
                (base + 0x04, (self.cube_base[look] >> 32) & 0xFF),
                (base + 0x08, self.dstride[look] & WORD_MAX),
                (base + 0x0C, self.rstride[look] & WORD_MAX),
                (base + 0x10, self.map_base[look] & WORD_MAX),
                (base + 0x14, (self.map_base[look] >> 32) & 0xFF),
                (base + LOOK_NFLOOR, self.nf[look] & WORD_MAX),
            ]
        for look in range(MAX_LOOKS):
            base = REG_CMAP0 + REG_CMAP_STRIDE * look
            writes += [
                (base + REG_CMAP_CIN_LO, self.cin[look] & WORD_MAX),
                (base + REG_CMAP_CIN_HI, (self.cin[look] >> 32) & 0xFF),
                (base + REG_CMAP_COUT_LO, self.cout[look] & WORD_MAX),
                (base + REG_CMAP_COUT_HI, (self.cout[look] >> 32) & 0xFF),
            ]
        return writes

    @property
    def doppler_reach(self):
        """W = max(Td+Gd, 1), the rows on each side a CUT row needs."""
        return max(self.td + self.gd, 1)

    @property
    def blanking(self):
        """The column tests run (IMODE Absolute or Cross)."""
        return (self.imode & 3) in (IMODE_ABSOLUTE, IMODE_CROSS)

    @property
    def stagger(self):
        return bool(self.smode & 1)

    def ratio(self, look):
        """Raw RHO field of look 1 to 3."""
        return self.rho[look - 1] & ((1 << RHO_BITS) - 1)


def rho_raw(value):
    """A RHO field from a raw integer, a numeric string or a float ratio.
    A float is rounded to the nearest 2^-16, halves upwards."""
    if isinstance(value, str):
        value = int(value, 0)
    if isinstance(value, float):
        return int(math.floor(value * (1 << RHO_FRACTION) + 0.5))
    return int(value)


class Memory:
    """Sparse byte memory in 32-byte beats. Unwritten beats read 0xA5."""

    def __init__(self):
        self.beats = {}

    def write(self, addr, data):
        data = bytes(data)
        assert addr % BEAT_BYTES == 0 and len(data) % BEAT_BYTES == 0
        for offset in range(0, len(data), BEAT_BYTES):
            self.beats[(addr + offset) & ADDR_MASK] = data[offset:offset + BEAT_BYTES]

    def write_masked(self, addr, data, mask):
        """One beat, changing only the bytes whose mask byte is nonzero."""
        old = bytearray(self.read(addr, BEAT_BYTES))
        for index, keep in enumerate(mask):
            if keep:
                old[index] = data[index]
        self.write(addr, old)

    def read(self, addr, length):
        assert addr % BEAT_BYTES == 0 and length % BEAT_BYTES == 0
        fill = bytes([FILL_BYTE]) * BEAT_BYTES
        return b"".join(self.beats.get((addr + offset) & ADDR_MASK, fill)
                        for offset in range(0, length, BEAT_BYTES))

    def copy(self):
        other = Memory()
        other.beats = dict(self.beats)
        return other


def cell_address(job, look, d, r):
    return (job.cube_base[look] + d * job.dstride[look]
            + r * job.rstride[look]) & ADDR_MASK


# Config check

def config_errors(job, max_range=MAX_RANGE, max_doppler=MAX_DOPPLER):
    bits = 0
    if job.looks == 0 or job.looks > MAX_LOOKS:
        bits |= 1 << CFGERR_LOOKS
    if job.range == 0 or job.range > max_range:
        bits |= 1 << CFGERR_RANGE
    if job.doppler == 0 or job.doppler > max_doppler:
        bits |= 1 << CFGERR_DOPPLER
    if (job.tr == 0 or job.tr > MAX_TR or job.gr > MAX_GR or job.td > MAX_TD
            or job.gd > MAX_GD):
        bits |= 1 << CFGERR_WINDOW
    if job.range < 2 * (job.tr + job.gr) + 1:
        bits |= 1 << CFGERR_RSPAN
    if 2 * (job.td + job.gd) + 1 > job.doppler:
        bits |= 1 << CFGERR_DSPAN
    est = job.est & EST_MASK
    if est > EST_CMLD2D:
        bits |= 1 << CFGERR_EST
    if not job.pooled and not job.stagger and (job.fuse_k == 0 or job.fuse_k > job.looks):
        bits |= 1 << CFGERR_FUSE
    if est in (EST_OS, EST_CMLD) and (job.osk == 0 or job.osk > 2 * job.tr):
        bits |= 1 << CFGERR_OSK
    if est in (EST_OS2D, EST_CMLD2D) and (job.osk == 0
                                          or job.osk > 2 * job.tr + 2 * job.td):
        bits |= 1 << CFGERR_OSK
    if job.cap == 0 or job.cap > MAX_CAP:
        bits |= 1 << CFGERR_CAP
    used = range(min(job.looks, MAX_LOOKS))
    aligned = [job.rec_base, job.snap_base]
    for look in used:
        aligned += [job.cube_base[look], job.dstride[look], job.rstride[look],
                    job.map_base[look]]
    if any(value % BEAT_BYTES for value in aligned):
        bits |= 1 << CFGERR_ALIGN
    if any(job.rstride[look] < CELL_BYTES for look in used):
        bits |= 1 << CFGERR_STRIDE
    cmode = job.cmode & 7
    if cmode > CMODE_ALONE:
        bits |= 1 << CFGERR_CMODE
    cshift = job.cshift & 0xF
    if cmode in CMODES_READING and (cshift == 0 or cshift > CMAP_MAX_SHIFT):
        bits |= 1 << CFGERR_CSHIFT
    bases = []
    for look in used:
        if cmode in CMODES_WRITING:
            bases.append(job.cout[look])
        if cmode in CMODES_READING:
            bases.append(job.cin[look])
    if any(base % BEAT_BYTES for base in bases):
        bits |= 1 << CFGERR_CALIGN
    imode = job.imode & 3
    if imode == 3:
        bits |= 1 << CFGERR_IMODE
    if imode == IMODE_CROSS and job.looks < 2:
        bits |= 1 << CFGERR_ICROSS
    if imode != IMODE_OFF and (est == EST_WCA
                               or (job.pooled and est not in (EST_CA, EST_CC))):
        bits |= 1 << CFGERR_IEST
    if imode != IMODE_OFF and (job.mask_base & ADDR_MASK) % MASK_ALIGN:
        bits |= 1 << CFGERR_IALIGN
    if job.stagger and job.looks < 2:
        bits |= 1 << CFGERR_SLOOKS
    if job.stagger and job.pooled:
        bits |= 1 << CFGERR_SPOOL
    if job.stagger and job.looks >= 2 and alias_step(job) is not None:
        bits |= 1 << CFGERR_SALIAS
    return bits


# Integration

def round_half_even_shift(total, shift):
    """total / 2^shift rounded to nearest, ties to even (int64 arrays)."""
    total = np.asarray(total, dtype=np.int64)
    if shift == 0:
        return total.copy()
    quotient = total >> shift
    remainder = total & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    round_up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + round_up.astype(np.int64)


def channel_mask_vector(chmask):
    return np.array([(chmask >> c) & 1 for c in range(CHANNELS)], dtype=np.int64)


def integrate_samples(samples, chmask, shift):
    """samples: int array (..., 192, 2) of I, Q. Returns (words, saturated)."""
    iq = np.asarray(samples, dtype=np.int64)
    power = iq[..., 0] * iq[..., 0] + iq[..., 1] * iq[..., 1]
    total = (power * channel_mask_vector(chmask)).sum(axis=-1)
    word = round_half_even_shift(total, shift)
    saturated = word > WORD_MAX
    return np.minimum(word, WORD_MAX), saturated


def read_cube(job, mem, look):
    """Samples of one look as int16 (D, R, 192, 2)."""
    rows = []
    for d in range(job.doppler):
        cells = [mem.read(cell_address(job, look, d, r), CELL_BYTES)
                 for r in range(job.range)]
        rows.append(np.frombuffer(b"".join(cells), dtype="<i2"))
    return np.stack(rows).reshape(job.doppler, job.range, CHANNELS, 2)


def integrate(job, mem):
    """Power maps (L, D, R) int64 and the job's saturation count."""
    maps = np.zeros((job.looks, job.doppler, job.range), dtype=np.int64)
    saturated = 0
    for look in range(job.looks):
        words, sat = integrate_samples(read_cube(job, mem, look), job.chmask,
                                       job.shift)
        maps[look] = words
        saturated += int(sat.sum())
    return maps, saturated


# Window sums

def _range_arm(prefix, lo, hi, length):
    """Sum and count of columns lo..hi (per r, clipped to the map)."""
    lo_c = np.clip(lo, 0, length)
    hi_c = np.clip(hi + 1, 0, length)
    hi_c = np.maximum(hi_c, lo_c)
    return prefix[:, hi_c] - prefix[:, lo_c], hi_c - lo_c


def window_sums(power, tr, gr, td, gd, censor, blanked=None):
    """Arm sums and counts of every CUT of one look's map (D, R).

    Returns a dict of (D, R) arrays: CUT, U, V, A, B, nU, nV, the censored
    sums UC, VC, AC, BC and their counts nUC, nVC, nAC, nBC. blanked (R,) marks
    the look's blanked columns, which the range arms skip as if outside the map.
    The Doppler arms lie in the CUT's own column and are never skipped.
    """
    power = np.asarray(power, dtype=np.int64)
    rows, length = power.shape
    kept = np.where(power > censor, 0, power)
    kept_count = (power <= censor).astype(np.int64)
    used = np.ones(power.shape, dtype=np.int64)
    if blanked is not None:
        used[:, np.asarray(blanked, dtype=bool)] = 0
    r = np.arange(length)
    out = {"CUT": power.copy()}

    for name, values in (("", power), ("C", kept), ("count", kept_count),
                         ("used", np.ones_like(power))):
        prefix = np.zeros((rows, length + 1), dtype=np.int64)
        prefix[:, 1:] = np.cumsum(values * used, axis=1)
        lead, _ = _range_arm(prefix, r - gr - tr, r - gr - 1, length)
        lag, _ = _range_arm(prefix, r + gr + 1, r + gr + tr, length)
        arm_a = np.zeros_like(power)
        arm_b = np.zeros_like(power)
        for k in range(1, td + 1):
            arm_a += np.roll(values, gd + k, axis=0)
            arm_b += np.roll(values, -(gd + k), axis=0)
        if name == "":
            out.update(U=lead, V=lag, A=arm_a, B=arm_b)
        elif name == "C":
            out.update(UC=lead, VC=lag, AC=arm_a, BC=arm_b)
        elif name == "count":
            out.update(nUC=lead, nVC=lag, nAC=arm_a, nBC=arm_b)
        else:
            out.update(nU=lead, nV=lag)
    return out


def range_training(power, tr, gr, blanked=None):
    """Range training cells of every CUT, (D, R, 2*Tr), void cells = _VOID.
    Blanked columns are void like the cells outside the map."""
    power = np.asarray(power, dtype=np.int64)
    rows, length = power.shape
    pad = tr + gr
    padded = np.full((rows, length + 2 * pad), _VOID, dtype=np.int64)
    padded[:, pad:pad + length] = power
    if blanked is not None:
        padded[:, pad + np.flatnonzero(np.asarray(blanked, dtype=bool))] = _VOID
    offsets = list(range(-gr - tr, -gr)) + list(range(gr + 1, gr + tr + 1))
    r = np.arange(length)
    cols = np.stack([pad + r + o for o in offsets], axis=1)
    return padded[:, cols]


def doppler_training(power, td, gd):
    """Doppler training cells of every CUT, (D, R, 2*Td): arm A, then arm B."""
    power = np.asarray(power, dtype=np.int64)
    arms = [np.roll(power, gd + k, axis=0) for k in range(1, td + 1)]
    arms += [np.roll(power, -(gd + k), axis=0) for k in range(1, td + 1)]
    if not arms:
        return np.zeros(power.shape + (0,), dtype=np.int64)
    return np.stack(arms, axis=-1)


def os_rank(osk, n, tr, td=0):
    """k' = ceil(k*n / N) with N = 2*Tr+2*Td (Td = 0 for OS and CMLD)."""
    span = 2 * tr + 2 * td
    return (osk * np.asarray(n, dtype=np.int64) + span - 1) // span


def _order_statistic(words, rank, summed):
    """k'-th smallest (or sum of the k' smallest) of each CUT's words, padded
    with _VOID. Equal words count separately. Rank 0 gives 0."""
    ordered = np.sort(words, axis=-1)
    index = np.clip(rank - 1, 0, ordered.shape[-1] - 1)[..., None]
    if summed:
        ordered = np.cumsum(np.where(ordered >= _VOID, 0, ordered), axis=-1)
    z = np.take_along_axis(ordered, index, axis=-1)[..., 0]
    return np.where(rank > 0, z, 0)


# Estimators

def estimate(job, sums, power=None, blanked=None):
    """Z, m and table index n of one look (all (D, R) arrays).

    m = 0 means the look makes no decision. Z is int64 (WCA Z stays below 2^55).
    sums must come from window_sums with the same blanked columns.
    """
    est = job.est
    n1 = sums["nU"] + job.td
    n2 = sums["nV"] + job.td
    half1 = sums["U"] + sums["A"]
    half2 = sums["V"] + sums["B"]
    zeros = np.zeros_like(half1)

    if est == EST_CA:
        return half1 + half2, n1 + n2, n1 + n2

    if est in (EST_GO, EST_SO):
        use1 = n1 > 0
        use2 = n2 > 0
        if est == EST_SO:
            use1 = use1 & (sums["nU"] == job.tr)
            use2 = use2 & (sums["nV"] == job.tr)
        cross1 = half1 * n2
        cross2 = half2 * n1
        if est == EST_GO:
            pick1 = cross1 >= cross2
        else:
            pick1 = cross1 <= cross2
        take1 = use1 & (~use2 | pick1)
        take2 = use2 & ~take1
        z = np.where(take1, half1, np.where(take2, half2, zeros))
        m = np.where(take1, n1, np.where(take2, n2, zeros))
        return z, m, n1 + n2

    if est == EST_WCA:
        used = ((job.wa != 0) & (n1 > 0)) | ((job.wb != 0) & (n2 > 0))
        z = job.wa * half1 + job.wb * half2
        m = np.where(used, n1 + n2, 0)
        return np.where(used, z, 0), m, 64 + n1 - n2

    if est == EST_CC:
        z = sums["UC"] + sums["VC"] + sums["AC"] + sums["BC"]
        m = sums["nUC"] + sums["nVC"] + sums["nAC"] + sums["nBC"]
        return z, m, m

    if est in (EST_OS, EST_CMLD, EST_OS2D, EST_CMLD2D):
        if power is None:
            raise ValueError("OS and CMLD need the power map")
        words = range_training(power, job.tr, job.gr, blanked)
        n = sums["nU"] + sums["nV"]
        td = 0
        if est in (EST_OS2D, EST_CMLD2D):
            # All four arms, as one sorted union of 2*Tr+2*Td words
            td = job.td
            words = np.concatenate([words, doppler_training(power, td, job.gd)],
                                   axis=-1)
            n = n + 2 * td
        rank = os_rank(job.osk, n, job.tr, td)
        if est in (EST_OS, EST_OS2D):
            return _order_statistic(words, rank, False), np.where(rank > 0, 1, 0), n
        return _order_statistic(words, rank, True), rank, n

    raise ValueError("estimator %d has no definition" % est)


def cut_scale(est):
    """log2 of the CUT-side factor: 2^16, and 2^30 for WCA (UQ2.14 weights)."""
    return 30 if est == EST_WCA else 16


def _fits(*arrays):
    bits = 0
    for value in arrays:
        top = int(np.max(np.abs(value))) if np.size(value) else 0
        bits += max(top, 1).bit_length()
    return bits < 62


def test_decision(cut, m, scale, multiplier, z):
    """Declared where m > 0 and cut*m*2^scale >= multiplier*z, exactly."""
    cut = np.asarray(cut, dtype=np.int64)
    m = np.asarray(m, dtype=np.int64)
    multiplier = np.asarray(multiplier, dtype=np.int64)
    z = np.asarray(z, dtype=np.int64)
    if _fits(cut, m) and _fits(multiplier, z) and np.max(cut * m, initial=0) < (1 << (62 - scale)):
        left = (cut * m) << scale
        right = multiplier * z
    else:
        left = (cut.astype(object) * m.astype(object)) * (1 << scale)
        right = multiplier.astype(object) * z.astype(object)
    return (m > 0) & np.asarray(left >= right, dtype=bool)


def table_lookup(table, base, index):
    """Table entries at base+index. Unloaded entries are an error."""
    index = np.asarray(index, dtype=np.int64)
    flat = np.asarray([TENTRY_MAX if v is None else v for v in table], dtype=np.int64)
    loaded = np.asarray([v is not None for v in table])
    addr = base + index
    if not loaded[addr].all():
        missing = sorted(set(int(a) for a in addr[~loaded[addr]]))
        raise ValueError("table entries %s read but never loaded" % missing[:8])
    return flat[addr]


# Clutter map

def clutter_address(base, d, r=0):
    return (base + CMAP_PITCH * d + CMAP_WORD_BYTES * r) & ADDR_MASK


def clutter_runs(job, bases):
    """Clutter runs (addr, beats) in issue order: rows, then 64-word chunks,
    then looks. The read and the write sides use the same runs."""
    runs = []
    chunks = -(-job.range // CMAP_CHUNK_WORDS)
    for d in range(job.doppler):
        for chunk in range(chunks):
            words = min(CMAP_CHUNK_WORDS, job.range - CMAP_CHUNK_WORDS * chunk)
            for look in range(job.looks):
                addr = clutter_address(bases[look], d, CMAP_CHUNK_WORDS * chunk)
                runs.append((addr, -(-words // 4)))
    return runs


def read_clutter(job, mem):
    """Input clutter levels (L, D, R) uint64, read whole beats from cin."""
    beats = -(-job.range // 4)
    levels = np.zeros((job.looks, job.doppler, job.range), dtype=np.uint64)
    for look in range(job.looks):
        for d in range(job.doppler):
            raw = mem.read(clutter_address(job.cin[look], d), BEAT_BYTES * beats)
            levels[look, d] = np.frombuffer(raw, dtype="<u8")[:job.range]
    return levels


def clutter_init(cut):
    """C' = CUT*2^32 as uint64 (CUT is a 32-bit map word)."""
    return np.asarray(cut, dtype=np.int64).astype(np.uint64) << np.uint64(LEVEL_FRACTION)


def clutter_update(cut, level, shift):
    """C' = C + floor((CUT*2^32 - C) / 2^s), exactly, in uint64.

    We work on the magnitude of the difference so that nothing wraps. A falling
    level moves down by the ceiling of |diff|/2^s, which is the floor of the
    negative quotient.
    """
    target = clutter_init(cut)
    level = np.asarray(level, dtype=np.uint64)
    step = np.uint64(shift)
    rising = target >= level
    distance = np.maximum(target, level) - np.minimum(target, level)
    down = (distance >> step) + ((distance & ((np.uint64(1) << step) - np.uint64(1)))
                                 != 0).astype(np.uint64)
    return np.where(rising, level + (distance >> step), level - down)


def clutter_test(cut, level, tc):
    """CUT*2^32 >= Tc*floor(C/2^16), exactly.

    For Tc > 0 and integers, Tc*q <= X holds exactly when q <= floor(X/Tc), which
    keeps the 72-bit product out of the arithmetic.
    """
    level = np.asarray(level, dtype=np.uint64)
    if tc == 0:
        return np.ones(level.shape, dtype=bool)
    bound = clutter_init(cut) // np.uint64(tc)
    return (level >> np.uint64(TEST_FRACTION)) <= bound


def pooled_clutter_test(cuts, levels, tc):
    """sum(CUT_l)*2^32 >= Tc*sum(floor(C_l/2^16)) over the first axis, in
    Python integers (the left side reaches 2^66)."""
    cut_sum = np.sum(np.asarray(cuts, dtype=np.int64), axis=0).astype(object)
    truncated = np.asarray(levels, dtype=np.uint64) >> np.uint64(TEST_FRACTION)
    level_sum = np.sum(truncated, axis=0).astype(object)
    return np.asarray((cut_sum << LEVEL_FRACTION) >= tc * level_sum, dtype=bool)


def clutter_levels(job, maps, levels, flags=None):
    """Output clutter levels (L, D, R) uint64 of a job, None when Off.

    A blanked cell keeps its level, except in Init, which writes it as 0.
    """
    cmode = job.cmode & 7
    if cmode == CMODE_INIT:
        updated = clutter_init(maps[:job.looks])
        if flags is not None:
            updated = np.where(flags[:, None, :], np.uint64(0), updated)
        return updated
    if cmode in CMODES_READING:
        updated = clutter_update(maps[:job.looks], levels, job.cshift & 0xF)
        if flags is not None:
            updated = np.where(flags[:, None, :], np.asarray(levels, dtype=np.uint64),
                               updated)
        return updated
    return None


def clutter_writes(job, levels):
    """Every beat of the clutter rows at cout: (addr, data, mask). The last beat
    of a row carries R mod 4 words when R is not a multiple of 4."""
    out = []
    beats = -(-job.range // 4)
    tail = job.range % 4
    full = b"\xff" * BEAT_BYTES
    partial = b"\xff" * (CMAP_WORD_BYTES * tail) + bytes(BEAT_BYTES - CMAP_WORD_BYTES * tail)
    for look in range(job.looks):
        for d in range(job.doppler):
            row = levels[look, d].astype("<u8").tobytes()
            row += bytes(BEAT_BYTES * beats - len(row))
            base = clutter_address(job.cout[look], d)
            for beat in range(beats):
                mask = partial if tail and beat == beats - 1 else full
                out.append(((base + BEAT_BYTES * beat) & ADDR_MASK,
                            row[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)], mask))
    return out


# Interference detection

def column_sums(maps, clip):
    """F[l][r] = sum over d of min(P[l][d][r], Pc), (L, R) int64 (below 2^40)."""
    maps = np.asarray(maps, dtype=np.int64)
    return np.minimum(maps, int(clip) & WORD_MAX).sum(axis=1)


def blank_flags(job, maps):
    """Blanked columns (L, R) bool of a job, None when IMODE is Off.

    The products reach 2^64, so the tests run on Python integers.
    """
    if not job.blanking:
        return None
    sums = column_sums(maps[:job.looks], job.pc)
    ti = job.ti & TI_MAX
    flags = np.zeros((job.looks, job.range), dtype=bool)
    for look in range(job.looks):
        for r in range(job.range):
            left = int(sums[look, r]) << TEST_FRACTION
            if (job.imode & 3) == IMODE_ABSOLUTE:
                right = ti * (job.nf[look] & WORD_MAX) * job.doppler
            else:
                right = ti * min(int(sums[other, r]) for other in range(job.looks)
                                 if other != look)
            flags[look, r] = left >= right
    return flags


def blank_sets(flags, looks, length):
    """Per column, the set of blanked looks as bits (R,) int64."""
    if flags is None:
        return None
    weights = (1 << np.arange(looks, dtype=np.int64))[:, None]
    return (np.asarray(flags, dtype=np.int64) * weights).sum(axis=0)


def mask_writes(job, flags):
    """The two full beats of each look's mask at mask_base + 64*l."""
    out = []
    full = b"\xff" * BEAT_BYTES
    for look in range(job.looks):
        data = bytearray(MASK_BYTES)
        for r in np.flatnonzero(flags[look]):
            data[r // 8] |= 1 << (r % 8)
        base = job.mask_base + MASK_BYTES * look
        for beat in range(MASK_BYTES // BEAT_BYTES):
            out.append(((base + BEAT_BYTES * beat) & ADDR_MASK,
                        bytes(data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)]), full))
    return out


@dataclass
class Decisions:
    looks: list          # per look: dict of window sums, z, m, n, decided
    fused: np.ndarray    # (D, R) bool
    fused_power: np.ndarray  # (D, R) int64, sum of the unblanked looks' CUT words
    pooled: dict = None
    blanked: np.ndarray = None   # (L, R) bool, None when IMODE is Off
    sets: np.ndarray = None      # (R,) blanked looks of each column as bits


def decide(job, maps, table, levels=None, flags=None):
    """Per-look decisions, fused decision and fused power of a whole frame.

    levels holds the input clutter levels (L, D, R), needed in Detect and Alone.
    Each look keeps its spatial decision and, in those modes, its clutter test.
    flags gives the blanked columns (L, R); by default the job's column tests
    make them from the maps.
    """
    cmode = job.cmode & 7
    testing = cmode in CMODES_TESTING
    if testing and levels is None:
        raise ValueError("Detect and Alone need the input clutter levels")
    if flags is None:
        flags = blank_flags(job, maps)
    per_look = []
    scale = cut_scale(job.est)
    for look in range(job.looks):
        blanked = None if flags is None else flags[look]
        sums = window_sums(maps[look], job.tr, job.gr, job.td, job.gd, job.censor,
                           blanked)
        z, m, n = estimate(job, sums, maps[look], blanked)
        multiplier = table_lookup(table, job.trow * TROW_ENTRIES, n)
        spatial = test_decision(sums["CUT"], m, scale, multiplier, z)
        entry = dict(sums=sums, z=z, m=m, n=n, spatial=spatial, decided=spatial)
        if testing:
            entry["clutter"] = clutter_test(maps[look], levels[look], job.tc)
            if cmode == CMODE_DETECT:
                entry["decided"] = spatial & entry["clutter"]
            else:
                entry["decided"] = entry["clutter"]
        if blanked is not None:
            for key in ("spatial", "clutter", "decided"):
                if key in entry:
                    entry[key] = entry[key] & ~blanked[None, :]
        per_look.append(entry)

    if flags is None:
        fused_power = np.sum(maps[:job.looks], axis=0)
    else:
        fused_power = np.sum(np.where(flags[:, None, :], 0, maps[:job.looks]), axis=0)
    pooled = None
    if job.pooled:
        z_pool = sum(p["z"] for p in per_look)
        m_pool = sum(p["m"] for p in per_look)
        n_pool = sum(p["n"] for p in per_look)
        multiplier = table_lookup(table, job.pregion * POOL_ENTRIES, n_pool)
        spatial = test_decision(fused_power, m_pool, scale, multiplier, z_pool)
        pooled = dict(z=z_pool, m=m_pool, n=n_pool, spatial=spatial)
        fused = spatial
        if testing:
            pooled["clutter"] = pooled_clutter_test(maps[:job.looks], levels, job.tc)
            if cmode == CMODE_DETECT:
                fused = spatial & pooled["clutter"]
            else:
                fused = pooled["clutter"]
    else:
        votes = sum(p["decided"].astype(np.int64) for p in per_look)
        fused = votes >= job.fuse_k
    if flags is not None and job.pooled:
        fused = fused & ~flags.any(axis=0)[None, :]
    return Decisions(per_look, fused, fused_power, pooled, flags,
                     blank_sets(flags, job.looks, job.range))


# Local maximum, offsets and SNR

def neighbours(d, r, rows, length, sets=None):
    """3x3 neighbours of (d, r): Doppler wraps, range clips, the CUT itself
    (reached by wrapping when D <= 2) is left out. Each position once. With
    sets, a column whose blanked looks differ from the CUT's is left out too."""
    seen = []
    for i in (-1, 0, 1):
        for j in (-1, 0, 1):
            if i == 0 and j == 0:
                continue
            nd, nr = (d + i) % rows, r + j
            if nr < 0 or nr >= length or (nd, nr) == (d, r):
                continue
            if sets is not None and sets[nr] != sets[r]:
                continue
            if (nd, nr) not in seen:
                seen.append((nd, nr))
    return seen


def is_reported(d, r, fused_power, fused, filter_on, sets=None):
    if not fused[d, r]:
        return False
    if not filter_on:
        return True
    rows, length = fused_power.shape
    centre = int(fused_power[d, r])
    for nd, nr in neighbours(d, r, rows, length, sets):
        value = int(fused_power[nd, nr])
        if value > centre:
            return False
        if value == centre and (nd, nr) < (d, r) and fused[nd, nr]:
            return False
    return True


def parabolic_offset(left, centre, right):
    """Vertex offset in units of 2^-12 bin, or 0 when the rule gives none."""
    left, centre, right = int(left), int(centre), int(right)
    curvature = left - 2 * centre + right
    if centre >= left and centre >= right and curvature < 0:
        delta = (left - right) / (2.0 * curvature)
        return int(round(delta * (1 << 12)))
    return 0


def snr_code(cut_sum, look_count, noise_sum, noise_count):
    """(code, cut_zero, noise_zero). code is the 16-bit field value."""
    if cut_sum == 0:
        return 0x8000, 1, int(noise_sum == 0)
    if noise_sum == 0:
        return 0x7FFF, 0, 1
    ratio_db = 10.0 * (math.log10(cut_sum) + math.log10(noise_count)
                       - math.log10(look_count) - math.log10(noise_sum))
    code = int(round(256.0 * ratio_db))
    code = max(-32768, min(32767, code))
    return code & 0xFFFF, 0, 0


def detection_record(job, decisions, d, r):
    """Fields and 32-byte image of the record for the detection at (d, r)."""
    fp = decisions.fused_power
    rows, length = fp.shape
    look_bits = [bool(p["decided"][d, r]) for p in decisions.looks]
    if job.pooled:
        part = list(range(job.looks))
    else:
        part = [look for look in range(job.looks) if look_bits[look]]
    cut_sum = sum(int(decisions.looks[l]["sums"]["CUT"][d, r]) for l in part)
    noise_sum = 0
    noise_count = 0
    for look in part:
        sums = decisions.looks[look]["sums"]
        noise_sum += int(sums["U"][d, r] + sums["V"][d, r] + sums["A"][d, r]
                         + sums["B"][d, r])
        noise_count += int(sums["nU"][d, r] + sums["nV"][d, r]) + 2 * job.td
    snr, cut_zero, noise_zero = snr_code(cut_sum, len(part), noise_sum,
                                         noise_count)

    sets = decisions.sets
    inside = 0 < r < length - 1
    if inside and sets is not None:
        inside = sets[r - 1] == sets[r] == sets[r + 1]
    if inside:
        range_offset = parabolic_offset(fp[d, r - 1], fp[d, r], fp[d, r + 1])
    else:
        range_offset = 0
    doppler_offset = parabolic_offset(fp[(d - 1) % rows, r], fp[d, r],
                                      fp[(d + 1) % rows, r])

    power = int(fp[d, r])
    mask = sum(1 << look for look in range(job.looks) if look_bits[look])
    blank = 0 if sets is None else int(sets[r])
    words = [0] * 8
    words[0] = (r & 0x3FF) | (d & 0x1FF) << 16 | (blank & 0xF) << 28
    words[1] = (snr | mask << 16 | len(part) << 20 | noise_zero << 24
                | cut_zero << 25 | ((power >> 32) & 3) << 28)
    words[2] = (range_offset & 0xFFFF) | (doppler_offset & 0xFFFF) << 16
    words[3] = power & WORD_MAX
    for look in range(job.looks):
        words[4 + look] = int(decisions.looks[look]["sums"]["CUT"][d, r])
    image = b"".join(w.to_bytes(4, "little") for w in words)
    fields = dict(d=d, r=r, snr=snr, mask=mask, npart=len(part),
                  noise_zero=noise_zero, cut_zero=cut_zero, power=power,
                  range_offset=range_offset, doppler_offset=doppler_offset,
                  blank=blank,
                  cut=[int(decisions.looks[l]["sums"]["CUT"][d, r])
                       for l in range(job.looks)])
    return fields, image


# Stagger mode

def position_modulus(job):
    """Q = D*2^16, the circle of Doppler positions in 2^-16 bin."""
    return job.doppler << POSITION_FRACTION


def circular(value, modulus):
    return value % modulus if modulus else 0


def distance(x, y, modulus):
    """Circular distance of two positions modulo Q."""
    return min(circular(x - y, modulus), circular(y - x, modulus))


def fold_constants(job, look):
    """K_l(m) for m = -M to M and, for the alias check, up to 2M, built by
    repeated addition of S_l = (D*rho_l) mod Q."""
    modulus = position_modulus(job)
    folds = job.folds & MAX_FOLDS
    step = circular(job.doppler * job.ratio(look), modulus)
    constants = {}
    running = 0
    for m in range(2 * folds + 1):
        constants[m] = running
        running = circular(running + step, modulus)
    for m in range(1, folds + 1):
        constants[-m] = circular(modulus - constants[m], modulus)
    return constants


def alias_step(job):
    """The first h in 1..2M for which every other look puts hypotheses m and
    m+h within 2*tau of each other, or None. Looks past the fourth have no
    ratio and are not checked."""
    folds = job.folds & MAX_FOLDS
    modulus = position_modulus(job)
    limit = (job.tau & TAU_MAX) << TAU_ALIAS_SHIFT
    others = range(1, min(job.looks, MAX_LOOKS))
    constants = {look: fold_constants(job, look) for look in others}
    for step in range(1, 2 * folds + 1):
        if all(distance(constants[look][step], 0, modulus) <= limit for look in others):
            return step
    return None


def hypothesis_order(folds):
    order = [0]
    for m in range(1, folds + 1):
        order += [m, -m]
    return order


def look_peaks(power, decided, blanked=None, filter_on=True):
    """Detections of one look (D, R) bool: its declared cells, and with the
    filter only those no neighbour of the look's own map suppresses. A
    neighbour in a column blanked for the look is left out."""
    decided = np.asarray(decided, dtype=bool)
    if not filter_on:
        return decided.copy()
    power = np.asarray(power, dtype=np.int64)
    rows, length = power.shape
    d = np.arange(rows)[:, None]
    r = np.arange(length)[None, :]
    suppressed = np.zeros(power.shape, dtype=bool)
    for i in (-1, 0, 1):
        for j in (-1, 0, 1):
            if i == 0 and j == 0:
                continue
            nd = (d + i) % rows
            nr = r + j
            inside = (nr >= 0) & (nr < length)
            column = np.clip(nr, 0, length - 1)
            valid = inside & ~((j == 0) & (nd == d))
            if blanked is not None:
                valid = valid & ~np.asarray(blanked, dtype=bool)[column]
            neighbour = power[nd, column]
            precedes = (nd < d) | ((nd == d) & (nr < r))
            beats = (neighbour > power) | ((neighbour == power) & precedes
                                           & decided[nd, column])
            suppressed |= valid & beats
    return decided & ~suppressed


@dataclass
class StaggerFrame:
    peaks: list          # per look, (D, R) bool detections
    entries: list        # look-0 list, (d, r) in scan order, at most CAP
    tables: list         # per look, dict r -> [d, ...], empty for look 0
    overflow: int = 0
    table_overflow: int = 0
    resolved: list = field(default_factory=list)


def stagger_scan(job, decisions):
    """Per-look detections, the look-0 list and the match tables of a frame."""
    flags = decisions.blanked
    peaks = []
    for look in range(job.looks):
        entry = decisions.looks[look]
        blanked = None if flags is None else flags[look]
        peaks.append(look_peaks(entry["sums"]["CUT"], entry["decided"], blanked,
                                job.filter & 1))
    found = [tuple(int(v) for v in cell) for cell in np.argwhere(peaks[0])]
    frame = StaggerFrame(peaks, found[:job.cap], [{}])
    frame.overflow = int(len(found) > job.cap)
    for look in range(1, job.looks):
        table = {}
        for d, r in np.argwhere(peaks[look]):
            slots = table.setdefault(int(r), [])
            if len(slots) < TABLE_SLOTS:
                slots.append(int(d))
            else:
                frame.table_overflow = 1
        frame.tables.append(table)
    return frame


def resolve_entry(job, d0, r, tables, flags=None, constants=None):
    """State, NACC, fold and matched cells of one look-0 entry.

    matched maps each look with a matched cell to (d, step). errors gives the
    chosen hypothesis' error of each of those looks, in 2^-16 bin.
    """
    if constants is None:
        constants = {look: fold_constants(job, look) for look in range(1, job.looks)}
    modulus = position_modulus(job)
    limit = (job.tau & TAU_MAX) << TAU_ACCEPT_SHIFT
    parts = [look for look in range(1, job.looks) if flags is None or not flags[look][r]]
    unresolved = dict(state=ST_UNRESOLVED, nacc=0, fold=0, matched={}, errors={},
                      parts=parts, accepted=[])
    if not parts:
        return unresolved
    candidates = {}
    for look in parts:
        candidates[look] = [(d, step) for step in (-1, 0, 1) if 0 <= r + step < job.range
                            for d in tables[look].get(r + step, [])]
    base = {look: circular(d0 * job.ratio(look), modulus) for look in parts}
    accepted = []
    best = None
    for m in hypothesis_order(job.folds & MAX_FOLDS):
        picks, errors = {}, {}
        for look in parts:
            predicted = circular(base[look] + constants[look][m], modulus)
            nearest = None
            for d, step in candidates[look]:
                error = distance(predicted, d << POSITION_FRACTION, modulus)
                if nearest is None or error < nearest:
                    nearest, picks[look] = error, (d, step)
            if nearest is None or nearest > limit:
                break
            errors[look] = nearest
        else:
            accepted.append(m)
            score = sum(errors.values())
            if best is None or score < best[0]:
                best = (score, m, picks, errors)
    if not accepted:
        unresolved["accepted"] = accepted
        return unresolved
    state = ST_RESOLVED if len(accepted) == 1 else ST_AMBIGUOUS
    return dict(state=state, nacc=len(accepted), fold=best[1], matched=best[2],
                errors=best[3], parts=parts, accepted=accepted, score=best[0])


def stagger_frame(job, decisions):
    """Scan and resolve pass of a stagger frame. Each look-0 entry gets its
    resolution in frame.resolved, in list order."""
    frame = stagger_scan(job, decisions)
    constants = {look: fold_constants(job, look) for look in range(1, job.looks)}
    for d0, r in frame.entries:
        frame.resolved.append(resolve_entry(job, d0, r, frame.tables, decisions.blanked,
                                            constants))
    return frame


def stagger_record(job, decisions, d, r, resolution):
    """Fields and 32-byte image of a stagger record for the look-0 entry (d, r)."""
    look0 = decisions.looks[0]
    power = look0["sums"]["CUT"]
    rows, length = power.shape
    flags = decisions.blanked
    sums = look0["sums"]
    noise_sum = int(sums["U"][d, r] + sums["V"][d, r] + sums["A"][d, r] + sums["B"][d, r])
    noise_count = int(sums["nU"][d, r] + sums["nV"][d, r]) + 2 * job.td
    cut = int(power[d, r])
    snr, cut_zero, noise_zero = snr_code(cut, 1, noise_sum, noise_count)

    inside = 0 < r < length - 1
    if inside and flags is not None:
        inside = not (flags[0][r - 1] or flags[0][r + 1])
    range_offset = parabolic_offset(power[d, r - 1], power[d, r], power[d, r + 1]) \
        if inside else 0
    doppler_offset = parabolic_offset(power[(d - 1) % rows, r], power[d, r],
                                      power[(d + 1) % rows, r])

    mask = sum(1 << look for look in range(job.looks)
               if decisions.looks[look]["decided"][d, r])
    blank = 0 if decisions.sets is None else int(decisions.sets[r])
    matched_bits = 0
    match_word = 0
    cuts = [cut, 0, 0, 0]
    cells = [(d, r)] + [(d, r)] * (job.looks - 1)
    for look, (match_d, step) in resolution["matched"].items():
        matched_bits |= 1 << (look - 1)
        match_word |= ((match_d & 0xFF) | (step & 3) << 8) << (10 * (look - 1))
        cuts[look] = int(decisions.looks[look]["sums"]["CUT"][match_d, r + step])
        cells[look] = (match_d, r + step)
    words = [0] * 8
    words[0] = ((r & 0x3FF) | (resolution["nacc"] & 0xF) << 10 | (d & 0x1FF) << 16
                | matched_bits << 25 | (blank & 0xF) << 28)
    words[1] = (snr | mask << 16 | 1 << 20 | noise_zero << 24 | cut_zero << 25
                | resolution["state"] << 26 | (resolution["fold"] & 0xF) << 28)
    words[2] = (range_offset & 0xFFFF) | (doppler_offset & 0xFFFF) << 16
    words[3] = match_word
    words[4:8] = cuts
    image = b"".join(w.to_bytes(4, "little") for w in words)
    fields = dict(d=d, r=r, snr=snr, mask=mask, npart=1, noise_zero=noise_zero,
                  cut_zero=cut_zero, range_offset=range_offset,
                  doppler_offset=doppler_offset, blank=blank, cut=cuts,
                  state=resolution["state"], nacc=resolution["nacc"],
                  fold=resolution["fold"], matched=matched_bits,
                  match=dict(resolution["matched"]), snap_cells=cells)
    return fields, image


# Whole job

@dataclass
class JobResult:
    status: int
    cfg_err: int = 0
    record_count: int = 0
    overflow: int = 0
    sat_count: int = 0
    tag: int = 0
    maps: np.ndarray = None
    detections: list = field(default_factory=list)
    decisions: Decisions = None
    writes: dict = field(default_factory=dict)    # beat addr -> (data, mask)
    records: dict = field(default_factory=dict)   # beat addr -> record image
    clutter: np.ndarray = None   # output levels (L, D, R) of Python ints
    blank_flags: np.ndarray = None   # (L, R) bool, None when IMODE is Off
    blank_tested: int = 0
    nblank: int = 0
    table_overflow: int = 0
    stagger: StaggerFrame = None

    @property
    def status_word(self):
        return (RESULT_VALID | (self.nblank << RESULT_NBLANK_LSB)
                | (self.blank_tested * RESULT_BLANK) | (self.table_overflow * RESULT_TOVF)
                | (self.overflow << 8) | self.status)


def map_writes(job, maps):
    """Every beat of the map rows: (addr, data, mask) with words past R untouched."""
    out = []
    beats = (job.range + 7) // 8
    for look in range(job.looks):
        for d in range(job.doppler):
            row = job.map_base[look] + MAP_PITCH * d
            for beat in range(beats):
                data = bytearray(BEAT_BYTES)
                mask = bytearray(BEAT_BYTES)
                for lane in range(8):
                    r = beat * 8 + lane
                    if r < job.range:
                        data[4 * lane:4 * lane + 4] = int(maps[look, d, r]).to_bytes(4, "little")
                        mask[4 * lane:4 * lane + 4] = b"\xff" * 4
                out.append(((row + BEAT_BYTES * beat) & ADDR_MASK, bytes(data),
                            bytes(mask)))
    return out


def run_job(job, mem, table, max_range=MAX_RANGE, max_doppler=MAX_DOPPLER):
    """Run one job to completion on the memory as it is at job start."""
    cfg_err = config_errors(job, max_range, max_doppler)
    if cfg_err:
        return JobResult(status=RES_CONFIG, cfg_err=cfg_err, tag=job.tag)

    maps, sat_count = integrate(job, mem)
    levels = read_clutter(job, mem) if (job.cmode & 7) in CMODES_READING else None
    flags = blank_flags(job, maps)
    decisions = decide(job, maps, table, levels, flags)
    result = JobResult(status=RES_DONE, sat_count=sat_count, tag=job.tag,
                       maps=maps, decisions=decisions)
    for addr, data, mask in map_writes(job, maps):
        result.writes[addr] = (data, mask)
    if flags is not None:
        result.blank_flags = flags
        result.blank_tested = 1
        result.nblank = int(flags.sum())
        for addr, data, mask in mask_writes(job, flags):
            result.writes[addr] = (data, mask)
    updated = clutter_levels(job, maps, levels, flags)
    if updated is not None:
        result.clutter = updated.astype(object)
        for addr, data, mask in clutter_writes(job, updated):
            result.writes[addr] = (data, mask)

    if job.stagger:
        return stagger_job(job, mem, decisions, result)

    full = b"\xff" * BEAT_BYTES
    count = 0
    for d in range(job.doppler):
        for r in range(job.range):
            if not is_reported(d, r, decisions.fused_power, decisions.fused,
                               job.filter, decisions.sets):
                continue
            if count >= job.cap:
                result.overflow = 1
                count += 1
                continue
            fields, image = detection_record(job, decisions, d, r)
            fields["index"] = count
            result.detections.append(fields)
            for look in range(job.looks):
                snap = mem.read(cell_address(job, look, d, r), CELL_BYTES)
                dest = job.snap_base + CELL_BYTES * (count * job.looks + look)
                for beat in range(CELL_BEATS):
                    addr = (dest + BEAT_BYTES * beat) & ADDR_MASK
                    result.writes[addr] = (snap[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)], full)
            result.records[(job.rec_base + RECORD_BYTES * count) & ADDR_MASK] = image
            count += 1
    result.record_count = len(result.detections)
    return result


def stagger_job(job, mem, decisions, result):
    """Records and snapshots of a stagger frame, in look-0 list order."""
    full = b"\xff" * BEAT_BYTES
    frame = stagger_frame(job, decisions)
    result.stagger = frame
    result.overflow = frame.overflow
    result.table_overflow = frame.table_overflow
    for index, ((d, r), resolution) in enumerate(zip(frame.entries, frame.resolved)):
        fields, image = stagger_record(job, decisions, d, r, resolution)
        fields["index"] = index
        result.detections.append(fields)
        for look, (cell_d, cell_r) in enumerate(fields["snap_cells"]):
            snap = mem.read(cell_address(job, look, cell_d, cell_r), CELL_BYTES)
            dest = job.snap_base + CELL_BYTES * (index * job.looks + look)
            for beat in range(CELL_BEATS):
                addr = (dest + BEAT_BYTES * beat) & ADDR_MASK
                result.writes[addr] = (snap[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)], full)
        result.records[(job.rec_base + RECORD_BYTES * index) & ADDR_MASK] = image
    result.record_count = len(result.detections)
    return result
