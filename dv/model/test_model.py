"""Unit tests of the reference model on small cases worked by hand."""

import math
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_model as am  # noqa: E402
import thresholds as th  # noqa: E402


def job_with(**fields):
    return am.Job.from_dict(fields)


# Integration

def channels(values):
    """Samples (192, 2) with I = values[c] on the first channels, Q = 0."""
    samples = np.zeros((am.CHANNELS, 2), dtype=np.int16)
    samples[:len(values), 0] = values
    return samples


@pytest.mark.parametrize("values, shift, expected", [
    ([2, 1, 1], 2, 2),      # S = 6, 1.5 goes to 2
    ([3, 1], 2, 2),         # S = 10, 2.5 goes to 2
    ([3, 2, 1], 2, 4),      # S = 14, 3.5 goes to 4
    ([2, 1, 1, 1], 2, 2),   # S = 7, 1.75
    ([2, 1], 2, 1),         # S = 5, 1.25
    ([3, 4], 0, 25),
    ([3, 4], 1, 12),        # 12.5 goes to 12
    ([3, 4, 2], 1, 14),     # 14.5 goes to 14
    ([3, 4, 2, 1], 1, 15),  # 15
    ([4, 1], 1, 8),         # 8.5 goes to 8
    ([4, 1, 1, 1], 1, 10),  # 9.5 goes to 10
])
def test_rounding(values, shift, expected):
    word, saturated = am.integrate_samples(channels(values), (1 << 192) - 1, shift)
    assert int(word) == expected
    assert not saturated


def test_iq_both_halves_and_mask():
    samples = np.zeros((am.CHANNELS, 2), dtype=np.int16)
    samples[0] = (3, -4)     # 25
    samples[5] = (-1, 2)     # 5, masked off below
    samples[191] = (10, 0)   # 100
    full = (1 << 192) - 1
    assert int(am.integrate_samples(samples, full, 0)[0]) == 130
    assert int(am.integrate_samples(samples, full & ~(1 << 5), 0)[0]) == 125
    assert int(am.integrate_samples(samples, 1 << 191, 0)[0]) == 100


def test_saturation_counts_once_per_word():
    samples = np.zeros((2, am.CHANNELS, 2), dtype=np.int16)
    samples[0, :, 0] = 32767
    samples[0, :, 1] = -32768
    samples[1, 0] = (100, 0)
    words, saturated = am.integrate_samples(samples, (1 << 192) - 1, 0)
    assert int(words[0]) == 2**32 - 1
    assert int(words[1]) == 10000
    assert list(saturated) == [True, False]


def test_rounding_of_wide_sums():
    # 32767^2 + 32768^2 = 2147418113, times 192 channels = 412304277696.
    # Divided by 2^7 that is 3221127169.5, which ties to the even 3221127170.
    samples = np.zeros((am.CHANNELS, 2), dtype=np.int16)
    samples[:, 0] = 32767
    samples[:, 1] = -32768
    word, saturated = am.integrate_samples(samples, (1 << 192) - 1, 7)
    assert int(word) == 3221127170
    assert not saturated
    # with shift 6 it is 6442254339 > 2^32-1
    word, saturated = am.integrate_samples(samples, (1 << 192) - 1, 6)
    assert int(word) == 2**32 - 1 and saturated


# Window

def ramp_map(rows, length):
    """P[d][r] = 100*d + r + 1."""
    return np.array([[100 * d + r + 1 for r in range(length)] for d in range(rows)],
                    dtype=np.int64)


def test_edge_window_counts():
    # R = 64, D = 16, Tr = 8, Gr = 2, Td = 2, Gd = 1, CUT (5, 3)
    sums = am.window_sums(ramp_map(16, 64), 8, 2, 2, 1, am.WORD_MAX)
    assert int(sums["nU"][5, 3]) == 1
    assert int(sums["nV"][5, 3]) == 8
    assert int(sums["U"][5, 3]) == 501
    assert int(sums["V"][5, 3]) == 8 * 501 + (6 + 7 + 8 + 9 + 10 + 11 + 12 + 13)
    assert int(sums["A"][5, 3]) == 204 + 304
    assert int(sums["B"][5, 3]) == 704 + 804
    job = job_with(est=am.EST_CA, tr=8, gr=2, td=2, gd=1, range=64, doppler=16)
    z, m, n = am.estimate(job, sums, ramp_map(16, 64))
    assert int(m[5, 3]) == 13 and int(n[5, 3]) == 13
    job.est = am.EST_WCA
    assert int(am.estimate(job, sums)[2][5, 3]) == 64 + 3 - 10


def test_right_edge_and_interior():
    sums = am.window_sums(ramp_map(16, 64), 8, 2, 2, 1, am.WORD_MAX)
    # r = 60: lagging arm 63..70 keeps cell 63 only
    assert int(sums["nV"][0, 60]) == 1 and int(sums["nU"][0, 60]) == 8
    assert int(sums["V"][0, 60]) == 64
    # interior
    assert int(sums["nU"][7, 30]) == 8 and int(sums["nV"][7, 30]) == 8


def test_doppler_wrap():
    sums = am.window_sums(ramp_map(16, 64), 8, 2, 2, 1, am.WORD_MAX)
    # CUT (0, 20): arm A rows 13, 14, arm B rows 2, 3 of column 20
    assert int(sums["A"][0, 20]) == 1321 + 1421
    assert int(sums["B"][0, 20]) == 221 + 321


def test_censored_sums():
    power = np.array([[5, 1, 2, 100, 7, 3, 9]], dtype=np.int64)
    sums = am.window_sums(power, 2, 0, 0, 0, 6)
    assert int(sums["UC"][0, 3]) == 3 and int(sums["nUC"][0, 3]) == 2
    assert int(sums["VC"][0, 3]) == 3 and int(sums["nVC"][0, 3]) == 1


# k'

@pytest.mark.parametrize("k, n, tr, expected", [
    (12, 9, 8, 7), (12, 16, 8, 12), (1, 1, 32, 1), (64, 64, 32, 64), (5, 7, 4, 5),
    (3, 4, 2, 3), (1, 8, 8, 1), (16, 9, 8, 9),
])
def test_os_rank(k, n, tr, expected):
    assert int(am.os_rank(k, n, tr)) == expected


# Estimators on a seven-cell row, Tr = 2, Gr = 0, Td = 0

ROW = np.array([[5, 1, 2, 100, 7, 3, 9]], dtype=np.int64)


def tiny(est, **extra):
    job = job_with(est=est, tr=2, gr=0, td=0, gd=0, range=7, doppler=1, **extra)
    sums = am.window_sums(ROW, 2, 0, 0, 0, job.censor)
    z, m, n = am.estimate(job, sums, ROW)
    return [(int(z[0, r]), int(m[0, r]), int(n[0, r])) for r in range(7)]


def test_ca():
    assert tiny(am.EST_CA)[3] == (13, 4, 4)
    assert tiny(am.EST_CA)[0] == (3, 2, 2)


def test_go():
    out = tiny(am.EST_GO)
    assert out[3] == (10, 2, 4)    # 3*2 < 10*2, lagging half
    assert out[0] == (3, 2, 2)     # leading half is empty
    assert out[1] == (102, 2, 3)   # 5*2 < 102*1, lagging cells 2 and 3


def test_so_edge_rule():
    out = tiny(am.EST_SO)
    assert out[3] == (3, 2, 4)
    assert out[0] == (3, 2, 2)     # shortened leading half skipped
    assert out[1] == (102, 2, 3)   # leading half has one cell of two, skipped
    assert out[6] == (10, 2, 2)    # lagging arm empty


def test_wca():
    out = tiny(am.EST_WCA, wa=1 << 14, wb=1 << 13)
    assert out[3] == (16384 * 3 + 8192 * 10, 4, 64)
    assert out[1] == (16384 * 5 + 8192 * 102, 3, 64 + 1 - 2)


def test_wca_zero_weight_at_edge():
    # a = 1.0, b = 0: at r = 0 the leading half is empty and the lagging one unweighted
    out = tiny(am.EST_WCA, wa=1 << 14, wb=0)
    assert out[0][1] == 0
    assert out[1] == (16384 * 5, 3, 63)


def test_cc():
    out = tiny(am.EST_CC, censor=6)
    assert out[3] == (6, 3, 3)      # 7 is censored
    # r = 5: leading 100, 7 both censored, lagging 9 censored
    assert out[5] == (0, 0, 0)


def test_os_and_cmld():
    assert tiny(am.EST_OS, osk=3)[3] == (3, 1, 4)
    assert tiny(am.EST_CMLD, osk=3)[3] == (6, 3, 4)
    # r = 0: n = 2, k' = ceil(3*2/4) = 2, cells 1 and 2
    assert tiny(am.EST_OS, osk=3)[0] == (2, 1, 2)
    assert tiny(am.EST_CMLD, osk=3)[0] == (3, 2, 2)
    # equal words count separately
    power = np.array([[4, 4, 4, 50, 4, 1, 4]], dtype=np.int64)
    job = job_with(est=am.EST_OS, tr=2, gr=0, td=0, range=7, doppler=1, osk=2)
    z, m, n = am.estimate(job, am.window_sums(power, 2, 0, 0, 0, am.WORD_MAX), power)
    assert int(z[0, 3]) == 4   # sorted 1, 4, 4, 4


# Decision test

def test_decision_boundary():
    # 100*4*2^16 = 26214400, and 26214400 / 13 = 2016492.3
    assert am.test_decision(100, 4, 16, 2016492, 13)
    assert not am.test_decision(100, 4, 16, 2016493, 13)
    assert not am.test_decision(100, 0, 16, 0, 0)
    assert am.test_decision(0, 4, 16, 2**24 - 1, 0)


def test_decision_wide_products():
    # Pooled WCA extremes: CUT 2^34-4, m 320, T 2^24-1, Z near 2^57
    cut = 2**34 - 4
    z = (2**16 - 1) * 4 * 80 * (2**32 - 1)
    left = cut * 320 * 2**30
    right = (2**24 - 1) * z
    assert am.test_decision(cut, 320, 30, 2**24 - 1, z) == (left >= right)
    assert am.test_decision(np.array([cut]), np.array([320]), 30,
                            np.array([2**24 - 1]), np.array([z]))[0] == (left >= right)


# Local maximum

def test_saturated_plateau():
    top = 2**32 - 1
    power = np.array([[1] * 8, [1, 1, top, top, top, top, 1, 1], [1] * 8], dtype=np.int64)
    fused = np.zeros(power.shape, dtype=bool)
    fused[1, 3] = fused[1, 4] = True
    assert am.is_reported(1, 3, power, fused, 1)
    assert not am.is_reported(1, 4, power, fused, 1)
    assert not am.is_reported(1, 2, power, fused, 1)
    assert am.is_reported(1, 4, power, fused, 0)


def test_one_row_ignores_itself():
    power = np.array([[1, 5, 2]], dtype=np.int64)
    fused = np.array([[False, True, False]])
    assert am.is_reported(0, 1, power, fused, 1)
    assert am.neighbours(0, 1, 1, 3) == [(0, 0), (0, 2)]


def test_two_rows_equal_cells():
    power = np.full((2, 8), 1, dtype=np.int64)
    power[0, 4] = power[1, 4] = 9
    fused = np.zeros(power.shape, dtype=bool)
    fused[0, 4] = fused[1, 4] = True
    assert am.is_reported(0, 4, power, fused, 1)
    assert not am.is_reported(1, 4, power, fused, 1)
    assert len(am.neighbours(0, 4, 2, 8)) == 5


def test_wrapped_row_order():
    power = np.full((4, 6), 1, dtype=np.int64)
    power[0, 2] = power[3, 2] = 7
    fused = np.zeros(power.shape, dtype=bool)
    fused[0, 2] = fused[3, 2] = True
    # row 3 follows row 0 in scan order although it is row 0's d-1 neighbour
    assert am.is_reported(0, 2, power, fused, 1)
    assert not am.is_reported(3, 2, power, fused, 1)


def test_greater_neighbour_suppresses_even_if_not_declared():
    power = np.full((3, 5), 1, dtype=np.int64)
    power[1, 2] = 9
    power[2, 3] = 10
    fused = np.zeros(power.shape, dtype=bool)
    fused[1, 2] = True
    assert not am.is_reported(1, 2, power, fused, 1)


# Offsets and SNR

def test_offsets():
    assert am.parabolic_offset(1, 3, 2) == 683      # delta = 1/6
    assert am.parabolic_offset(2, 2, 1) == -2048    # delta = -1/2
    assert am.parabolic_offset(3, 2, 1) == 0        # centre below a neighbour
    assert am.parabolic_offset(1, 1, 1) == 0        # no curvature


def test_snr_zero_cases():
    assert am.snr_code(0, 1, 0, 16) == (0x8000, 1, 1)
    assert am.snr_code(0, 1, 5, 16) == (0x8000, 1, 0)
    assert am.snr_code(5, 1, 0, 16) == (0x7FFF, 0, 1)


def test_snr_values():
    assert am.snr_code(100, 1, 100, 10) == (2560, 0, 0)     # 10 dB
    assert am.snr_code(3, 2, 6, 16) == (1541, 0, 0)         # ratio 4, 6.0206 dB
    assert am.snr_code(1, 1, 100, 1) == ((-5120) & 0xFFFF, 0, 0)


# Config checks

def test_config_good_job():
    job = job_with(looks=2, range=40, doppler=8, tr=8, gr=1, td=1, fuse_k=2,
                   cube_base=[0, 4096], dstride=[30720, 30720], map_base=[0x100000, 0x200000])
    assert am.config_errors(job) == 0


@pytest.mark.parametrize("fields, bits", [
    (dict(looks=0, fuse_k=1), (1 << am.CFGERR_LOOKS) | (1 << am.CFGERR_FUSE)),
    (dict(looks=5, fuse_k=1), 1 << am.CFGERR_LOOKS),
    (dict(range=513), 1 << am.CFGERR_RANGE),
    (dict(doppler=0), (1 << am.CFGERR_DOPPLER) | (1 << am.CFGERR_DSPAN)),
    (dict(tr=33, range=100), 1 << am.CFGERR_WINDOW),
    (dict(gr=5), 1 << am.CFGERR_WINDOW),
    (dict(td=9, doppler=32), 1 << am.CFGERR_WINDOW),
    (dict(range=18), 1 << am.CFGERR_RSPAN),      # 2*(8+1)+1 = 19
    (dict(td=2, gd=2), 1 << am.CFGERR_DSPAN),      # 9 > 8
    (dict(est=9), 1 << am.CFGERR_EST),
    (dict(fuse_k=2), 1 << am.CFGERR_FUSE),
    (dict(fuse_k=0, pooled=1), 0),
    (dict(est=am.EST_OS, osk=17), 1 << am.CFGERR_OSK),
    (dict(est=am.EST_CMLD, osk=0), 1 << am.CFGERR_OSK),
    (dict(cap=4097), 1 << am.CFGERR_CAP),
    (dict(snap_base=16), 1 << am.CFGERR_ALIGN),
    (dict(rstride=[512, 768, 768, 768]), 1 << am.CFGERR_STRIDE),
    (dict(rstride=[768, 100, 100, 100]), 0),       # unused looks are not checked
])
def test_config_errors(fields, bits):
    base = dict(looks=1, range=40, doppler=8, tr=8, gr=1, td=1, gd=0, fuse_k=1,
                dstride=[30720] * 4)
    base.update(fields)
    assert am.config_errors(job_with(**base)) == bits


# Whole job on a five-cell map

def test_small_job_end_to_end():
    job = job_with(looks=1, est=am.EST_CA, range=5, doppler=1, tr=1, gr=0, td=0, gd=0,
                   shift=0, chmask=1, cap=4, cube_base=[0x1000], dstride=[3840],
                   map_base=[0x10000], rec_base=0x20000, snap_base=0x30000, tag=5)
    mem = am.Memory()
    for r, value in enumerate([1, 1, 4, 1, 1]):
        cell = np.zeros((am.CHANNELS, 2), dtype="<i2")
        cell[0, 0] = value
        cell[1, 1] = 7   # channel 1 is masked off
        mem.write(0x1000 + 768 * r, cell.tobytes())
    table = [None] * am.TABLE_ENTRIES
    for n in range(128):
        table[n] = 8 << 16
    result = am.run_job(job, mem, table)

    assert result.status == am.RES_DONE and result.record_count == 1
    assert result.overflow == 0 and result.sat_count == 0
    data, mask = result.writes[0x10000]
    assert data[:20] == bytes([1, 0, 0, 0, 1, 0, 0, 0, 16, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0])
    assert mask == b"\xff" * 20 + b"\x00" * 12
    record = result.records[0x20000]
    words = [int.from_bytes(record[4 * k:4 * k + 4], "little") for k in range(8)]
    # 10*log10(16) = 12.0412 dB, 256 * 12.0412 = 3082.5, rounds to 3083
    assert words == [2, 3083 | 1 << 16 | 1 << 20, 0, 16, 16, 0, 0, 0]
    snap = b"".join(result.writes[0x30000 + 32 * b][0] for b in range(24))
    assert snap == mem.read(0x1000 + 768 * 2, 768)


def test_cap_and_overflow():
    job = job_with(looks=1, est=am.EST_CA, range=5, doppler=1, tr=1, gr=0, td=0,
                   shift=0, chmask=1, cap=1, filter=0, cube_base=[0], dstride=[3840],
                   map_base=[0x10000], rec_base=0x20000, snap_base=0x30000)
    mem = am.Memory()
    for r in range(5):
        cell = np.zeros((am.CHANNELS, 2), dtype="<i2")
        mem.write(768 * r, cell.tobytes())
    table = [0] * am.TABLE_ENTRIES
    result = am.run_job(job, mem, table)
    # every zero cell is declared (0 >= 0), the cap keeps the first
    assert result.record_count == 1 and result.overflow == 1
    assert list(result.records) == [0x20000]


# Threshold closed forms against independent forms

def test_ca_threshold():
    # (1 + T/16)^-16 = 1e-4  gives  T = 16 * (1e-4^(-1/16) - 1)
    exact = 16 * (1e-4 ** (-1 / 16) - 1)
    entries = th.row_entries(job_with(est=am.EST_CA, range=64, tr=8, gr=1, td=0), 1e-4)
    assert entries[16] == math.ceil(exact * 65536)


def test_go_so_general_sums_match_equal_forms():
    for half in (2, 5, 8):
        for multiplier in (3.0, 10.0, 20.0):
            for greatest in (True, False):
                assert th.pfa_two_halves(multiplier, half, half, greatest) == \
                    pytest.approx(th.pfa_go_so_equal(multiplier, half, greatest), rel=1e-9)


def test_go_unequal_halves_by_simulation():
    rng = np.random.default_rng(7)
    first = rng.gamma(5, size=400000) / 5
    second = rng.gamma(8, size=400000) / 8
    simulated = np.mean(np.exp(-6.0 * np.maximum(first, second)))
    assert th.pfa_two_halves(6.0, 5, 8, True) == pytest.approx(simulated, rel=0.02)


def test_os_and_cmld_by_simulation():
    rng = np.random.default_rng(8)
    cells = np.sort(rng.exponential(size=(200000, 16)), axis=1)
    os_sim = np.mean(np.exp(-8.0 * cells[:, 11]))
    assert th.pfa_mix(8.0, th.os_terms(16, 12), 1) == pytest.approx(os_sim, rel=0.03)
    cmld_sim = np.mean(np.exp(-8.0 * cells[:, :12].sum(axis=1) / 12))
    assert th.pfa_mix(8.0, th.cmld_terms(16, 12), 12) == pytest.approx(cmld_sim, rel=0.03)
    # the thesis form for OS, prod (n-i)/(n-i+T)
    product = np.prod([(16 - i) / (16 - i + 8.0) for i in range(12)])
    assert th.pfa_mix(8.0, th.os_terms(16, 12), 1) == pytest.approx(product, rel=1e-12)


def test_pooled_ca_two_looks():
    # CUT_p ~ Gamma(2), Z_p ~ Gamma(32): P = (1+t)^-32 (1 + 32 t/(1+t)), t = T/32
    t = 10.0 / 32
    closed = (1 + t) ** -32 * (1 + 32 * t / (1 + t))
    assert th.pfa_mix(10.0, [(1.0, 32)], 32, 2) == pytest.approx(closed, rel=1e-12)


def test_censored_without_clip_is_ca():
    assert th.pfa_censored(12.0, 16, math.inf) == pytest.approx(th.pfa_ca(12.0, 16), rel=1e-12)
    rng = np.random.default_rng(9)
    # survivors truncated at 2.0: draw by inverse transform
    u = rng.uniform(size=(300000, 8))
    cells = -np.log1p(-u * (1 - math.exp(-2.0)))
    simulated = np.mean(np.exp(-9.0 * cells.mean(axis=1)))
    assert th.pfa_censored(9.0, 8, 2.0) == pytest.approx(simulated, rel=0.02)


# Whole maps against a cell-by-cell implementation written from the rules

def naive_cell(power, d, r, job):
    rows, length = power.shape
    lead = [int(power[d, c]) for c in range(r - job.gr - job.tr, r - job.gr) if 0 <= c < length]
    lag = [int(power[d, c]) for c in range(r + job.gr + 1, r + job.gr + job.tr + 1) if c < length]
    arm_a = [int(power[(d - job.gd - k) % rows, r]) for k in range(1, job.td + 1)]
    arm_b = [int(power[(d + job.gd + k) % rows, r]) for k in range(1, job.td + 1)]
    n1, n2 = len(lead) + job.td, len(lag) + job.td
    h1, h2 = sum(lead) + sum(arm_a), sum(lag) + sum(arm_b)
    est = job.est
    if est == am.EST_CA:
        return h1 + h2, n1 + n2, n1 + n2
    if est in (am.EST_GO, am.EST_SO):
        ok1, ok2 = n1 > 0, n2 > 0
        if est == am.EST_SO:
            ok1 = ok1 and len(lead) == job.tr
            ok2 = ok2 and len(lag) == job.tr
        if ok1 and ok2:
            # compare means as fractions
            first = h1 * n2 >= h2 * n1 if est == am.EST_GO else h1 * n2 <= h2 * n1
            return (h1, n1, n1 + n2) if first else (h2, n2, n1 + n2)
        if ok1:
            return h1, n1, n1 + n2
        if ok2:
            return h2, n2, n1 + n2
        return 0, 0, n1 + n2
    if est == am.EST_WCA:
        used = (job.wa and n1) or (job.wb and n2)
        if not used:
            return 0, 0, 64 + n1 - n2
        return job.wa * h1 + job.wb * h2, n1 + n2, 64 + n1 - n2
    if est == am.EST_CC:
        kept = [v for v in lead + lag + arm_a + arm_b if v <= job.censor]
        return sum(kept), len(kept), len(kept)
    cells = sorted(lead + lag)
    n = len(cells)
    rank = -(-job.osk * n // (2 * job.tr))
    if est == am.EST_OS:
        return cells[rank - 1], 1, n
    return sum(cells[:rank]), rank, n


@pytest.mark.parametrize("seed", range(6))
def test_estimators_against_cell_by_cell(seed):
    rng = np.random.default_rng(seed)
    rows = int(rng.integers(3, 9))
    tr = int(rng.integers(1, 5))
    gr = int(rng.integers(0, 3))
    td = int(rng.integers(0, (rows - 1) // 2 + 1))
    gd = int(rng.integers(0, (rows - 1) // 2 - td + 1))
    length = 2 * (tr + gr) + 1 + int(rng.integers(0, 6))
    power = rng.integers(0, 50, size=(rows, length)).astype(np.int64)
    power[rng.random(power.shape) < 0.1] = 2**32 - 1
    for est in range(7):
        job = job_with(est=est, range=length, doppler=rows, tr=tr, gr=gr, td=td, gd=gd,
                       censor=30, osk=int(rng.integers(1, 2 * tr + 1)),
                       wa=int(rng.integers(0, 3)) * 8192, wb=int(rng.integers(0, 3)) * 8192)
        sums = am.window_sums(power, tr, gr, td, gd, job.censor)
        z, m, n = am.estimate(job, sums, power)
        for d in range(rows):
            for r in range(length):
                want = naive_cell(power, d, r, job)
                assert (int(z[d, r]), int(m[d, r]), int(n[d, r])) == want, (est, d, r)


# Two-dimensional OS and CMLD

def cross_map():
    """R = 16, D = 7 map with the finding-14 windows set at r = 0 and r = 15.

    With Tr = 6, Gr = 0, Td = 2, Gd = 1 the CUT (3, 0) ranks row 3, columns 1
    to 6, and column 0 of rows 0, 1, 5 and 6. The CUT (3, 15) ranks row 3,
    columns 9 to 14, and column 15 of the same rows.
    """
    top = 2**32 - 1
    power = np.full((7, 16), 1000, dtype=np.int64)
    power[3, 1:7] = [10, 60, 30, 50, 20, 40]
    power[[0, 1, 5, 6], 0] = [5, 70, 15, 80]
    power[3, 9:15] = [7, 7, top, 3, 7, top]
    power[[0, 1, 5, 6], 15] = [7, top, 1, top]
    return power


def cross_job(est, osk, **extra):
    return job_with(est=est, osk=osk, range=16, doppler=7, tr=6, gr=0, td=2, gd=1,
                    **extra)


def cross_estimate(est, osk, power=None):
    power = cross_map() if power is None else power
    job = cross_job(est, osk)
    sums = am.window_sums(power, job.tr, job.gr, job.td, job.gd, job.censor)
    z, m, n = am.estimate(job, sums, power)
    return {r: (int(z[3, r]), int(m[3, r]), int(n[3, r])) for r in range(16)}


@pytest.mark.parametrize("est, osk, left, right", [
    # r = 0: union 5 10 15 20 30 40 50 60 70 80, n = 10
    # K = 12: k' = ceil(120/16) = 8, two of them Doppler words at least
    (am.EST_OS2D, 12, (60, 1, 10), (2**32 - 1, 1, 10)),
    (am.EST_CMLD2D, 12, (230, 8, 10), (32 + 2 * (2**32 - 1), 8, 10)),
    # K = 14: k' = ceil(140/16) = 9
    (am.EST_OS2D, 14, (70, 1, 10), (2**32 - 1, 1, 10)),
    (am.EST_CMLD2D, 14, (300, 9, 10), (32 + 3 * (2**32 - 1), 9, 10)),
])
def test_os2d_range_edges(est, osk, left, right):
    # r = 15: union 1 3 7 7 7 7 and four saturated words, so ranks 7 to 10
    # are all 2^32-1
    out = cross_estimate(est, osk)
    assert out[0] == left
    assert out[15] == right


def test_os2d_edge_decision():
    # Z = 60, m = 1 at (3, 0) with T = 10.0: CUT*2^16 >= 10*2^16*60
    power = cross_map()
    table = [0x0A0000] * am.TABLE_ENTRIES
    job = cross_job(am.EST_OS2D, 12)
    for cut, declared in ((600, True), (599, False)):
        power[3, 0] = cut
        decisions = am.decide(job, power[None], table)
        assert bool(decisions.looks[0]["decided"][3, 0]) is declared
        assert bool(decisions.fused[3, 0]) is declared


def test_os2d_specification_example():
    # The range-edge example of the specification: R = 64, D = 16, CUT (8, 0)
    power = np.full((16, 64), 1000, dtype=np.int64)
    power[8, 2:8] = [20, 5, 40, 12, 31, 9]
    power[[5, 6, 10, 11], 0] = [16, 50, 7, 15]
    fields = dict(range=64, doppler=16, tr=6, gr=1, td=2, gd=1)
    sums = am.window_sums(power, 6, 1, 2, 1, am.WORD_MAX)
    for est, osk, want in ((am.EST_OS2D, 12, (31, 1, 10)), (am.EST_CMLD2D, 12, (115, 8, 10)),
                           (am.EST_OS2D, 14, (40, 1, 10))):
        z, m, n = am.estimate(job_with(est=est, osk=osk, **fields), sums, power)
        assert (int(z[8, 0]), int(m[8, 0]), int(n[8, 0])) == want


def test_os2d_interior():
    # CUT (3, 8): row 3 columns 2..7 and 9..14, column 8 of rows 0, 1, 5, 6
    power = cross_map()
    power[[0, 1, 5, 6], 8] = [4, 900, 2**32 - 1, 0]
    words = sorted([60, 30, 50, 20, 40, 1000, 7, 7, 2**32 - 1, 3, 7, 2**32 - 1,
                    4, 900, 2**32 - 1, 0])
    for osk in (1, 12, 16):
        assert cross_estimate(am.EST_OS2D, osk, power)[8] == (words[osk - 1], 1, 16)
        assert cross_estimate(am.EST_CMLD2D, osk, power)[8] == (sum(words[:osk]), osk, 16)
    # K = 1 is the smallest word, a zero
    assert cross_estimate(am.EST_OS2D, 1, power)[8][0] == 0


def naive_os2d(power, d, r, job):
    """The rule read directly: sort the words of all four arms, take rank k'."""
    rows, length = power.shape
    words = [int(power[d, c]) for c in range(r - job.gr - job.tr, r - job.gr) if c >= 0]
    words += [int(power[d, c]) for c in range(r + job.gr + 1, r + job.gr + job.tr + 1)
              if c < length]
    words += [int(power[(d - job.gd - k) % rows, r]) for k in range(1, job.td + 1)]
    words += [int(power[(d + job.gd + k) % rows, r]) for k in range(1, job.td + 1)]
    words.sort()
    n = len(words)
    rank = -(-job.osk * n // (2 * job.tr + 2 * job.td))
    if job.est == am.EST_OS2D:
        return words[rank - 1], 1, n
    return sum(words[:rank]), rank, n


@pytest.mark.parametrize("seed", range(8))
def test_os2d_against_sorted_union(seed):
    rng = np.random.default_rng(100 + seed)
    rows = int(rng.integers(3, 20))
    tr = int(rng.integers(1, 7))
    gr = int(rng.integers(0, 3))
    td = int(rng.integers(0, min(8, (rows - 1) // 2) + 1))
    gd = int(rng.integers(0, min(3, (rows - 1) // 2 - td) + 1))
    length = 2 * (tr + gr) + 1 + int(rng.integers(0, 6))
    # few levels, so that ties are common, and some saturated words
    power = rng.integers(0, 12, size=(rows, length)).astype(np.int64)
    power[rng.random(power.shape) < 0.15] = 2**32 - 1
    for est in (am.EST_OS2D, am.EST_CMLD2D):
        for osk in sorted({1, 2 * tr + 2 * td, int(rng.integers(1, 2 * tr + 2 * td + 1))}):
            job = job_with(est=est, range=length, doppler=rows, tr=tr, gr=gr, td=td,
                           gd=gd, osk=osk)
            assert am.config_errors(job) == 0
            sums = am.window_sums(power, tr, gr, td, gd, job.censor)
            z, m, n = am.estimate(job, sums, power)
            for d in range(rows):
                for r in range(length):
                    want = naive_os2d(power, d, r, job)
                    assert (int(z[d, r]), int(m[d, r]), int(n[d, r])) == want, \
                        (est, osk, d, r)


@pytest.mark.parametrize("seed", range(4))
def test_os2d_without_doppler_is_os(seed):
    rng = np.random.default_rng(200 + seed)
    tr = int(rng.integers(1, 9))
    gr = int(rng.integers(0, 3))
    rows, length = 6, 2 * (tr + gr) + 1 + int(rng.integers(0, 20))
    power = (rng.exponential(1024.0, size=(2, rows, length))).astype(np.int64)
    power[0, rng.random((rows, length)) < 0.05] = 2**32 - 1
    table = [int(v) for v in rng.integers(0, 20 << 16, size=am.TABLE_ENTRIES)]
    for one, two in ((am.EST_OS, am.EST_OS2D), (am.EST_CMLD, am.EST_CMLD2D)):
        for pooled in (0, 1):
            fields = dict(looks=2, fuse_k=1, pooled=pooled, range=length, doppler=rows,
                          tr=tr, gr=gr, td=0, gd=int(rng.integers(0, 3)),
                          osk=int(rng.integers(1, 2 * tr + 1)), filter=1)
            plain = am.decide(job_with(est=one, **fields), power, table)
            cross = am.decide(job_with(est=two, **fields), power, table)
            for key in ("z", "m", "n", "decided"):
                for look in range(2):
                    assert np.array_equal(plain.looks[look][key], cross.looks[look][key])
            assert np.array_equal(plain.fused, cross.fused)
            if pooled:
                for key in ("z", "m", "n", "spatial"):
                    assert np.array_equal(plain.pooled[key], cross.pooled[key])


def test_cmld2d_with_k_equal_n_is_ca():
    # k' = ceil(N*n/N) = n, so the sum of every word of the cross, edges included
    rng = np.random.default_rng(300)
    power = rng.integers(0, 2**32, size=(9, 30)).astype(np.int64)
    fields = dict(range=30, doppler=9, tr=5, gr=2, td=3, gd=1)
    sums = am.window_sums(power, 5, 2, 3, 1, am.WORD_MAX)
    ca = am.estimate(job_with(est=am.EST_CA, **fields), sums, power)
    cmld = am.estimate(job_with(est=am.EST_CMLD2D, osk=16, **fields), sums, power)
    for want, got in zip(ca, cmld):
        assert np.array_equal(want, got)


def test_os2d_pooled_and_fusion():
    # Two looks of the cross map, the second scaled by 3, at (3, 0) with K = 12:
    # Z = 60 and 180, n = 10 each. Pooled: m_p = 2, n_p = 20, Z_p = 240.
    power = np.stack([cross_map(), 3 * cross_map()])
    power[:, 3, 0] = [700, 500]
    table = [0] * am.TABLE_ENTRIES
    table[10] = 0x0A0000       # 10.0 for the per-look tests
    table[512 + 20] = 0x060000  # 6.0 in pooled region 1
    job = cross_job(am.EST_OS2D, 12, looks=2, pooled=1, fuse_k=0, pregion=1)
    job.range, job.doppler = 16, 7
    out = am.decide(job, power, table)
    assert [int(out.looks[k]["z"][3, 0]) for k in range(2)] == [60, 180]
    # per look: 700 >= 600 declares, 500 < 1800 does not (MASK 1)
    assert [bool(out.looks[k]["decided"][3, 0]) for k in range(2)] == [True, False]
    assert (int(out.pooled["z"][3, 0]), int(out.pooled["m"][3, 0]),
            int(out.pooled["n"][3, 0])) == (240, 2, 20)
    # pooled: 1200*2 >= 6*240 = 1440
    assert bool(out.fused[3, 0])
    # two-of-two without pooling fails on look 1
    job.pooled, job.fuse_k = 0, 2
    assert not am.decide(job, power, table).fused[3, 0]


@pytest.mark.parametrize("fields, bits", [
    (dict(est=7, osk=0), 1 << am.CFGERR_OSK),
    (dict(est=8, osk=0), 1 << am.CFGERR_OSK),
    (dict(est="OS2D", osk=1), 0),
    (dict(est="OS2D", osk=20), 0),             # 2*8 + 2*2 = 20
    (dict(est="CMLD2D", osk=20), 0),
    (dict(est="OS2D", osk=21), 1 << am.CFGERR_OSK),
    (dict(est="CMLD2D", osk=21), 1 << am.CFGERR_OSK),
    (dict(est="OS", osk=17), 1 << am.CFGERR_OSK),  # OS keeps K <= 2*Tr
    (dict(est="CMLD2D", osk=17, td=0), 1 << am.CFGERR_OSK),
    (dict(est=9, osk=0), 1 << am.CFGERR_EST),
    (dict(est=12, osk=5), 1 << am.CFGERR_EST),
    (dict(est=15, osk=0), 1 << am.CFGERR_EST),
    (dict(est=8, osk=34, td=9, doppler=32),      # OSK uses the raw Td, N = 34
     1 << am.CFGERR_WINDOW),
    (dict(est=8, osk=35, td=9, doppler=32),
     (1 << am.CFGERR_WINDOW) | (1 << am.CFGERR_OSK)),
])
def test_os2d_config_errors(fields, bits):
    base = dict(looks=1, range=40, doppler=8, tr=8, gr=1, td=2, gd=0, fuse_k=1,
                dstride=[30720] * 4)
    base.update(fields)
    assert am.config_errors(job_with(**base)) == bits


def test_os2d_register_field():
    # LOOKS = 1, FUSE_K = 1 and FILTER = 1 around EST in bits [7:4]
    for est, ctrl in (("OS2D", 0x1171), ("CMLD2D", 0x1181), (15, 0x11F1), ("CMLD", 0x1161)):
        writes = dict(job_with(est=est, looks=1, fuse_k=1, filter=1).register_writes())
        assert writes[am.REG_JOB_CTRL] == ctrl


def test_os2d_thresholds_follow_the_cross():
    # Tr = 4, Gr = 1: r = 0 and 1 keep 4 range words, r = 2 to 4 keep 5 to 7,
    # so n runs from 4+8 = 12 to the interior 16. Each entry is the smallest
    # code whose OS product over n cells at rank k' meets the design rate.
    job = job_with(est=am.EST_OS2D, range=64, tr=4, gr=1, td=4, gd=1, osk=12)
    entries = th.row_entries(job, 1e-4)
    assert sorted(entries) == [12, 13, 14, 15, 16]
    for n, entry in entries.items():
        rank = -(-12 * n // 16)
        t = entry / 65536.0
        product = np.prod([(n - i) / (n - i + t) for i in range(rank)])
        assert product <= 1e-4
        t = (entry - 1) / 65536.0
        assert np.prod([(n - i) / (n - i + t) for i in range(rank)]) > 1e-4


# Clutter map

UNIT = 1 << 32


@pytest.mark.parametrize("level, cut, shift, expected", [
    (0, 5, 3, 2684354560),                                # 5*2^32/8
    (0, 2**32 - 1, 1, 9223372034707292160),               # (2^32-1)*2^31
    (2**64 - 1, 0, 1, 9223372036854775807),               # -(2^63-0.5) floors to -2^63
    (2**64 - 1, 0, 8, 18374686479671623679),              # 2^64-1-2^56
    (2**64 - 1, 2**32 - 1, 1, 18446744071562067967),      # 2^64-1-2^31
    (7, 0, 2, 5),                                         # -7/4 floors to -2, not -1
    (10 * UNIT + 1, 10, 1, 10 * UNIT),                    # -1/2 floors to -1
    (5, 0, 8, 4),                                         # -5/256 floors to -1
    (1, 1, 8, 16777216),                                  # (2^32-1)/256 floors to 2^24-1
    (3 * UNIT, 3, 5, 3 * UNIT),                           # no change
])
def test_clutter_update_points(level, cut, shift, expected):
    assert int(am.clutter_update(cut, level, shift)) == expected
    row = am.clutter_update(np.array([cut, 0]), np.array([level, 0], dtype=np.uint64), shift)
    assert [int(v) for v in row] == [expected, 0]


def test_clutter_update_against_python_integers():
    rng = np.random.default_rng(11)
    cuts = [int(v) for v in rng.integers(0, 2**32, size=400)] + [0, 2**32 - 1] * 4
    levels = [int(v) << 1 | int(b) for v, b in zip(rng.integers(0, 2**63, size=len(cuts)),
                                                   rng.integers(0, 2, size=len(cuts)))]
    levels[-4:] = [0, 2**64 - 1, 2**64 - 1, 0]
    for shift in range(1, 9):
        got = am.clutter_update(np.array(cuts), np.array(levels, dtype=np.uint64), shift)
        for cut, level, value in zip(cuts, levels, got):
            want = level + ((cut << 32) - level) // (1 << shift)
            assert int(value) == want
            assert min(level, cut << 32) <= want <= max(level, cut << 32)


def test_clutter_init():
    got = am.clutter_init(np.array([0, 1, 2**32 - 1]))
    assert [int(v) for v in got] == [0, 4294967296, 18446744069414584320]


@pytest.mark.parametrize("cut, level, tc, expected", [
    (0, 2**64 - 1, 0, True),              # Tc = 0 passes every cell
    (0, 0, 0, True),
    (256, UNIT, 0xFFFFFF, True),          # 256*2^32 >= (2^24-1)*2^16
    (255, UNIT, 0xFFFFFF, False),
    (2**32 - 1, 2**64 - 1, 0xFFFFFF, False),
    (0, 0xFFFF, 0xFFFFFF, True),          # floor(C/2^16) = 0
    (3, 1 << 30, 0xC0000, True),          # 3 = 12.0 * 0.25, equal
    (3, (1 << 30) + 0xFFFF, 0xC0000, True),
    (3, (1 << 30) + 0x10000, 0xC0000, False),
    (15, 15 * UNIT + 0xFFFF, 0x10000, True),
    (15, 15 * UNIT + 0x10000, 0x10000, False),
    (1 << 16, 2**64 - 1, 1, True),        # 2^48 >= 2^48-1
    ((1 << 16) - 1, 2**64 - 1, 1, False),
])
def test_clutter_test_points(cut, level, tc, expected):
    assert bool(am.clutter_test(cut, level, tc)) is expected
    pair = am.clutter_test(np.array([cut, cut]), np.array([level, level], dtype=np.uint64), tc)
    assert list(pair) == [expected, expected]


@pytest.mark.parametrize("cuts, levels, tc, expected", [
    ([1, 2], [UNIT + 0xFFFF, 2 * UNIT + 0xFFFF], 0x10000, True),     # 3 >= 3
    ([1, 2], [UNIT, 2 * UNIT + 0x10000], 0x10000, False),
    ([2**32 - 1] * 2, [2**64 - 1] * 2, 0xFFFFFF, False),
    ([2**32 - 1] * 2, [2**64 - 1] * 2, 1, True),
    # both sides equal at 4*(2^32-1)*2^32, above 2^65
    ([2**32 - 1] * 4, [(2**32 - 1) * UNIT + 0xFFFF] * 4, 0x10000, True),
    ([2**32 - 1] * 4, [2**64 - 1] * 4, 0x10000, False),
    ([0, 0], [2**64 - 1] * 2, 0, True),
])
def test_pooled_clutter_test_points(cuts, levels, tc, expected):
    got = am.pooled_clutter_test(np.array(cuts).reshape(-1, 1),
                                 np.array(levels, dtype=np.uint64).reshape(-1, 1), tc)
    assert list(got) == [expected]


@pytest.mark.parametrize("fields, bits", [
    (dict(cmode=4, cshift=1), 0),
    (dict(cmode=5), 1 << am.CFGERR_CMODE),
    (dict(cmode=7, cshift=0, cin=[16, 0, 0, 0], cout=[16, 0, 0, 0]), 1 << am.CFGERR_CMODE),
    (dict(cmode="learn", cshift=0), 1 << am.CFGERR_CSHIFT),
    (dict(cmode="DETECT", cshift=8), 0),
    (dict(cmode="Alone", cshift=9), 1 << am.CFGERR_CSHIFT),
    (dict(cmode="init", cshift=0), 0),
    (dict(cmode="off", cshift=15), 0),
    (dict(cmode="init", cshift=1, cout=[16, 0, 0, 0]), 1 << am.CFGERR_CALIGN),
    (dict(cmode="init", cshift=1, cin=[16, 0, 0, 0]), 0),
    (dict(cmode="learn", cshift=1, cin=[16, 0, 0, 0]), 1 << am.CFGERR_CALIGN),
    (dict(cmode="learn", cshift=1, cin=[0x10_0000_0020, 0, 0, 0], cout=[2**40 - 32, 0, 0, 0]), 0),
    (dict(cmode="off", cin=[16, 0, 0, 0], cout=[8, 0, 0, 0]), 0),
    (dict(cmode="detect", cshift=1, cout=[0, 48, 0, 0]), 0),        # look 1 unused
    (dict(looks=2, cmode="alone", cshift=2, cout=[0, 0x100000010, 0, 0]), 1 << am.CFGERR_CALIGN),
    (dict(cmode="learn", cshift=0, cin=[8, 0, 0, 0]),
     (1 << am.CFGERR_CSHIFT) | (1 << am.CFGERR_CALIGN)),
])
def test_clutter_config_errors(fields, bits):
    base = dict(looks=1, range=40, doppler=8, tr=8, gr=1, td=1, gd=0, fuse_k=1,
                dstride=[30720] * 4)
    base.update(fields)
    assert am.config_errors(job_with(**base)) == bits


def test_clutter_registers():
    job = job_with(cmode="Detect", cshift=5, tc=0x123456,
                   cin=[0x12_3456_7800, 0x20], cout=["0xAB_0000_0040", 0, 0, 0x40])
    writes = dict(job.register_writes())
    assert job.cmode == am.CMODE_DETECT and job.cin[3] == 0 and job.cout[0] == 0xAB00000040
    assert writes[0x138] == 0x503 and writes[0x13C] == 0x123456
    assert [writes[0x200 + 4 * k] for k in range(4)] == [0x34567800, 0x12, 0x40, 0xAB]
    assert [writes[0x210 + 4 * k] for k in range(4)] == [0x20, 0, 0, 0]
    assert [writes[0x230 + 4 * k] for k in range(4)] == [0, 0, 0x40, 0]
    assert all(a in writes for a in range(0x200, 0x240, 4))
    assert am.ID_VALUE == 0x414E4D05


def test_clutter_runs():
    # R = 130: chunks of 64, 64 and 2 words, that is 16, 16 and 1 beats
    job = job_with(looks=2, range=130, doppler=2)
    runs = am.clutter_runs(job, [0x1000, 0x80000])
    assert runs[:6] == [(0x1000, 16), (0x80000, 16), (0x1200, 16), (0x80200, 16),
                        (0x1400, 1), (0x80400, 1)]
    assert runs[6] == (0x2000, 16) and len(runs) == 12


@pytest.mark.parametrize("length, last_words", [(4, 4), (5, 1), (6, 2), (7, 3), (8, 4)])
def test_clutter_write_strobes(length, last_words):
    job = job_with(looks=1, range=length, doppler=2, cout=[0x5000])
    levels = np.arange(1, 2 * length + 1, dtype=np.uint64).reshape(1, 2, length) + np.uint64(2**63)
    beats = am.clutter_writes(job, levels)
    rows = (length + 3) // 4
    assert [addr for addr, _, _ in beats] == \
        [0x5000 + 32 * b for b in range(rows)] + [0x6000 + 32 * b for b in range(rows)]
    for addr, data, mask in beats:
        row, beat = (addr - 0x5000) // 4096, (addr % 4096) // 32
        words = last_words if beat == rows - 1 else 4
        assert mask == b"\xff" * (8 * words) + b"\x00" * (32 - 8 * words)
        for k in range(words):
            value = 2**63 + 1 + row * length + 4 * beat + k
            assert data[8 * k:8 * k + 8] == value.to_bytes(8, "little")


def two_look_cube(mem, values):
    """Cells r of look l at 0x1000 + 0x2000*l + 768*r with channel 0 = (I, Q)."""
    for look, (i, q) in enumerate(values):
        for r in range(6):
            cell = np.zeros((am.CHANNELS, 2), dtype="<i2")
            cell[0] = (i, q)
            mem.write(0x1000 + 0x2000 * look + 768 * r, cell.tobytes())


def words_to_bytes(words):
    return b"".join(int(w).to_bytes(8, "little") for w in words)


def test_pooled_detect_with_zero_pooled_region():
    # Two looks, CUT 10 (3^2+1^2) and 20 (4^2+2^2) everywhere, T = 0 everywhere,
    # so every spatial test passes and only the clutter tests decide.
    fields = dict(looks=2, est=am.EST_CA, pooled=1, fuse_k=0, range=6, doppler=1,
                  tr=1, gr=0, td=0, gd=0, filter=0, chmask=1, shift=0, cap=8,
                  cube_base=[0x1000, 0x3000], dstride=[4608, 4608],
                  map_base=[0x10000, 0x11000], rec_base=0x20000, snap_base=0x30000,
                  cmode="detect", cshift=1, tc=0x10000,
                  cin=[0x40000, 0x50000], cout=[0x60000, 0x70000])
    mem = am.Memory()
    two_look_cube(mem, [(3, 1), (4, 2)])
    filler = 0x1111111111111111
    look0 = [0, 15 * UNIT + 0xFFFF, 15 * UNIT, 40 * UNIT, 5 * UNIT, 2**64 - 1, filler, filler]
    look1 = [0, 15 * UNIT, 15 * UNIT + 0x10000, 0, 25 * UNIT, 0, filler, filler]
    mem.write(0x40000, words_to_bytes(look0))
    mem.write(0x50000, words_to_bytes(look1))
    table = [0] * am.TABLE_ENTRIES

    result = am.run_job(job_with(**fields), mem, table)
    assert result.status == am.RES_DONE
    # pooled: 30 against 0, 30, 30+2^-16, 40, 30, 2^32-2^-16 units
    assert [det["r"] for det in result.detections] == [0, 1, 4]
    assert [det["mask"] for det in result.detections] == [3, 2, 1]
    assert [det["npart"] for det in result.detections] == [2, 2, 2]
    masks = [bool(v) for v in result.decisions.looks[0]["decided"][0]], \
        [bool(v) for v in result.decisions.looks[1]["decided"][0]]
    assert masks == ([True, False, False, False, True, False],
                     [True, True, True, True, False, True])
    record = result.records[0x20020]
    assert int.from_bytes(record[4:8], "little") >> 16 & 0xF == 2

    # s = 1: C + floor((CUT*2^32 - C)/2)
    want0 = [5 * UNIT, 25 * 2**31 + 0x7FFF, 25 * 2**31, 25 * UNIT, 15 * 2**31,
             2**63 + 5 * UNIT - 1]
    want1 = [10 * UNIT, 35 * 2**31, 35 * 2**31 + 2**15, 10 * UNIT, 45 * 2**31, 10 * UNIT]
    assert [int(v) for v in result.clutter[0, 0]] == want0
    assert [int(v) for v in result.clutter[1, 0]] == want1
    half = b"\xff" * 16 + b"\x00" * 16
    for base, want in ((0x60000, want0), (0x70000, want1)):
        assert result.writes[base] == (words_to_bytes(want[:4]), b"\xff" * 32)
        assert result.writes[base + 32] == (words_to_bytes(want[4:]) + bytes(16), half)
        assert [a for a in result.writes if base <= a < base + 4096] == [base, base + 32]

    # The same frame with the map off declares all six cells
    fields["cmode"] = "off"
    plain = am.run_job(job_with(**fields), mem, table)
    assert plain.record_count == 6 and plain.clutter is None
    assert not any(0x60000 <= a < 0x80000 for a in plain.writes)


def clutter_pair():
    """Maps and levels of the two-look frame above, for decide."""
    maps = np.array([[[10] * 6], [[20] * 6]], dtype=np.int64)
    levels = np.array([[[0, 15 * UNIT + 0xFFFF, 15 * UNIT, 40 * UNIT, 5 * UNIT, 2**64 - 1]],
                       [[0, 15 * UNIT, 15 * UNIT + 0x10000, 0, 25 * UNIT, 0]]], dtype=np.uint64)
    return maps, levels


@pytest.mark.parametrize("cmode, pooled, fuse_k, entry, expected", [
    ("alone", 1, 0, am.TENTRY_MAX, [1, 1, 0, 0, 1, 0]),   # pooled clutter test alone
    ("detect", 1, 0, am.TENTRY_MAX, [0] * 6),             # pooled spatial test fails
    ("alone", 0, 2, am.TENTRY_MAX, [1, 0, 0, 0, 0, 0]),   # both looks' clutter tests
    ("alone", 0, 1, am.TENTRY_MAX, [1] * 6),
    ("detect", 0, 1, 0, [1] * 6),
    ("detect", 0, 2, 0, [1, 0, 0, 0, 0, 0]),
    ("detect", 0, 1, am.TENTRY_MAX, [0] * 6),
    ("learn", 0, 2, am.TENTRY_MAX, [0] * 6),              # spatial only
    ("learn", 0, 2, 0, [1] * 6),
])
def test_fusion_with_clutter(cmode, pooled, fuse_k, entry, expected):
    maps, levels = clutter_pair()
    job = job_with(looks=2, est=am.EST_CA, pooled=pooled, fuse_k=fuse_k, range=6, doppler=1,
                   tr=1, gr=0, td=0, gd=0, cmode=cmode, cshift=1, tc=0x10000)
    decisions = am.decide(job, maps, [entry] * am.TABLE_ENTRIES, levels)
    assert [int(v) for v in decisions.fused[0]] == expected


def test_alone_declares_with_every_cell_censored():
    power = np.full((1, 1, 5), 100, dtype=np.int64)
    levels = np.array([[[0, 100 * UNIT, 100 * UNIT + 0x10000, 50 * UNIT, 2**64 - 1]]],
                      dtype=np.uint64)
    table = [0] * am.TABLE_ENTRIES
    fields = dict(looks=1, est=am.EST_CC, censor=50, fuse_k=1, range=5, doppler=1,
                  tr=1, gr=0, td=0, gd=0, cshift=3, tc=0x10000)
    alone = am.decide(job_with(cmode="alone", **fields), power, table, levels)
    assert [int(v) for v in alone.looks[0]["m"][0]] == [0] * 5
    assert [bool(v) for v in alone.fused[0]] == [True, True, False, True, False]
    fields_out, _ = am.detection_record(job_with(cmode="alone", **fields), alone, 0, 0)
    assert (fields_out["mask"], fields_out["npart"], fields_out["snr"]) == (1, 1, 0)
    for cmode in ("detect", "off"):
        other = am.decide(job_with(cmode=cmode, **fields), power, table, levels)
        assert not other.fused.any()


def test_init_and_learn_write_every_cell():
    fields = dict(looks=2, est=am.EST_CA, fuse_k=1, range=6, doppler=1, tr=1, gr=0,
                  td=0, gd=0, filter=0, chmask=1, shift=0, cap=8,
                  cube_base=[0x1000, 0x3000], dstride=[4608, 4608],
                  map_base=[0x10000, 0x11000], rec_base=0x20000, snap_base=0x30000,
                  cshift=1, cin=[0x40000, 0x50000], cout=[0x40000, 0x70000])
    mem = am.Memory()
    two_look_cube(mem, [(3, 1), (4, 2)])
    table = [am.TENTRY_MAX] * am.TABLE_ENTRIES

    # Init reads nothing, so a misaligned input base is not checked
    init = am.run_job(job_with(cmode="init", **dict(fields, cin=[16, 16, 0, 0])), mem, table)
    assert init.status == am.RES_DONE
    assert [int(v) for v in init.clutter[0, 0]] == [10 * UNIT] * 6
    assert init.writes[0x70020] == (words_to_bytes([20 * UNIT] * 2) + bytes(16),
                                    b"\xff" * 16 + b"\x00" * 16)

    # Learn on unwritten memory reads 0xA5 bytes, and the map is updated in place
    fill = 0xA5A5A5A5A5A5A5A5
    learn = am.run_job(job_with(cmode="learn", **fields), mem, table)
    # the difference is -0xA5A5A59BA5A5A5A5, odd, so the level falls by 0x52D2D2CDD2D2D2D3
    low = 0x52D2D2D7D2D2D2D2
    assert low == fill + ((10 << 32) - fill) // 2
    assert [int(v) for v in learn.clutter[0, 0]] == [low] * 6
    assert learn.writes[0x40000][0] == words_to_bytes([low] * 4)
    assert learn.record_count == 0
    assert [bool(v) for v in learn.decisions.looks[0]["decided"][0]] == [False] * 6


def test_clutter_product_against_simulation():
    # An exponentially weighted average of unit exponentials, w = 1/2, T = 6
    rng = np.random.default_rng(12)
    weights = 0.5 * 0.5 ** np.arange(40)
    level = rng.exponential(size=(200000, 40)) @ weights
    simulated = np.mean(np.exp(-6.0 * level))
    assert th.pfa_clutter_map(6.0, 1) == pytest.approx(simulated, rel=0.02)
    # with w -> 0 the map is the mean itself, so the rate tends to exp(-T)
    assert th.pfa_clutter_map(9.0, 16) == pytest.approx(math.exp(-9.0), rel=1e-3)
    assert th.pfa_clutter_map(0.0, 3) == 1.0


def test_clutter_entry_meets_design_rate():
    for shift in (3, 5):
        code = th.clutter_entry(1e-4, shift)
        assert th.pfa_clutter_map(code / 65536.0, shift) <= 1e-4
        assert th.pfa_clutter_map((code - 1) / 65536.0, shift) > 1e-4


def test_masked_write_keeps_unstrobed_bytes():
    mem = am.Memory()
    mem.write_masked(0x40, bytes(range(32)), b"\xff" * 16 + b"\x00" * 16)
    assert mem.read(0x40, 32) == bytes(range(16)) + b"\xa5" * 16


# Interference detection and blanking

def column_maps():
    """Two looks, D = 2, R = 4. With Pc = 60, F = [20, 110, 16, 60] and [6, 8, 10, 12]."""
    return np.array([[[10, 50, 7, 0], [10, 80, 9, 100]],
                     [[1, 2, 3, 4], [5, 6, 7, 8]]], dtype=np.int64)


def blank_job(**fields):
    base = dict(looks=2, range=4, doppler=2, tr=1, gr=0, td=0, gd=0, fuse_k=1, pc=60)
    base.update(fields)
    return job_with(**base)


def test_column_sums_clip():
    sums = am.column_sums(column_maps(), 60)
    assert sums.tolist() == [[20, 110, 16, 60], [6, 8, 10, 12]]
    assert am.column_sums(column_maps(), 0xFFFFFFFF).tolist() == [[20, 130, 16, 100],
                                                                  [6, 8, 10, 12]]


def test_absolute_flags():
    # Ti = 1.5, D = 2: look 0 needs F >= 1.5*20*2 = 60, look 1 F >= 1.5*4*2 = 12
    job = blank_job(imode="Absolute", ti=0x18000, nf=[20, 4])
    flags = am.blank_flags(job, column_maps())
    assert flags.tolist() == [[False, True, False, True], [False, False, False, True]]
    # one less on the floor of look 1 and its column 2 (F = 10 >= 1.5*3*2) joins
    job.nf = [20, 3, 0, 0]
    assert am.blank_flags(job, column_maps())[1].tolist() == [False, False, True, True]


def test_cross_flags():
    # Ti = 2.0: look 0 against 2*F1 = [12, 16, 20, 24], look 1 against 2*F0
    job = blank_job(imode="cross", ti="0x20000")
    flags = am.blank_flags(job, column_maps())
    assert flags.tolist() == [[True, True, False, True], [False] * 4]
    # a third look that is low in column 1 sets the minimum there for both others
    maps = np.concatenate([column_maps(), [[[3, 0, 50, 50], [3, 1, 50, 50]]]])
    job = blank_job(looks=3, imode="CROSS", ti=0x20000)
    flags = am.blank_flags(job, maps)
    # F2 = [6, 1, 60, 60]: look 0 min [6, 1, 10, 12], look 1 min [6, 1, 16, 60],
    # look 2 min [6, 8, 10, 12]
    assert flags.tolist() == [[True, True, False, True], [False, True, False, False],
                              [False, False, True, True]]


def test_ti_zero_blanks_everything():
    for imode, nf in (("absolute", [2**32 - 1] * 4), ("cross", [0] * 4)):
        job = blank_job(imode=imode, ti=0, nf=nf)
        assert am.blank_flags(job, np.zeros((2, 2, 4), dtype=np.int64)).all()
    assert am.blank_flags(blank_job(imode="off"), column_maps()) is None


def test_absolute_products_are_exact():
    # D = 256 saturated words: F*2^16 = 256*(2^32-1)*2^16. Against Ti*Nf*D
    # with Nf = 2^32-1 that is blanked for Ti = 1.0 exactly and not one step above.
    maps = np.full((1, 256, 1), 2**32 - 1, dtype=np.int64)
    job = job_with(looks=1, range=1, doppler=256, imode=1, ti=0x10000, nf=[2**32 - 1])
    assert am.blank_flags(job, maps).tolist() == [[True]]
    job.ti = 0x10001
    assert am.blank_flags(job, maps).tolist() == [[False]]
    job.ti, job.pc = 0xFFFFFF, 2**32 - 1
    maps2 = np.concatenate([maps, maps])
    job2 = job_with(looks=2, range=1, doppler=256, imode=2, ti=0x10000)
    assert am.blank_flags(job2, maps2).tolist() == [[True], [True]]
    job2.ti = 0x10001
    assert am.blank_flags(job2, maps2).tolist() == [[False], [False]]


def test_blank_registers():
    job = job_with(imode="Cross", ti="0xABCDEF", pc=0x12345678, nf=[1, "0x22"],
                   mask_base=0x12_3456_7840)
    writes = dict(job.register_writes())
    assert job.nf == [1, 0x22, 0, 0]
    assert writes[0x158] == 2 and writes[0x15C] == 0xABCDEF
    assert writes[0x160] == 0x12345678
    assert (writes[0x164], writes[0x168]) == (0x34567840, 0x12)
    assert [writes[0x180 + 0x20 * k + 0x18] for k in range(4)] == [1, 0x22, 0, 0]
    assert job_with().pc == 0xFFFFFFFF
    assert dict(job_with().register_writes())[0x160] == 0xFFFFFFFF
    assert dict(job_with(imode="OFF").register_writes())[0x158] == 0


@pytest.mark.parametrize("fields, bits", [
    (dict(imode=1), 0),
    (dict(imode=3), 1 << 15),
    (dict(imode=3, mask_base=32), (1 << 15) | (1 << 18)),
    (dict(imode=2), 1 << 16),
    (dict(imode=2, looks=2, fuse_k=2), 0),
    (dict(imode=2, looks=0, fuse_k=0, pooled=1), (1 << 0) | (1 << 16)),
    (dict(imode=1, est="WCA"), 1 << 17),
    (dict(imode=0, est="WCA"), 0),
    (dict(imode=3, est="WCA"), (1 << 15) | (1 << 17)),
    (dict(imode=1, looks=2, pooled=1, est="CA"), 0),
    (dict(imode=1, looks=2, pooled=1, est="CC"), 0),
    (dict(imode=1, looks=2, pooled=1, est="GO"), 1 << 17),
    (dict(imode=1, looks=2, pooled=1, est="OS", osk=4), 1 << 17),
    (dict(imode=1, looks=2, pooled=1, est="OS2D", osk=4), 1 << 17),
    (dict(imode=0, looks=2, pooled=1, est="OS2D", osk=4), 0),
    (dict(imode=1, looks=2, pooled=0, fuse_k=1, est="CMLD2D", osk=4), 0),
    (dict(imode=1, mask_base=32), 1 << 18),
    (dict(imode=2, mask_base=0xFF_FFFF_FFC0, looks=3, fuse_k=1), 0),
    (dict(imode=0, mask_base=8), 0),
    (dict(imode=2, looks=1, est="WCA", mask_base=0x10), (1 << 16) | (1 << 17) | (1 << 18)),
])
def test_blank_config_errors(fields, bits):
    base = dict(looks=1, range=40, doppler=8, tr=8, gr=1, td=1, gd=0, fuse_k=1,
                dstride=[30720] * 4)
    base.update(fields)
    assert am.config_errors(job_with(**base)) == bits


def test_blank_config_bit_names():
    assert (am.CFGERR_IMODE, am.CFGERR_ICROSS, am.CFGERR_IEST, am.CFGERR_IALIGN) == \
        (15, 16, 17, 18)


# Blanked training cells on the ramp map, D = 3, R = 12, Tr = 3, Gr = 1, Td = 1

def blanked_estimate(est, columns, **extra):
    power = ramp_map(3, 12)
    blanked = np.zeros(12, dtype=bool)
    blanked[list(columns)] = True
    job = job_with(est=est, range=12, doppler=3, tr=3, gr=1, td=1, gd=0, **extra)
    sums = am.window_sums(power, 3, 1, 1, 0, job.censor, blanked)
    z, m, n = am.estimate(job, sums, power, blanked)
    return sums, (int(z[1, 5]), int(m[1, 5]), int(n[1, 5]))


def test_blanked_range_cells_counts():
    # CUT (1, 5): U = columns 1, 3 (2 blanked) = 102+104, V = 108+109+110,
    # A = 6, B = 206
    sums, _ = blanked_estimate(am.EST_CA, [2])
    assert [int(sums[k][1, 5]) for k in ("U", "V", "A", "B", "nU", "nV")] == \
        [206, 327, 6, 206, 2, 3]


@pytest.mark.parametrize("est, columns, extra, want", [
    (am.EST_CA, [2], {}, (745, 7, 7)),
    (am.EST_GO, [2], {}, (533, 4, 7)),         # 212*4 < 533*3, lagging half
    (am.EST_SO, [2], {}, (533, 4, 7)),         # leading arm shortened to 2
    (am.EST_SO, [2, 8], {}, (0, 0, 6)),        # both shortened, not used
    (am.EST_SO, [], {}, (315, 4, 8)),          # nothing blanked: 309+6 against 533
    (am.EST_CC, [2], dict(censor=108), (320, 4, 4)),   # 102 104 108 and 6
    (am.EST_OS, [2], dict(osk=4), (109, 1, 5)),        # k' = ceil(20/6) = 4
    (am.EST_CMLD, [2], dict(osk=4), (423, 4, 5)),
    (am.EST_OS2D, [2], dict(osk=4), (108, 1, 7)),      # k' = ceil(28/8) = 4
    (am.EST_CMLD2D, [2], dict(osk=4), (320, 4, 7)),
    # every range cell blanked: OS has nothing, the 2D forms keep the two Doppler words
    (am.EST_OS, [1, 2, 3, 7, 8, 9], dict(osk=4), (0, 0, 0)),
    (am.EST_CMLD, [1, 2, 3, 7, 8, 9], dict(osk=4), (0, 0, 0)),
    (am.EST_OS2D, [1, 2, 3, 7, 8, 9], dict(osk=4), (6, 1, 2)),    # k' = 1
    (am.EST_CMLD2D, [1, 2, 3, 7, 8, 9], dict(osk=8), (212, 2, 2)),  # k' = 2
    (am.EST_CA, [1, 2, 3, 7, 8, 9], {}, (212, 2, 2)),
    (am.EST_GO, [1, 2, 3, 7, 8, 9], {}, (206, 1, 2)),  # 6*1 < 206*1
    # the CUT's own column is blanked: its Doppler arms still count
    (am.EST_CA, [5], {}, (309 + 327 + 6 + 206, 8, 8)),
])
def test_blanked_estimators(est, columns, extra, want):
    assert blanked_estimate(est, columns, **extra)[1] == want


def naive_blanked(power, d, r, job, blanked):
    """Estimator rule cell by cell, with blanked columns as outside the map."""
    rows, length = power.shape
    inside = [c for c in range(length) if c not in blanked]
    lead = [int(power[d, c]) for c in range(r - job.gr - job.tr, r - job.gr) if c in inside]
    lag = [int(power[d, c]) for c in range(r + job.gr + 1, r + job.gr + job.tr + 1)
           if c in inside]
    doppler = [int(power[(d - job.gd - k) % rows, r]) for k in range(1, job.td + 1)]
    doppler += [int(power[(d + job.gd + k) % rows, r]) for k in range(1, job.td + 1)]
    if job.est in (am.EST_OS, am.EST_CMLD, am.EST_OS2D, am.EST_CMLD2D):
        words = lead + lag
        span = 2 * job.tr
        if job.est in (am.EST_OS2D, am.EST_CMLD2D):
            words += doppler
            span += 2 * job.td
        words.sort()
        n = len(words)
        rank = -(-job.osk * n // span)
        if n == 0:
            return 0, 0, 0
        if job.est in (am.EST_OS, am.EST_OS2D):
            return words[rank - 1], 1, n
        return sum(words[:rank]), rank, n
    # the sums rules only look at the arm lists, so the plain checker applies
    # to a map whose blanked cells are removed from the row
    n1 = len(lead) + job.td
    n2 = len(lag) + job.td
    h1 = sum(lead) + sum(doppler[:job.td])
    h2 = sum(lag) + sum(doppler[job.td:])
    if job.est == am.EST_CA:
        return h1 + h2, n1 + n2, n1 + n2
    if job.est == am.EST_CC:
        kept = [v for v in lead + lag + doppler if v <= job.censor]
        return sum(kept), len(kept), len(kept)
    ok1, ok2 = n1 > 0, n2 > 0
    if job.est == am.EST_SO:
        ok1 = ok1 and len(lead) == job.tr
        ok2 = ok2 and len(lag) == job.tr
    if ok1 and ok2:
        first = h1 * n2 >= h2 * n1 if job.est == am.EST_GO else h1 * n2 <= h2 * n1
        return (h1, n1, n1 + n2) if first else (h2, n2, n1 + n2)
    if ok1:
        return h1, n1, n1 + n2
    if ok2:
        return h2, n2, n1 + n2
    return 0, 0, n1 + n2


@pytest.mark.parametrize("seed", range(6))
def test_blanked_estimators_against_cell_by_cell(seed):
    rng = np.random.default_rng(400 + seed)
    rows = int(rng.integers(3, 10))
    tr = int(rng.integers(1, 6))
    gr = int(rng.integers(0, 3))
    td = int(rng.integers(0, min(8, (rows - 1) // 2) + 1))
    gd = int(rng.integers(0, min(3, (rows - 1) // 2 - td) + 1))
    length = 2 * (tr + gr) + 1 + int(rng.integers(0, 12))
    power = rng.integers(0, 40, size=(rows, length)).astype(np.int64)
    power[rng.random(power.shape) < 0.1] = 2**32 - 1
    blanked = rng.random(length) < 0.3
    for est in (0, 1, 2, 4, 5, 6, 7, 8):
        job = job_with(est=est, range=length, doppler=rows, tr=tr, gr=gr, td=td, gd=gd,
                       censor=30, osk=int(rng.integers(1, 2 * tr + 1)))
        sums = am.window_sums(power, tr, gr, td, gd, job.censor, blanked)
        z, m, n = am.estimate(job, sums, power, blanked)
        where = set(int(c) for c in np.flatnonzero(blanked))
        for d in range(rows):
            for r in range(length):
                want = naive_blanked(power, d, r, job, where)
                assert (int(z[d, r]), int(m[d, r]), int(n[d, r])) == want, (est, d, r)


# Fusion, filter, offsets and records with blanked columns

def two_look_flags(length, look, columns, looks=2):
    flags = np.zeros((looks, length), dtype=bool)
    flags[look, list(columns)] = True
    return flags


def test_and_job_declares_nothing_in_blanked_columns():
    # T = 0 lets every look declare every cell it is allowed to
    maps = np.full((2, 3, 8), 5, dtype=np.int64)
    job = job_with(looks=2, fuse_k=2, range=8, doppler=3, tr=1, gr=0, td=0, filter=0)
    flags = two_look_flags(8, 1, [2, 3])
    out = am.decide(job, maps, [0] * am.TABLE_ENTRIES, flags=flags)
    assert out.fused[0].tolist() == [True, True, False, False, True, True, True, True]
    assert out.looks[0]["decided"].all()
    assert out.looks[1]["decided"][0].tolist() == [True, True, False, False] + [True] * 4
    # one-of-two keeps look 0's decision there
    job.fuse_k = 1
    assert am.decide(job, maps, [0] * am.TABLE_ENTRIES, flags=flags).fused.all()


def test_two_of_four():
    # Td = 1 keeps every window in use whatever is blanked around it
    maps = np.full((4, 3, 6), 5, dtype=np.int64)
    job = job_with(looks=4, fuse_k=2, range=6, doppler=3, tr=1, gr=0, td=1, filter=0)
    flags = np.zeros((4, 6), dtype=bool)
    flags[[0, 1, 2], 1] = True       # one look left in column 1
    flags[[0, 1], 2] = True          # two left in column 2
    flags[:, 4] = True
    out = am.decide(job, maps, [0] * am.TABLE_ENTRIES, flags=flags)
    assert out.fused[1].tolist() == [True, False, True, True, False, True]
    assert out.fused_power[1].tolist() == [20, 5, 10, 20, 0, 20]


def test_pooled_blanked_column_declares_nothing():
    maps = np.full((2, 3, 6), 5, dtype=np.int64)
    job = job_with(looks=2, pooled=1, fuse_k=0, range=6, doppler=3, tr=1, gr=0, td=0,
                   filter=0, imode=1)
    flags = two_look_flags(6, 1, [3])
    out = am.decide(job, maps, [0] * am.TABLE_ENTRIES, flags=flags)
    assert out.fused[0].tolist() == [True, True, True, False, True, True]
    # look 0 still reports its own decision in MASK
    assert bool(out.looks[0]["decided"][0, 3])
    # column 2 has one training cell blanked in look 1: n_p = 2 + 1
    assert int(out.pooled["n"][0, 2]) == 3 and int(out.pooled["m"][0, 2]) == 3
    assert int(out.pooled["n"][0, 0]) == 2 and int(out.pooled["n"][0, 1]) == 4


def neighbour_frame():
    """Two equal looks, D = 3, R = 8, row 1 = [1, 2, 9, 6, 3, 4, 7, 5], other rows 1.
    Look 1 is blanked in column 2, so the fused power of row 1 is
    [2, 4, 9, 12, 6, 8, 14, 10]."""
    row = [1, 2, 9, 6, 3, 4, 7, 5]
    look = np.ones((3, 8), dtype=np.int64)
    look[1] = row
    maps = np.stack([look, look])
    job = job_with(looks=2, fuse_k=1, range=8, doppler=3, tr=1, gr=0, td=0, filter=1,
                   imode=2)
    flags = two_look_flags(8, 1, [2])
    return job, maps, am.decide(job, maps, [0] * am.TABLE_ENTRIES, flags=flags)


def test_filter_skips_neighbours_of_another_set():
    job, maps, out = neighbour_frame()
    assert out.fused_power[1].tolist() == [2, 4, 9, 12, 6, 8, 14, 10]
    assert out.sets.tolist() == [0, 0, 2, 0, 0, 0, 0, 0]
    fp, fused, sets = out.fused_power, out.fused, out.sets
    assert am.neighbours(1, 3, 3, 8, sets) == [(0, 3), (0, 4), (1, 4), (2, 3), (2, 4)]
    assert am.neighbours(1, 2, 3, 8, sets) == [(0, 2), (2, 2)]
    # (1, 2) is a maximum once the 12 in column 3 is left out
    assert am.is_reported(1, 2, fp, fused, 1, sets)
    assert not am.is_reported(1, 2, fp, fused, 1)
    assert am.is_reported(1, 3, fp, fused, 1, sets)
    assert am.is_reported(1, 1, fp, fused, 1, sets)      # 4 against 2s only
    assert not am.is_reported(1, 4, fp, fused, 1, sets)


def test_offsets_and_record_next_to_blanked_column():
    job, maps, out = neighbour_frame()
    fields, image = am.detection_record(job, out, 1, 3)
    assert fields["range_offset"] == 0            # column 2 has another set
    assert fields["blank"] == 0 and fields["power"] == 12
    # (1, 6): p- = 8, p0 = 14, p+ = 10, delta = -2/-20 = 0.1, 409.6 bins/4096
    fields, _ = am.detection_record(job, out, 1, 6)
    assert fields["range_offset"] == 410
    # (1, 2): look 1 blanked, FP and the noise over look 0 alone, both CUT words
    fields, image = am.detection_record(job, out, 1, 2)
    words = [int.from_bytes(image[4 * k:4 * k + 4], "little") for k in range(8)]
    assert words[0] == 2 | 1 << 16 | 2 << 28
    assert (words[1] >> 16) & 0xF == 1 and (words[1] >> 20) & 7 == 1
    assert words[3] == 9 and words[4:] == [9, 9, 0, 0]
    assert words[2] & 0xFFFF == 0
    # DOFF in the same column: p- = 1, p0 = 9, p+ = 1 gives 0, look 0 powers only
    assert words[2] >> 16 == 0
    # SNR over look 0: CUT 9, noise columns 1 and 3 (2 + 6) over 2 cells, 10*log10(9/4)
    assert fields["snr"] == round(256 * 10 * math.log10(9 / 4))


def test_doppler_offset_is_kept_in_blanked_set():
    job, maps, _ = neighbour_frame()
    maps = maps.copy()
    maps[:, 0, 2] = 3
    maps[:, 2, 2] = 5
    out = am.decide(job, maps, [0] * am.TABLE_ENTRIES, flags=two_look_flags(8, 1, [2]))
    fields, _ = am.detection_record(job, out, 1, 2)
    # look 0: p- = 3, p0 = 9, p+ = 5, c = -10, delta = -2/-20 = 0.1
    assert fields["doppler_offset"] == 410 and fields["range_offset"] == 0


def test_blanked_clutter_levels():
    maps = np.array([[[20, 20, 20]], [[4, 4, 4]]], dtype=np.int64)
    levels = np.full((2, 1, 3), 10 * UNIT, dtype=np.uint64)
    flags = np.array([[False, True, False], [False, False, True]])
    learn = job_with(looks=2, range=3, doppler=1, cmode="learn", cshift=1)
    out = am.clutter_levels(learn, maps, levels, flags)
    assert out.tolist() == [[[15 * UNIT, 10 * UNIT, 15 * UNIT]], [[7 * UNIT, 7 * UNIT, 10 * UNIT]]]
    for cmode in ("detect", "alone"):
        job = job_with(looks=2, range=3, doppler=1, cmode=cmode, cshift=1)
        assert am.clutter_levels(job, maps, levels, flags).tolist() == out.tolist()
    init = job_with(looks=2, range=3, doppler=1, cmode="init")
    assert am.clutter_levels(init, maps, levels, flags).tolist() == \
        [[[20 * UNIT, 0, 20 * UNIT]], [[4 * UNIT, 4 * UNIT, 0]]]
    assert am.clutter_levels(init, maps, levels).tolist() == \
        [[[20 * UNIT] * 3], [[4 * UNIT] * 3]]


def test_blanked_look_fails_its_clutter_test():
    # Alone with Tc = 0 passes every clutter test, but not in a blanked column
    maps = np.full((1, 1, 5), 100, dtype=np.int64)
    levels = np.zeros((1, 1, 5), dtype=np.uint64)
    job = job_with(looks=1, est="CC", censor=0, fuse_k=1, range=5, doppler=1, tr=1, gr=0,
                   td=0, cmode="alone", cshift=3, tc=0, imode=1, filter=0)
    flags = np.array([[False, False, True, False, False]])
    out = am.decide(job, maps, [0] * am.TABLE_ENTRIES, levels, flags)
    assert out.fused[0].tolist() == [True, True, False, True, True]


def test_mask_bytes():
    job = job_with(looks=2, range=20, mask_base=0x10_0000_0040)
    flags = np.zeros((2, 20), dtype=bool)
    flags[0, [0, 9, 19]] = True
    flags[1, 7] = True
    beats = am.mask_writes(job, flags)
    assert [addr for addr, _, _ in beats] == [0x1000000040 + 32 * k for k in range(4)]
    assert all(mask == b"\xff" * 32 for _, _, mask in beats)
    assert beats[0][1] == bytes([0x01, 0x02, 0x08]) + bytes(29)
    assert beats[1][1] == bytes(32)
    assert beats[2][1] == bytes([0x80]) + bytes(31)
    # R = 512, every column: 64 bytes of ones
    job = job_with(looks=1, range=512, mask_base=2**40 - 64)
    beats = am.mask_writes(job, np.ones((1, 512), dtype=bool))
    assert [addr for addr, _, _ in beats] == [2**40 - 64, 2**40 - 32]
    assert beats[0][1] + beats[1][1] == b"\xff" * 64


def small_blank_job(mem, **extra):
    """One look, R = 16, D = 4, CA with Tr = 2, Gr = 0, Td = 0. Every cell
    has power 4 except column 9 (power 100) and a target at (2, 4) of 64."""
    fields = dict(looks=1, est=am.EST_CA, range=16, doppler=4, tr=2, gr=0, td=0, gd=0,
                  shift=0, chmask=1, cap=8, cube_base=[0x100000], dstride=[16 * 768],
                  map_base=[0x200000], rec_base=0x300000, snap_base=0x310000,
                  mask_base=0x320000, filter=1)
    fields.update(extra)
    for d in range(4):
        for r in range(16):
            cell = np.zeros((am.CHANNELS, 2), dtype="<i2")
            cell[0, 0] = 10 if r == 9 else (8 if (d, r) == (2, 4) else 2)
            mem.write(0x100000 + 16 * 768 * d + 768 * r, cell.tobytes())
    return job_with(**fields)


def test_job_with_blanking_end_to_end():
    mem = am.Memory()
    table = [8 << 16] * am.TABLE_ENTRIES
    plain = am.run_job(small_blank_job(mem), mem, table)
    # F = 16 a column, 400 in column 9, 76 in column 4. Absolute, Nf = 4, Ti = 2.0:
    # blanked when F >= 32
    job = small_blank_job(mem, imode="absolute", ti=0x20000, nf=[4])
    result = am.run_job(job, mem, table)
    assert result.status == am.RES_DONE
    assert np.flatnonzero(result.blank_flags[0]).tolist() == [4, 9]
    assert result.nblank == 2 and result.blank_tested == 1
    assert result.status_word == am.RESULT_VALID | 1 << 9 | 2 << 16 | am.RES_DONE
    assert plain.status_word == am.RESULT_VALID | am.RES_DONE
    assert result.writes[0x320000] == (bytes([0x10, 0x02]) + bytes(30), b"\xff" * 32)
    assert result.writes[0x320020] == (bytes(32), b"\xff" * 32)
    # column 9 is a plateau kept at row 0, and both blanked columns give nothing
    assert [(det["d"], det["r"]) for det in plain.detections] == [(0, 9), (2, 4)]
    assert result.detections == [] and result.records == {}
    # Ti = 1.0 blanks every column (F >= 16)
    everything = am.run_job(small_blank_job(mem, imode=1, ti=0x10000, nf=[4]), mem, table)
    assert everything.nblank == 16 and everything.record_count == 0
    # the map words are written in both
    assert all(plain.writes[a] == result.writes[a] for a in plain.writes
               if 0x200000 <= a < 0x210000)


def test_blanking_without_blanked_columns_changes_no_record():
    mem = am.Memory()
    table = [8 << 16] * am.TABLE_ENTRIES
    plain = am.run_job(small_blank_job(mem), mem, table)
    for imode in ("absolute", "cross"):
        looks = 1 if imode == "absolute" else 2
        extra = dict(looks=looks, fuse_k=1, imode=imode, ti=0xFFFFFF, nf=[2**32 - 1] * 2,
                     cube_base=[0x100000] * 2, dstride=[16 * 768] * 2,
                     map_base=[0x200000, 0x240000])
        if imode == "absolute":
            base = small_blank_job(mem, **{k: v for k, v in extra.items()
                                           if k not in ("looks",)})
        else:
            base = small_blank_job(mem, **extra)
        result = am.run_job(base, mem, table)
        reference = plain if looks == 1 else am.run_job(
            small_blank_job(mem, **dict(extra, imode=0)), mem, table)
        assert result.nblank == 0 and result.blank_tested == 1
        assert result.records == reference.records
        assert result.detections == reference.detections
        extra_writes = set(result.writes) - set(reference.writes)
        assert extra_writes == {0x320000 + 32 * k for k in range(2 * looks)}
        assert all(result.writes[a][0] == bytes(32) for a in extra_writes)


def test_false_alarms_in_blanked_columns_keep_the_fused_rate():
    # Two looks, AND, per-look rows for 1e-2 so the fused design rate is 1e-4.
    # Look 1 is blanked in columns 20 to 39. Lowering k to one there would let
    # look 0 alone declare at 1e-2, about 51 of the 5,120 cells.
    rng = np.random.default_rng(18)
    rows, length = 256, 64
    job = job_with(looks=2, fuse_k=2, est="CA", range=length, doppler=rows, tr=8, gr=1,
                   td=0, gd=0, filter=0, imode=1)
    entries = th.row_entries(job, 1e-2)
    table = [None] * am.TABLE_ENTRIES
    for index, entry in entries.items():
        table[index] = entry
    maps = np.rint(rng.exponential(1e5, size=(2, rows, length))).astype(np.int64)
    flags = two_look_flags(length, 1, range(20, 40))
    out = am.decide(job, maps, table, flags=flags)
    blanked = out.fused[:, 20:40]
    look0 = out.looks[0]["decided"][:, 20:40]
    assert int(blanked.sum()) == 0
    # look 0 alone runs near its own 1e-2 there, so the count above could fail
    assert 25 <= int(look0.sum()) <= 85
    # the unblanked columns keep about 1e-4 each (44 columns, 1.1 expected)
    assert int(out.fused.sum()) <= 6


def test_blanked_tables_cover_every_count():
    # With blanking on, any range arm can be cut short, so every count has an entry
    job = job_with(est="CA", range=64, tr=4, gr=1, td=1, imode=1)
    assert sorted(th.row_entries(job, 1e-3)) == list(range(2, 11))
    job = job_with(est="OS2D", range=64, tr=4, gr=1, td=1, osk=6, imode=2, looks=2)
    assert sorted(th.row_entries(job, 1e-3)) == list(range(2, 11))
    job = job_with(est="CA", range=64, tr=4, gr=1, td=1, imode=1, looks=2, pooled=1)
    assert sorted(th.pooled_entries(job, 1e-3)) == list(range(0, 21))
    # the count-only estimators match the unblanked entries where both exist
    plain = th.row_entries(job_with(est="CA", range=64, tr=4, gr=1, td=1), 1e-3)
    blanked = th.row_entries(job_with(est="CA", range=64, tr=4, gr=1, td=1, imode=1), 1e-3)
    assert all(blanked[n] == plain[n] for n in plain)
    pooled = job_with(est="CA", range=64, tr=4, gr=1, td=1, looks=2, pooled=1)
    blanked = th.pooled_entries(job_with(est="CA", range=64, tr=4, gr=1, td=1, looks=2,
                                         pooled=1, imode=1), 1e-3)
    assert all(blanked[n] == entry for n, entry in th.pooled_entries(pooled, 1e-3).items())


# Stagger mode

from fractions import Fraction  # noqa: E402

RHO_17_16 = 17 << 12
RHO_9_8 = 9 << 13
UNIT_BIN = 1 << 16


def stagger_job(**extra):
    fields = dict(looks=2, est=am.EST_CA, range=32, doppler=256, tr=4, gr=1, td=0, gd=0,
                  smode=1, folds=7, tau=40, rho=[RHO_17_16], filter=1, cap=am.MAX_CAP)
    fields.update(extra)
    return job_with(**fields)


def stagger_maps(job, floor=10):
    return np.full((job.looks, job.doppler, job.range), floor, dtype=np.int64)


def run_frame(job, maps, flags=None, entry=10):
    table = [entry << 16] * am.TABLE_ENTRIES
    decisions = am.decide(job, maps, table, flags=flags)
    return am.stagger_frame(job, decisions), decisions


def record_words(image):
    return [int.from_bytes(image[4 * k:4 * k + 4], "little") for k in range(8)]


def test_stagger_registers():
    job = job_with(smode=1, folds=5, tau=0xA7, rho=[RHO_17_16, "0x3FFFF", 1.125])
    writes = dict(job.register_writes())
    assert writes[0x16C] == 1 | 5 << 8 | 0xA7 << 16
    assert [writes[a] for a in (0x170, 0x174, 0x178)] == [69632, 0x3FFFF, 73728]
    # floats round to the nearest 2^-16, halves upwards; a short list is padded
    assert job_with(rho=[1.0 + 0.5 / 65536]).rho == [65537, 0, 0]
    assert job_with(rho=[1.0 + 0.49 / 65536]).rho == [65536, 0, 0]
    # fields are cut to their widths
    wide = dict(job_with(smode=3, folds=9, tau=0x1FF, rho=[1 << 18]).register_writes())
    assert wide[0x16C] == 1 | 1 << 8 | 0xFF << 16 and wide[0x170] == 0
    assert dict(am.Job().register_writes())[0x16C] == 0


def test_fold_constants_of_the_example():
    job = stagger_job()
    constants = am.fold_constants(job, 1)
    assert am.fold_constants(job, 1)[1] == 16 * UNIT_BIN
    assert [constants[m] // UNIT_BIN for m in range(8)] == [16 * m for m in range(8)]
    assert [constants[-m] // UNIT_BIN for m in range(1, 8)] == [256 - 16 * m for m in range(1, 8)]
    assert constants[14] == 224 * UNIT_BIN
    # D*rho mod Q keeps only the fraction: rho = 2 + 1/16 gives the same steps
    assert am.fold_constants(stagger_job(rho=[RHO_17_16 + 2 * UNIT_BIN]), 1) == constants
    # the ratio is an 18-bit field
    assert am.fold_constants(stagger_job(rho=[RHO_17_16 + (1 << 18)]), 1) == constants


def test_alias_check_at_nine_eighths():
    # S_1 = 32 bins and K_1(8) = 0: M = 4 fails at any tau, M = 3 passes at any tau
    for tau in (0, 1, 255):
        assert am.config_errors(stagger_job(rho=[RHO_9_8], folds=3, tau=tau)) == 0
        failing = stagger_job(rho=[RHO_9_8], folds=4, tau=tau)
        assert am.config_errors(failing) == 1 << am.CFGERR_SALIAS
        assert am.alias_step(failing) == 8
    # the same job outside stagger mode is not checked
    assert am.config_errors(stagger_job(rho=[RHO_9_8], folds=7, smode=0, fuse_k=1)) == 0


def test_alias_check_at_the_tolerance():
    # rho = 1 + 1/256 and D = 256: K_1(1) is one bin, so 2*tau must stay below it
    rho = UNIT_BIN + 256
    assert am.config_errors(stagger_job(rho=[rho], folds=1, tau=15)) == 0
    assert am.config_errors(stagger_job(rho=[rho], folds=1, tau=16)) == 1 << am.CFGERR_SALIAS
    assert am.config_errors(stagger_job(rho=[rho], folds=0, tau=255)) == 0
    # with a third look that keeps the hypotheses apart the job passes
    three = stagger_job(looks=3, rho=[rho, RHO_17_16], folds=1, tau=16)
    assert am.config_errors(three) == 0
    three = stagger_job(looks=3, rho=[rho, rho], folds=1, tau=16)
    assert am.config_errors(three) == 1 << am.CFGERR_SALIAS
    # a modular wrap: rho = 1 + 255/256 puts K_1(1) one bin below zero
    assert am.alias_step(stagger_job(rho=[2 * UNIT_BIN - 256], folds=1, tau=16)) == 1
    assert am.alias_step(stagger_job(rho=[2 * UNIT_BIN - 256], folds=1, tau=15)) is None
    # the step can alias at h = 2M without aliasing at h = M
    half = stagger_job(rho=[UNIT_BIN + (1 << 15)], folds=1, tau=0)
    assert am.alias_step(half) == 2


@pytest.mark.parametrize("fields, bits", [
    (dict(looks=1, folds=0), 1 << 19),
    (dict(pooled=1), 1 << 20),
    (dict(pooled=1, looks=1, folds=0), 1 << 19 | 1 << 20),
    (dict(fuse_k=0), 0),
    (dict(fuse_k=7), 0),
    (dict(smode=0, fuse_k=0), 1 << 7),
    (dict(smode=0, pooled=1, looks=1, folds=7, rho=[RHO_9_8]), 0),
])
def test_stagger_config_errors(fields, bits):
    assert am.config_errors(stagger_job(**fields)) == bits


def test_stagger_config_bit_names():
    assert (am.CFGERR_SLOOKS, am.CFGERR_SPOOL, am.CFGERR_SALIAS) == (19, 20, 21)
    assert am.RESULT_TOVF == 1 << 10
    assert am.ID_VALUE == 0x414E4D05


def test_hypothesis_order():
    assert am.hypothesis_order(0) == [0]
    assert am.hypothesis_order(3) == [0, 1, -1, 2, -2, 3, -3]


def test_specification_example_resolves():
    # u = 562.3: d0 = 50 (m = 2), look 1 at round(562.3*17/16 mod 256) = 85
    job = stagger_job()
    assert round(562.3 * 17 / 16 % 256) == 85 and int(562.3) - 2 * 256 == 50
    maps = stagger_maps(job)
    maps[0, 50, 12] = 1000
    maps[1, 85, 12] = 900
    frame, decisions = run_frame(job, maps)
    assert frame.entries == [(50, 12)] and frame.tables[1] == {12: [85]}
    resolved = frame.resolved[0]
    assert resolved["state"] == am.ST_RESOLVED and resolved["fold"] == 2
    assert resolved["nacc"] == 1 and resolved["matched"] == {1: (85, 0)}
    assert resolved["errors"] == {1: UNIT_BIN // 8}
    fields, image = am.stagger_record(job, decisions, 50, 12, resolved)
    words = record_words(image)
    assert words[0] == 12 | 1 << 10 | 50 << 16 | 1 << 25
    # SNR 20 dB from look 0 alone: 1000 over a mean of 10, NPART 1, MASK look 0
    assert words[1] == 5120 | 1 << 16 | 1 << 20 | 1 << 26 | 2 << 28
    assert words[2] == 0 and words[3] == 85 and words[4:] == [1000, 900, 0, 0]
    assert fields["snap_cells"] == [(50, 12), (85, 12)]


def test_finding_20_ghost_folds_are_ambiguous():
    # rho = 17/16, tau = 1: targets at u = 50.4 and 65 at one range. Look 1 sees
    # them at 53.55 and 69.06, bins 54 and 69.
    job = stagger_job(tau=32)
    maps = stagger_maps(job)
    maps[0, 50, 9] = maps[0, 65, 9] = 1000
    maps[1, 54, 9] = maps[1, 69, 9] = 1000
    frame, _ = run_frame(job, maps)
    first, second = frame.resolved
    # A: m = 0 misses by 0.875 on its own bin, m = 1 by 0.125 on B's
    assert first["accepted"] == [0, 1] and first["state"] == am.ST_AMBIGUOUS
    assert first["nacc"] == 2 and first["fold"] == 1 and first["matched"] == {1: (69, 0)}
    # B: m = 0 by 0.0625 on its own bin, m = -1 by 0.9375 on A's
    assert second["accepted"] == [0, -1] and second["state"] == am.ST_AMBIGUOUS
    assert second["fold"] == 0 and second["matched"] == {1: (69, 0)}
    # With tau = 0.75 each target keeps only its own hypothesis, and A is wrong
    # only in the way the spec allows: it is unresolved
    narrow = stagger_job(tau=24)
    frame, _ = run_frame(narrow, maps)
    assert [(e["state"], e["fold"]) for e in frame.resolved] == [
        (am.ST_RESOLVED, 1), (am.ST_RESOLVED, 0)]


def test_cap_keeps_the_first_in_scan_order():
    # finding 22: (10, 30) comes before (200, 5) in scan order
    job = stagger_job(cap=1)
    maps = stagger_maps(job)
    maps[0, 200, 5] = 1000
    maps[0, 10, 30] = 1000
    frame, _ = run_frame(job, maps)
    assert frame.entries == [(10, 30)] and frame.overflow == 1
    frame, _ = run_frame(stagger_job(cap=2), maps)
    assert frame.entries == [(10, 30), (200, 5)] and frame.overflow == 0


def test_ninth_detection_at_a_range_overflows_the_table():
    job = stagger_job(tau=40)
    maps = stagger_maps(job)
    rows = [0, 30, 60, 90, 120, 150, 180, 210, 240]
    for d in rows:
        maps[1, d, 7] = 1000
    maps[1, 100, 8] = 1000
    # look-0 target whose partner is the ninth, at (240, 7): u = 225.88 at m = 0
    maps[0, 226, 7] = 1000
    frame, _ = run_frame(job, maps)
    assert frame.table_overflow == 1
    assert frame.tables[1] == {7: rows[:8], 8: [100]}
    assert frame.entries == [(226, 7)] and len(frame.resolved) == 1
    assert all(d != 240 for d, _ in frame.resolved[0]["matched"].values())
    assert frame.resolved == [naive_resolution(job, 226, 7, frame.tables, None)]
    # eight fit
    maps[1, 240, 7] = 10
    frame, _ = run_frame(job, maps)
    assert frame.table_overflow == 0 and frame.tables[1][7] == rows[:8]


def test_candidate_tie_takes_the_first_in_range_then_table_order():
    job = stagger_job(tau=40)
    # d0 = 48: 51 bins at m = 0, candidates 50 at r-1 and 52 at r+1 are both one bin off
    tables = [{}, {4: [50], 6: [52]}]
    resolved = am.resolve_entry(job, 48, 5, tables)
    assert resolved["matched"] == {1: (50, -1)} and resolved["errors"] == {1: UNIT_BIN}
    tables = [{}, {6: [52], 5: [60, 50]}]
    resolved = am.resolve_entry(job, 48, 5, tables)
    assert resolved["matched"] == {1: (50, 0)}
    # r-1 and r+1 outside the map are not looked at
    assert am.resolve_entry(job, 48, 0, [{}, {0: [51]}])["matched"] == {1: (51, 0)}
    assert am.resolve_entry(job, 48, 31, [{}, {30: [51]}])["matched"] == {1: (51, -1)}


def test_score_tie_takes_the_smaller_fold_then_the_positive():
    job = stagger_job(tau=40)
    # d0 = 50: predictions 53.125 + 16m
    tables = [{}, {3: [53, 69]}]
    resolved = am.resolve_entry(job, 50, 3, tables)
    assert resolved["accepted"] == [0, 1] and resolved["fold"] == 0
    tables = [{}, {3: [37, 69]}]
    resolved = am.resolve_entry(job, 50, 3, tables)
    assert resolved["accepted"] == [1, -1] and resolved["fold"] == 1
    assert resolved["state"] == am.ST_AMBIGUOUS and resolved["nacc"] == 2
    # a smaller score later in the order wins
    tables = [{}, {3: [54, 37]}]
    resolved = am.resolve_entry(job, 50, 3, tables)
    assert resolved["accepted"] == [0, -1]
    assert resolved["fold"] == -1 and resolved["score"] == UNIT_BIN // 8


def test_acceptance_is_inclusive_at_tau():
    # tau = 0.125 bins is 8192 units, the error of m = 2 in the example
    job = stagger_job(tau=4)
    assert am.resolve_entry(job, 50, 3, [{}, {3: [85]}])["state"] == am.ST_RESOLVED
    job = stagger_job(tau=3)
    assert am.resolve_entry(job, 50, 3, [{}, {3: [85]}])["state"] == am.ST_UNRESOLVED


def test_every_taking_part_look_must_accept():
    job = stagger_job(looks=3, rho=[RHO_17_16, RHO_9_8], folds=3)
    # u = 50 + 512: look 1 at 53.125 + 32 = 85.125, look 2 at 562*9/8 mod 256 = 120.25
    tables = [{}, {3: [85]}, {3: [120]}]
    resolved = am.resolve_entry(job, 50, 3, tables)
    assert resolved["state"] == am.ST_RESOLVED and resolved["fold"] == 2
    assert resolved["matched"] == {1: (85, 0), 2: (120, 0)}
    assert resolved["score"] == UNIT_BIN // 8 + UNIT_BIN // 4
    # look 2 has nothing near, so nothing is accepted
    resolved = am.resolve_entry(job, 50, 3, [{}, {3: [85]}, {3: [100]}])
    assert resolved["state"] == am.ST_UNRESOLVED and resolved["nacc"] == 0
    assert resolved["matched"] == {} and resolved["fold"] == 0
    # a look with no candidate accepts nothing
    resolved = am.resolve_entry(job, 50, 3, [{}, {3: [85]}, {}])
    assert resolved["state"] == am.ST_UNRESOLVED


def test_blanked_look_does_not_take_part():
    job = stagger_job(looks=3, rho=[RHO_17_16, RHO_9_8], folds=3)
    maps = stagger_maps(job)
    maps[0, 50, 3] = 1000
    maps[1, 85, 3] = 1000
    maps[2, 100, 3] = 1000
    flags = np.zeros((3, job.range), dtype=bool)
    frame, decisions = run_frame(job, maps, flags)
    assert frame.resolved[0]["state"] == am.ST_UNRESOLVED
    # look 2 blanked in column 3: only look 1 takes part, and it resolves
    flags[2, 3] = True
    frame, decisions = run_frame(job, maps, flags)
    resolved = frame.resolved[0]
    assert resolved["parts"] == [1] and resolved["state"] == am.ST_RESOLVED
    fields, image = am.stagger_record(job, decisions, 50, 3, resolved)
    words = record_words(image)
    assert words[0] >> 25 & 7 == 1 and words[0] >> 28 == 4
    assert words[3] == 85 and words[5:] == [1000, 0, 0]
    # blanked in the neighbour column only: look 2 still takes part
    flags[2] = False
    flags[2, 4] = True
    frame, _ = run_frame(job, maps, flags)
    assert frame.resolved[0]["parts"] == [1, 2]
    # no look takes part: unresolved with NACC 0 although look 1 would match
    flags[1:, 3] = True
    frame, decisions = run_frame(job, maps, flags)
    resolved = frame.resolved[0]
    assert resolved["parts"] == [] and resolved["nacc"] == 0
    fields, image = am.stagger_record(job, decisions, 50, 3, resolved)
    words = record_words(image)
    assert words[0] & 0x0E003C00 == 0 and words[1] >> 26 == 0 and words[3] == 0
    assert fields["snap_cells"] == [(50, 3)] * 3


def test_record_fields_of_a_negative_fold_and_step():
    job = stagger_job()
    maps = stagger_maps(job)
    # u = 50 - 3*256: look 1 at 53.125 - 48 = 5.125, found one range lower
    maps[0, 50, 12] = 1000
    maps[1, 5, 11] = 700
    frame, decisions = run_frame(job, maps)
    resolved = frame.resolved[0]
    assert resolved["fold"] == -3 and resolved["matched"] == {1: (5, -1)}
    fields, image = am.stagger_record(job, decisions, 50, 12, resolved)
    words = record_words(image)
    assert words[1] >> 28 == 0xD and words[1] >> 26 & 3 == 1
    assert words[3] == 5 | 3 << 8 and words[5] == 700
    assert fields["snap_cells"] == [(50, 12), (5, 11)]
    assert fields["fold"] == -3 and fields["matched"] == 1


def test_look_zero_offsets_snr_and_mask():
    job = stagger_job(looks=3, rho=[RHO_17_16, RHO_9_8], folds=3, td=1, gd=1)
    maps = stagger_maps(job)
    maps[0, 50, 12] = 1000
    maps[0, 50, 11] = 500
    maps[0, 49, 12] = 400
    maps[0, 48, 12] = 300
    maps[1, 50, 12] = 4000
    maps[1, 50, 13] = 3000
    maps[2, 50, 12] = 3000
    flags = np.zeros((3, job.range), dtype=bool)
    flags[1, 13] = True
    frame, decisions = run_frame(job, maps, flags)
    assert frame.entries == [(50, 12)]
    fields, image = am.stagger_record(job, decisions, 50, 12, frame.resolved[0])
    # the look-1 blanking of column 13 does not stop the look-0 range offset
    assert fields["range_offset"] == am.parabolic_offset(500, 1000, 10)
    assert fields["range_offset"] == round((500 - 10) / (2 * (500 - 2000 + 10)) * 4096)
    assert fields["doppler_offset"] == am.parabolic_offset(400, 1000, 10)
    # SNR of look 0: window of 8 range and 2 Doppler cells, one of them 300
    noise = (8 * 10 + 300 + 10) / 10
    assert abs(fields["snr"] - round(2560 * math.log10(1000 / noise))) <= 1
    assert fields["npart"] == 1 and fields["blank"] == 0 and fields["mask"] == 7
    # look 2 blanked in column 12 shows in BLANK and drops out of MASK
    flags[2, 12] = True
    frame, decisions = run_frame(job, maps, flags)
    fields, _ = am.stagger_record(job, decisions, 50, 12, frame.resolved[0])
    assert fields["blank"] == 4 and fields["mask"] == 3
    # a blanked look-0 neighbour column zeroes the range offset
    flags[0, 11] = True
    frame, decisions = run_frame(job, maps, flags)
    fields, _ = am.stagger_record(job, decisions, 50, 12, frame.resolved[0])
    assert fields["range_offset"] == 0 and fields["doppler_offset"] != 0


def test_per_look_filter_uses_the_look_map_and_blanking():
    job = stagger_job(looks=2)
    maps = stagger_maps(job)
    # look 1: a larger neighbour in column 6 suppresses (4, 5) until column 6 is
    # blanked for look 1. Look 0's map has no say in look 1's filter.
    maps[1, 4, 5] = 1000
    maps[1, 5, 6] = 2000
    maps[0, 4, 5] = 5000
    flags = np.zeros((2, job.range), dtype=bool)
    frame, _ = run_frame(job, maps, flags)
    assert frame.tables[1] == {6: [5]}
    flags[1, 6] = True
    frame, _ = run_frame(job, maps, flags)
    assert frame.tables[1] == {5: [4]}
    # blanking column 6 for look 0 only changes nothing for look 1
    flags[1, 6] = False
    flags[0, 6] = True
    frame, _ = run_frame(job, maps, flags)
    assert frame.tables[1] == {6: [5]}
    # equal plateau: the first declared in scan order is kept in each look
    maps = stagger_maps(job)
    maps[:, 7, 3] = maps[:, 7, 4] = maps[:, 8, 3] = 800
    frame, _ = run_frame(job, maps)
    assert frame.entries == [(7, 3)] and frame.tables[1] == {3: [7]}
    # without the filter every declared cell counts
    frame, _ = run_frame(stagger_job(filter=0), maps)
    assert frame.entries == [(7, 3), (7, 4), (8, 3)]


def naive_stagger(job, decisions):
    """Detections by the cell-at-a-time filter, list and tables in scan order."""
    flags = decisions.blanked
    peaks = []
    for look in range(job.looks):
        power = decisions.looks[look]["sums"]["CUT"]
        decided = decisions.looks[look]["decided"]
        sets = None if flags is None else flags[look].astype(np.int64)
        peaks.append([(d, r) for d in range(job.doppler) for r in range(job.range)
                      if am.is_reported(d, r, power, decided, job.filter, sets)])
    tables, overflow = [{}], 0
    for look in range(1, job.looks):
        table = {}
        for d, r in peaks[look]:
            if len(table.get(r, [])) == 8:
                overflow = 1
            else:
                table.setdefault(r, []).append(d)
        tables.append(table)
    return peaks, peaks[0][:job.cap], tables, overflow


def naive_resolution(job, d0, r, tables, flags):
    """Resolution from unwrapped positions in exact fractions of a bin."""
    rows = job.doppler
    tau = Fraction(job.tau, 32)
    parts = [look for look in range(1, job.looks) if flags is None or not flags[look][r]]
    accepted, best = [], None
    for m in am.hypothesis_order(job.folds):
        errors, picks = {}, {}
        for look in parts:
            where = (d0 + m * rows) * Fraction(job.rho[look - 1], 1 << 16) % rows
            error, pick = None, None
            for step in (-1, 0, 1):
                if not 0 <= r + step < job.range:
                    continue
                for d in tables[look].get(r + step, []):
                    gap = min((where - d) % rows, (d - where) % rows)
                    if error is None or gap < error:
                        error, pick = gap, (d, step)
            if error is None:
                break
            if error > tau:
                break
            errors[look], picks[look] = error, pick
        else:
            if parts:
                accepted.append(m)
                score = sum(errors.values())
                if best is None or score < best[0]:
                    best = (score, m, picks, errors)
    if not accepted:
        return dict(state=am.ST_UNRESOLVED, nacc=0, fold=0, matched={}, errors={},
                    parts=parts, accepted=[])
    return dict(state=am.ST_RESOLVED if len(accepted) == 1 else am.ST_AMBIGUOUS,
                nacc=len(accepted), fold=best[1], matched=best[2],
                errors={k: int(v * UNIT_BIN) for k, v in best[3].items()},
                parts=parts, accepted=accepted, score=int(best[0] * UNIT_BIN))


def random_stagger_case(rng):
    looks = int(rng.integers(2, 5))
    rows = int(rng.choice([8, 16, 32, 64]))
    length = int(rng.integers(12, 40))
    denominators = [8, 16, 32, 64]
    rho = [int(UNIT_BIN + rng.integers(1, 16) * UNIT_BIN // rng.choice(denominators))
           for _ in range(3)]
    job = stagger_job(looks=looks, doppler=rows, range=length, tr=2, gr=1,
                      td=int(rng.integers(0, 2)), gd=0, rho=rho,
                      folds=int(rng.integers(0, 8)), tau=int(rng.integers(0, 256)),
                      filter=int(rng.random() < 0.7), cap=int(rng.integers(1, 40)))
    maps = rng.integers(5, 15, size=(looks, rows, length)).astype(np.int64)
    for _ in range(int(rng.integers(5, 60))):
        look = int(rng.integers(0, looks))
        maps[look, rng.integers(0, rows), rng.integers(0, length)] = rng.choice([60, 200, 200])
    # a crowded column fills some tables
    column = int(rng.integers(0, length))
    maps[1:, ::2, column] = 300
    flags = rng.random((looks, length)) < 0.15 if rng.random() < 0.6 else None
    return job, maps, flags


@pytest.mark.parametrize("seed", range(12))
def test_stagger_frame_against_cell_by_cell(seed):
    rng = np.random.default_rng(900 + seed)
    job, maps, flags = random_stagger_case(rng)
    frame, decisions = run_frame(job, maps, flags, entry=4)
    peaks, entries, tables, overflow = naive_stagger(job, decisions)
    for look in range(job.looks):
        assert [tuple(c) for c in np.argwhere(frame.peaks[look])] == peaks[look]
    assert frame.entries == entries and frame.tables == tables
    assert frame.overflow == int(len(peaks[0]) > job.cap)
    assert frame.table_overflow == overflow
    for (d0, r), resolved in zip(frame.entries, frame.resolved):
        want = naive_resolution(job, d0, r, tables, flags)
        got = {k: resolved[k] for k in want}
        assert got == want


def test_random_frames_reach_every_state():
    seen = set()
    for seed in range(12):
        job, maps, flags = random_stagger_case(np.random.default_rng(900 + seed))
        frame, _ = run_frame(job, maps, flags, entry=4)
        seen |= {e["state"] for e in frame.resolved}
        seen |= {"tovf"} if frame.table_overflow else set()
        seen |= {"ovf"} if frame.overflow else set()
    assert seen == {am.ST_UNRESOLVED, am.ST_RESOLVED, am.ST_AMBIGUOUS, "tovf", "ovf"}


def stagger_cube(mem, job, targets):
    """Every cell has channel 0 = (2, 0), power 4 with CHMASK 1, and channel 1
    tagged with its look, d and r. targets gives (look, d, r, I)."""
    for look in range(job.looks):
        for d in range(job.doppler):
            for r in range(job.range):
                cell = np.zeros((am.CHANNELS, 2), dtype="<i2")
                cell[0, 0] = 2
                cell[1] = (look, d * job.range + r)
                mem.write(am.cell_address(job, look, d, r), cell.tobytes())
    for look, d, r, value in targets:
        cell = np.zeros((am.CHANNELS, 2), dtype="<i2")
        cell[0, 0] = value
        cell[1] = (look, d * job.range + r)
        mem.write(am.cell_address(job, look, d, r), cell.tobytes())


def snapshot_tag(result, job, index, look):
    base = job.snap_base + am.CELL_BYTES * (index * job.looks + look)
    data, mask = result.writes[base]
    assert mask == b"\xff" * 32
    cell = np.frombuffer(data, dtype="<i2").reshape(8, 2)
    return int(cell[1, 0]), divmod(int(cell[1, 1]), job.range)


def test_stagger_job_end_to_end():
    # D = 32 and rho = 17/16: S_1 = 2 bins. tau = 0.5 bins (raw 16) passes the
    # alias check since K_1(14) = 28 bins is 4 bins from zero.
    rows, length = 32, 16
    job = job_with(looks=2, est=am.EST_CA, range=length, doppler=rows, tr=2, gr=0, td=0,
                   gd=0, shift=0, chmask=1, cap=8, smode=1, folds=7, tau=16,
                   rho=[RHO_17_16], fuse_k=0, filter=1,
                   cube_base=[0x100000, 0x200000], dstride=[length * 768] * 2,
                   map_base=[0x300000, 0x340000], rec_base=0x400000, snap_base=0x410000)
    assert am.config_errors(job) == 0
    # u = 5 + 3*32 = 101 is 107.3125 mod 32 = 11.3 in look 1, one range up
    targets = [(0, 5, 6, 40), (1, 11, 7, 40), (0, 20, 12, 40), (1, 25, 3, 30)]
    mem = am.Memory()
    stagger_cube(mem, job, targets)
    result = am.run_job(job, mem, [8 << 16] * am.TABLE_ENTRIES)
    assert result.status == am.RES_DONE and result.record_count == 2
    assert result.status_word == am.RESULT_VALID | am.RES_DONE
    first, second = result.detections
    assert (first["d"], first["r"], first["state"], first["fold"]) == (5, 6, am.ST_RESOLVED, 3)
    assert (second["d"], second["r"], second["state"]) == (20, 12, am.ST_UNRESOLVED)
    words = record_words(result.records[0x400000])
    assert words[0] == 6 | 1 << 10 | 5 << 16 | 1 << 25
    assert words[3] == 11 | 1 << 8 and words[4:] == [1600, 1600, 0, 0]
    words = record_words(result.records[0x400020])
    assert words[0] == 12 | 20 << 16 and words[1] >> 26 == 0 and words[3] == 0
    assert words[4:] == [1600, 0, 0, 0]
    # snapshots: the matched cell of look 1, and (d0, r) when unresolved
    assert snapshot_tag(result, job, 0, 0) == (0, (5, 6))
    assert snapshot_tag(result, job, 0, 1) == (1, (11, 7))
    assert snapshot_tag(result, job, 1, 0) == (0, (20, 12))
    assert snapshot_tag(result, job, 1, 1) == (1, (20, 12))
    assert set(result.records) == {0x400000, 0x400020}
    assert len([a for a in result.writes if a >= 0x410000]) == 4 * am.CELL_BEATS

    # cap 1 keeps the first record, and the overflow shows in the status
    capped = am.run_job(job_with(**dict(vars(job), cap=1)), mem, [8 << 16] * am.TABLE_ENTRIES)
    assert capped.record_count == 1 and capped.overflow == 1
    assert capped.records == {0x400000: result.records[0x400000]}
    assert capped.status_word == am.RESULT_VALID | am.RESULT_OVF | am.RES_DONE


def test_table_overflow_in_the_status_word():
    rows, length = 32, 16
    job = job_with(looks=2, est=am.EST_CA, range=length, doppler=rows, tr=2, gr=0, td=0,
                   gd=0, chmask=1, cap=8, smode=1, folds=7, tau=16, rho=[RHO_17_16],
                   cube_base=[0x100000, 0x200000], dstride=[length * 768] * 2,
                   map_base=[0x300000, 0x340000], rec_base=0x400000, snap_base=0x410000)
    targets = [(1, d, 9, 40) for d in range(0, 27, 3)] + [(0, 5, 6, 40)]
    mem = am.Memory()
    stagger_cube(mem, job, targets)
    result = am.run_job(job, mem, [8 << 16] * am.TABLE_ENTRIES)
    assert result.table_overflow == 1 and result.record_count == 1
    assert result.status_word == am.RESULT_VALID | am.RESULT_TOVF | am.RES_DONE
    assert result.stagger.tables[1][9] == list(range(0, 22, 3))


def test_stagger_fields_do_nothing_outside_stagger_mode():
    mem = am.Memory()
    table = [8 << 16] * am.TABLE_ENTRIES
    plain = am.run_job(small_blank_job(mem), mem, table)
    other = am.run_job(small_blank_job(mem, folds=7, tau=255, rho=[RHO_9_8, 1, 2]), mem,
                       table)
    assert other.records == plain.records and other.writes == plain.writes
    assert other.detections == plain.detections and other.status_word == plain.status_word
    assert other.stagger is None
