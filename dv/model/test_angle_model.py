"""Unit tests of the angle block model against facts worked out independently."""

import math
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_angle_model as ang  # noqa: E402
import angle_scene as scene  # noqa: E402
import angle_targets as targets  # noqa: E402


def good_job(**fields):
    job = ang.AngleJob(count=4, looks=2, mask=3, na_log2=5, ne_log2=2, comp=1, slots=12,
                       dsize=128, rbase=0x1000, sbase=0x40000, abase=0x80000)
    job.scale = ang.scale_for(job.slots, job.dsize)
    for key, value in fields.items():
        setattr(job, key, value)
    return job


def bank_on(na, ne, slots=12):
    bank = ang.TableBank()
    bank.chan = [ang.chan_word(c % na, (c // na) % ne, c % slots, 1) for c in range(ang.CHANNELS)]
    return bank


# Constant tables

def rounding_distance(values):
    """Distance of x + 0.5 from the nearest integer, for each table argument x."""
    return min(abs((v + 0.5) - round(v + 0.5)) for v in values)


def test_table_values():
    assert len(ang.QUARTER) == 257 and len(ang.TWIDDLE_C) == 64 and len(ang.LOG2_T) == 65
    assert ang.QUARTER[0] == 0 and ang.QUARTER[256] == 32768 and ang.QUARTER[128] == 23170
    assert (ang.TWIDDLE_C[0], ang.TWIDDLE_S[0]) == (65536, 0)
    assert (ang.TWIDDLE_C[32], ang.TWIDDLE_S[32]) == (0, 65536)
    assert (ang.TWIDDLE_C[16], ang.TWIDDLE_S[16]) == (46341, 46341)
    assert all(-(1 << 17) <= w < (1 << 17) for w in ang.TWIDDLE_C + ang.TWIDDLE_S)
    assert ang.LOG2_T[0] == 0 and ang.LOG2_T[64] == 1 << 18 and ang.LOG2_T[32] == 153344
    assert all(b > a for a, b in zip(ang.LOG2_T, ang.LOG2_T[1:]))


def test_tables_clear_of_rounding_ties():
    # Double evaluation gives the exact table only if no argument is near a tie
    quarter = [32768 * math.sin(math.pi * i / 512) for i in range(1, 256)]
    cosines = [65536 * math.cos(2 * math.pi * k / 128) for k in range(64) if k != 32]
    sines = [65536 * math.sin(2 * math.pi * k / 128) for k in range(1, 64)]
    logs = [(1 << 18) * math.log2(1 + i / 64) for i in range(1, 64)]
    for values in (quarter, cosines, sines, logs):
        assert rounding_distance(values) > 1e-6


@pytest.mark.parametrize("k, expected", [(0, (32768, 0)), (256, (0, 32768)),
                                         (512, (-32768, 0)), (768, (0, -32768))])
def test_phasor_axes(k, expected):
    assert ang.phasor(k) == expected


def test_phasor_circle():
    for k in range(ang.BINS):
        c, n = ang.phasor(k)
        assert abs(c - 32768 * math.cos(2 * math.pi * k / 1024)) <= 0.5
        assert abs(n - 32768 * math.sin(2 * math.pi * k / 1024)) <= 0.5


# Doppler compensation

def test_scale_example():
    assert ang.scale_for(16, 256) == 0x00100000
    assert ang.scale_for(12, 256) == round(2 ** 32 / 3072)


def test_phase_step_worked_example():
    # d = 10 of D = 256 with 16 slots is 10/4096 turn a slot: u = 40,960, S = 2^20,
    # (40,960 * 65,536 * 2^20) >> 28 = 10 * 2^20; slot 3 is 30/4096 turn, k = 7.5 -> 8
    job = good_job(slots=16, dsize=256, scale=0x00100000)
    psi = ang.phase_step(job, 0, 10, 0, 0)
    assert psi == 10 << 20
    assert ang.phase_index(3, psi) == 8


def test_phase_step_quoted_figures():
    # psi = 2^25 (1/128 turn) and k = 24 for slot 3 (8.4 degrees) come from d = 32
    job = good_job(slots=16, dsize=256, scale=0x00100000)
    psi = ang.phase_step(job, 0, 32, 0, 0)
    assert psi == 1 << 25
    k = ang.phase_index(3, psi)
    assert k == 24
    assert round(360 * k / 1024, 1) == 8.4


def test_phase_step_fold_and_ratio():
    job = good_job(slots=12, dsize=128, stagger=1, rho1=81920)
    s = job.scale
    u = 4096 * 100 - 777 + 4096 * (-3) * 128
    assert ang.phase_step(job, 0, 100, -777, -3) == ((u * 65536 * s) >> 28) % (1 << 32)
    assert ang.phase_step(job, 1, 100, -777, -3) == ((u * 81920 * s) >> 28) % (1 << 32)
    job.stagger = 0
    u = 4096 * 100 - 777
    assert ang.phase_step(job, 0, 100, -777, -3) == ((u * 65536 * s) >> 28) % (1 << 32)


def test_phase_step_extremes_fit():
    job = good_job(slots=1, dsize=256, stagger=1, scale=(1 << 32) - 1, rho1=0x3FFFF)
    for d, doff, fold in ((511, 32767, 7), (0, -32768, -8)):
        psi = ang.phase_step(job, 1, d, doff, fold)
        assert 0 <= psi < 1 << 32


def test_slot_zero_identity():
    rng = np.random.default_rng(3)
    for _ in range(500):
        i, q = (int(v) for v in rng.integers(-32768, 32768, 2))
        psi = int(rng.integers(0, 1 << 32))
        assert ang.compensate(i, q, 0, psi) == (i, q)
    for i, q in ((-32768, -32768), (32767, -32768), (-32768, 32767)):
        assert ang.compensate(i, q, 0, 123456789) == (i, q)


def test_compensate_rotates_back():
    rng = np.random.default_rng(4)
    for _ in range(300):
        i, q = (int(v) for v in rng.integers(-30000, 30000, 2))
        slot = int(rng.integers(1, 16))
        psi = int(rng.integers(0, 1 << 32))
        k = ang.phase_index(slot, psi)
        assert k == round(((slot * psi) % (1 << 32)) / (1 << 22)) % 1024
        expected = complex(i, q) * np.exp(-2j * math.pi * k / 1024)
        re, im = ang.compensate(i, q, slot, psi)
        assert abs(re - expected.real) <= 1.5 and abs(im - expected.imag) <= 1.5


# Calibration and grid

def test_calibrate_saturates():
    assert ang.calibrate((46341, 0), (32767, 0)) == (32767, 0)
    assert ang.calibrate((-32768, 5), (-32768, 0)) == (32767, -5)
    assert ang.calibrate((100, -200), ang.coef_word(0, 32767)) == (200, 100)
    assert ang.calibrate((3, 4), ang.coef_word(16384, 0)) == (2, 2)


def test_grid_sums_shared_positions():
    job = good_job(comp=0, na_log2=4, ne_log2=1)
    bank = ang.TableBank()
    bank.chan = [ang.chan_word(0, 0, 0, 0)] * ang.CHANNELS
    bank.chan[0] = ang.chan_word(3, 1, 0, 1)
    bank.chan[7] = ang.chan_word(3, 1, 0, 1)
    bank.chan[9] = ang.chan_word(5, 0, 0, 1)
    bank.chan[11] = ang.chan_word(6, 0, 0, 0)
    bank.coef = [ang.coef_word(-32768, 0)] * ang.COEFS
    samples = np.zeros((ang.CHANNELS, 2), dtype=np.int64)
    samples[0] = (100, 7)
    samples[7] = (-30, 1)
    samples[9] = (5, -6)
    samples[11] = (999, 999)
    re, im = ang.build_grid(job, bank, 1, samples)
    expected_re = np.zeros((2, 16), dtype=np.int64)
    expected_im = np.zeros((2, 16), dtype=np.int64)
    expected_re[1, 3], expected_im[1, 3] = -70, -8
    expected_re[0, 5], expected_im[0, 5] = -5, 6
    assert np.array_equal(re, expected_re) and np.array_equal(im, expected_im)


def test_grid_needs_psi_with_compensation():
    with pytest.raises(ValueError):
        ang.build_grid(good_job(), bank_on(32, 4), 0, np.zeros((ang.CHANNELS, 2)))


# FFT

def reference_fft(values, n):
    """The stage loop of the specification, one butterfly at a time."""
    x = [tuple(v) for v in values]
    stages = n.bit_length() - 1
    for s in range(stages):
        h = n >> (s + 1)
        for i in range(n):
            if i % (2 * h) < h:
                a, b = x[i], x[i + h]
                x[i] = (a[0] + b[0], a[1] + b[1])
                x[i + h] = ang.twiddle_mul(a[0] - b[0], a[1] - b[1], (i % h) * 64 // h)
    rev = [int(format(k, "0%db" % stages)[::-1], 2) if stages else 0 for k in range(n)]
    return [x[rev[k]] for k in range(n)]


def test_twiddle_zero_identity():
    rng = np.random.default_rng(5)
    for a, b in rng.integers(-(1 << 24), 1 << 24, (500, 2)):
        assert ang.twiddle_mul(int(a), int(b), 0) == (int(a), int(b))


def test_twiddle_rotates():
    rng = np.random.default_rng(6)
    for _ in range(500):
        a, b = (int(v) for v in rng.integers(-(1 << 24), 1 << 24, 2))
        k = int(rng.integers(0, 64))
        expected = complex(a, b) * np.exp(-2j * math.pi * k / 128)
        re, im = ang.twiddle_mul(a, b, k)
        slack = math.sqrt(2) / 2 + abs(complex(a, b)) * math.sqrt(2) * 2 ** -17
        assert abs(complex(re, im) - expected) <= slack


@pytest.mark.parametrize("n", [1, 2, 4, 8, 16, 32, 64, 128])
def test_fft_matches_stage_loop(n):
    rng = np.random.default_rng(n)
    for _ in range(5):
        values = [tuple(int(v) for v in pair)
                  for pair in rng.integers(-(1 << 23) // n, (1 << 23) // n, (n, 2))]
        assert ang.fft_dif(values, n) == reference_fft(values, n)


@pytest.mark.parametrize("n", [1, 2, 16, 128])
def test_fft_impulse(n):
    for position in (0, n // 3, n - 1):
        values = [(0, 0)] * n
        values[position] = (12345, -678)
        out = ang.fft_dif(values, n)
        if position == 0:
            assert out == [(12345, -678)] * n
        for k, (re, im) in enumerate(out):
            expected = complex(12345, -678) * np.exp(-2j * math.pi * k * position / n)
            bound = targets.pass_bound(n.bit_length() - 1, abs(complex(12345, -678)))
            assert abs(complex(re, im) - expected) <= bound + 1e-6


@pytest.mark.parametrize("n, tone", [(16, 4), (16, 3), (128, 32), (128, 77), (64, 0)])
def test_fft_tone(n, tone):
    amplitude = 20000
    values = [(int(round(amplitude * math.cos(2 * math.pi * tone * i / n))),
               int(round(amplitude * math.sin(2 * math.pi * tone * i / n)))) for i in range(n)]
    out = np.array([complex(*v) for v in ang.fft_dif(values, n)])
    s1 = sum(abs(complex(*v)) for v in values)
    bound = targets.pass_bound(n.bit_length() - 1, s1) + n * 0.71
    assert int(np.argmax(np.abs(out))) == tone
    assert abs(out[tone] - n * amplitude) <= bound
    others = np.delete(out, tone)
    assert np.abs(others).max() <= bound


def test_fft_against_double_precision():
    rng = np.random.default_rng(7)
    for n_log2 in range(8):
        n = 1 << n_log2
        for _ in range(20):
            data = rng.integers(-(1 << 23) // n, (1 << 23) // n, (n, 2))
            values = [tuple(int(v) for v in pair) for pair in data]
            out = np.array([complex(*v) for v in ang.fft_dif(values, n)])
            exact = np.fft.fft(data[:, 0] + 1j * data[:, 1])
            s1 = np.abs(data[:, 0] + 1j * data[:, 1]).sum()
            assert np.abs(out - exact).max() <= targets.pass_bound(n_log2, s1) + 1e-6


def test_transform_2d_against_double_precision():
    rng = np.random.default_rng(8)
    for na_log2 in range(4, 8):
        for ne_log2 in range(4):
            na, ne = 1 << na_log2, 1 << ne_log2
            re = rng.integers(-8000, 8000, (ne, na))
            im = rng.integers(-8000, 8000, (ne, na))
            f_re, f_im = ang.transform_2d((re, im), na, ne)
            rows = [ang.fft_dif(list(zip(re[e], im[e])), na) for e in range(ne)]
            for a in range(na):
                column = ang.fft_dif([rows[e][a] for e in range(ne)], ne)
                assert [(int(f_re[e, a]), int(f_im[e, a])) for e in range(ne)] == column
            exact = np.fft.fft2(re + 1j * im)
            s1 = np.abs(re + 1j * im).sum()
            bound = targets.error_bound(na_log2, ne_log2, s1)
            assert np.abs(f_re + 1j * f_im - exact).max() <= bound


def test_fft_range_check_raises():
    with pytest.raises(ang.RangeError):
        ang.fft_dif([((1 << 24) - 1, 0), ((1 << 24) - 1, 0)], 2)
    with pytest.raises(ang.RangeError):
        ang.transform_2d((np.full((1, 16), 1 << 23), np.zeros((1, 16))), 16, 1)
    full = np.full((1, 16), (1 << 24) - 1)
    with pytest.raises(ang.RangeError):
        ang.power_map([(full, full)] * 4)


def test_dc_bin_is_exact_at_full_scale():
    # Bin (0, 0) takes only sums, so it is the exact total of the grid
    job = good_job(comp=0, looks=4, mask=0xF, count=1, na_log2=7, ne_log2=3)
    bank = bank_on(128, 8)
    samples = np.full((ang.CHANNELS, 2), 32767, dtype=np.int64)
    spectra = []
    for look in range(4):
        grid = ang.build_grid(job, bank, look, samples)
        spectra.append(ang.transform_2d(grid, 128, 8))
    power = ang.power_map(spectra)
    y = (32767 * 32767 + (1 << 14)) >> 15
    assert int(power[0, 0]) == 4 * 2 * (ang.CHANNELS * y) ** 2
    assert int(power.max()) < 1 << 49


# Peaks

def brute_neighbours(a, e, na, ne):
    cells = {((a + i) % na, (e + k) % ne) for i in (-1, 0, 1) for k in (-1, 0, 1)}
    cells.discard((a, e))
    return cells


def brute_peaks(power, na, ne, thr):
    order = [(a, e) for a in range(na) for e in range(ne)]
    local = [(a, e) for a, e in order
             if all(power[e2][a2] < power[e][a]
                    or (power[e2][a2] == power[e][a] and (a2, e2) > (a, e))
                    for a2, e2 in brute_neighbours(a, e, na, ne))]
    best = max(order, key=lambda b: (power[b[1]][b[0]], -order.index(b)))
    rest = [b for b in local if b != best]
    if not rest:
        return best, None, False
    second = max(rest, key=lambda b: (power[b[1]][b[0]], -order.index(b)))
    valid = power[second[1]][second[0]] * 65536 >= thr * power[best[1]][best[0]]
    return best, second, valid


@pytest.mark.parametrize("na, ne", [(16, 1), (16, 2), (16, 4), (32, 8), (128, 1)])
def test_peaks_against_brute_force(na, ne):
    rng = np.random.default_rng(na * 10 + ne)
    for trial in range(60):
        top = 3 if trial % 2 else 1000
        power = rng.integers(0, top, (ne, na)).astype(np.int64)
        thr = int(rng.integers(0, 65536))
        assert ang.find_peaks(power, na, ne, thr) == brute_peaks(power.tolist(), na, ne, thr)
        for a, e in [(int(rng.integers(0, na)), int(rng.integers(0, ne))) for _ in range(10)]:
            expected = all(power[e2, a2] < power[e, a]
                           or (power[e2, a2] == power[e, a] and (a2, e2) > (a, e))
                           for a2, e2 in brute_neighbours(a, e, na, ne))
            assert ang.is_local_max(power, a, e, na, ne) == expected


def test_neighbour_counts():
    assert len(ang.neighbour_steps(16, 1)) == 2
    assert len(ang.neighbour_steps(16, 2)) == 5
    assert len(ang.neighbour_steps(16, 4)) == 8


def test_second_peak_on_one_row():
    # Ne = 1: a bin is never its own neighbour, so a second target is found
    power = np.zeros((1, 128), dtype=np.int64)
    power[0, 20], power[0, 21], power[0, 19] = 1000, 400, 300
    power[0, 90], power[0, 91] = 700, 100
    assert ang.find_peaks(power, 128, 1, 0) == ((20, 0), (90, 0), True)


def test_second_peak_on_two_rows():
    # Ne = 2: the other row is one neighbour, compared once
    power = np.zeros((2, 16), dtype=np.int64)
    power[0, 3], power[1, 3] = 900, 500
    power[1, 11], power[0, 11] = 600, 599
    assert ang.find_peaks(power, 16, 2, 0) == ((3, 0), (11, 1), True)
    assert ang.is_local_max(power, 3, 0, 16, 2)
    assert not ang.is_local_max(power, 3, 1, 16, 2)


def test_second_peak_threshold():
    power = np.zeros((1, 16), dtype=np.int64)
    power[0, 2], power[0, 9] = 1 << 20, (1 << 20) - 16
    assert ang.find_peaks(power, 16, 1, 65535)[2] is True
    power[0, 9] = (1 << 20) - 17
    assert ang.find_peaks(power, 16, 1, 65535)[2] is False
    assert ang.find_peaks(power, 16, 1, 0)[2] is True

    # A flat zero stretch still has its first bin as a local maximum
    power[0, 9] = 0
    assert ang.find_peaks(power, 16, 1, 0) == ((2, 0), (0, 0), True)
    assert ang.find_peaks(power, 16, 1, 1) == ((2, 0), (0, 0), False)
    power = np.array([[100 - min((a - 2) % 16, (2 - a) % 16) for a in range(16)]])
    assert ang.find_peaks(power, 16, 1, 0) == ((2, 0), None, False)


def test_ties_go_to_the_first_bin():
    power = np.full((4, 16), 5, dtype=np.int64)
    assert ang.find_peaks(power, 16, 4, 0) == ((0, 0), None, False)
    power[2, 7] = power[1, 12] = 9
    assert ang.find_peaks(power, 16, 4, 0) == ((7, 2), (12, 1), True)


# Offsets and dB

def test_offset_against_double_precision():
    rng = np.random.default_rng(9)
    for _ in range(20000):
        scale = 1 << int(rng.integers(1, 49))
        p0 = int(rng.integers(1, scale + 1))
        pm, pp = (int(v) for v in rng.integers(0, p0 + 1, 2))
        c = 2 * p0 - pm - pp
        offset = ang.axis_offset(pm, p0, pp)
        if c == 0:
            assert offset == 0
            continue
        assert abs(offset - 4096 * (pp - pm) / (2 * c)) <= 1
        assert abs(offset) <= 2048


def test_offset_cases():
    assert ang.axis_offset(10, 10, 10) == 0
    assert ang.axis_offset(11, 10, 0) == 0
    assert ang.axis_offset(0, 10, 11) == 0
    assert ang.axis_offset(5, 10, 5) == 0
    assert ang.axis_offset(0, 10, 10) == 2048
    assert ang.axis_offset(10, 10, 0) == -2048
    assert ang.axis_offset(0, 4, 2) == 683      # 4096*2/12 = 682.67
    assert ang.axis_offset(2, 4, 0) == -683
    assert ang.axis_offset(4, 10, 6) == 410     # 409.6
    assert ang.axis_offset(0, 5, 2) == 512      # exactly


def test_elevation_offset_off_on_short_axes():
    power = np.arange(32, dtype=np.int64).reshape(2, 16) * 7 + 1
    power[0, 5] = 10000
    assert ang.peak_offsets(power, 5, 0, 16, 2)[1] == 0
    power = np.ones((4, 16), dtype=np.int64)
    power[1, 5], power[0, 5], power[2, 5] = 100, 60, 20
    assert ang.peak_offsets(power, 5, 1, 16, 4) == (0, -683)


def test_db_against_double_precision():
    rng = np.random.default_rng(10)
    values = [1, 2, 3, 4, 5, 1000, (1 << 49) - 1]
    values += [(1 << k) + d for k in range(1, 49) for d in (-1, 0, 1)]
    values += [int(v) for v in rng.integers(1, 1 << 62, 20000) >> rng.integers(13, 62, 20000)
               if v > 0]
    for p in values:
        assert abs(ang.power_db(p) - 2560 * math.log10(p)) <= 2, p
    assert ang.power_db(0) == 0
    assert ang.power_db(1) == 0
    assert ang.power_db(10) == 2560


# Looks used

def cword(d=0, matched=0, blank=0, state=0, fold=0):
    words = scene.cfar_words(d=d, matched=matched, blank=blank, state=state, fold=fold)
    return words[0], words[1]


@pytest.mark.parametrize("fields, record, expected", [
    (dict(looks=4, mask=0xF), dict(), 0xF),
    (dict(looks=2, mask=0x3), dict(), 0x3),
    (dict(looks=4, mask=0xA), dict(), 0xA),
    (dict(looks=4, mask=0xF), dict(blank=0x5), 0xA),
    (dict(looks=3, mask=0x7), dict(blank=0xF), 0x0),
    (dict(looks=4, mask=0xF, stagger=1), dict(matched=7, state=0), 0x1),
    (dict(looks=4, mask=0xF, stagger=1), dict(matched=5, state=1), 0xB),
    (dict(looks=4, mask=0xF, stagger=1), dict(matched=2, state=2), 0x5),
    (dict(looks=4, mask=0xF, stagger=1), dict(matched=7, state=3), 0x1),
    (dict(looks=4, mask=0xF, stagger=1), dict(matched=7, state=1, blank=1), 0xE),
    (dict(looks=4, mask=0xE, stagger=1), dict(matched=0, state=1), 0x0),
    (dict(looks=2, mask=0x3, stagger=1), dict(matched=7, state=1), 0x3),
    (dict(looks=4, mask=0xF, stagger=0), dict(matched=0, state=0), 0xF),
])
def test_looks_used(fields, record, expected):
    job = good_job(**fields)
    assert ang.looks_used(job, *cword(**record)) == expected


# Config check

def test_config_clean():
    assert ang.config_errors(good_job(), bank_on(32, 4)) == 0


@pytest.mark.parametrize("fields, bit", [
    (dict(count=0), ang.CFG_COUNT),
    (dict(count=4097), ang.CFG_COUNT),
    (dict(count=8191), ang.CFG_COUNT),
    (dict(looks=0, mask=0), ang.CFG_LOOKS),
    (dict(looks=5, mask=0), ang.CFG_LOOKS),
    (dict(looks=2, mask=0x4), ang.CFG_MASK),
    (dict(looks=1, mask=0x8), ang.CFG_MASK),
    (dict(na_log2=6, ne_log2=4), ang.CFG_GRID),
    (dict(slots=17), ang.CFG_COMP),
    (dict(dsize=0), ang.CFG_COMP),
    (dict(dsize=257), ang.CFG_COMP),
    (dict(rbase=0x1010), ang.CFG_ALIGN),
    (dict(sbase=0x40004), ang.CFG_ALIGN),
    (dict(abase=0x80001), ang.CFG_ALIGN),
])
def test_config_bit(fields, bit):
    assert ang.config_errors(good_job(**fields), bank_on(32, 4)) == 1 << bit


def test_config_edges_pass():
    bank = bank_on(32, 4)
    for fields in (dict(count=4096), dict(count=1), dict(looks=4, mask=0xF),
                   dict(looks=1, mask=1), dict(looks=2, mask=0), dict(slots=16),
                   dict(dsize=256), dict(dsize=1), dict(comp=0, slots=0, dsize=0),
                   dict(na_log2=7, ne_log2=3)):
        assert ang.config_errors(good_job(**fields), bank) == 0, fields


def test_config_grid_and_position():
    bank = bank_on(32, 4)
    # Too small an azimuth size also puts enabled channels off the grid
    assert ang.config_errors(good_job(na_log2=3), bank) == (1 << ang.CFG_GRID) | (1 << ang.CFG_POS)
    assert ang.config_errors(good_job(na_log2=4), bank) == 1 << ang.CFG_POS
    assert ang.config_errors(good_job(ne_log2=1), bank) == 1 << ang.CFG_POS
    assert ang.config_errors(good_job(slots=11), bank) == 1 << ang.CFG_POS
    assert ang.config_errors(good_job(slots=11, comp=0), bank) == 0
    assert ang.config_errors(good_job(slots=0), bank) == (1 << ang.CFG_COMP) | (1 << ang.CFG_POS)
    bank.chan[5] = ang.chan_word(100, 0, 0, 0)
    assert ang.config_errors(good_job(), bank) == 0
    bank.chan[5] = ang.chan_word(100, 0, 0, 1)
    assert ang.config_errors(good_job(), bank) == 1 << ang.CFG_POS
    bank.chan[5] = ang.chan_word(0, 4, 0, 1)
    assert ang.config_errors(good_job(), bank) == 1 << ang.CFG_POS
    bank.chan[5] = ang.chan_word(0, 0, 12, 1)
    assert ang.config_errors(good_job(), bank) == 1 << ang.CFG_POS


def test_config_all_together():
    job = good_job(count=0, looks=0, mask=1, na_log2=0, ne_log2=5, slots=0, rbase=1)
    assert ang.config_errors(job, bank_on(32, 4)) == 0x7F


def test_config_failure_reads_and_writes_nothing():
    result = ang.run_angle_job(good_job(count=0), [bank_on(32, 4)] * 2, scene.new_memory())
    assert (result.code, result.cfg_err, result.reads, result.records, result.count) == \
        (ang.CODE_CONFIG, 1 << ang.CFG_COUNT, [], [], 0)


# Registers and records

def test_job_registers():
    job = ang.AngleJob(count=4096, looks=3, mask=0x5, stagger=1, bank=1, comp=1,
                       na_log2=6, ne_log2=2, slots=16, dsize=256, scale=0x00100000,
                       thr=0xFFFF, tag=0xBEEF, rho1=0x3FFFF, rho2=0x14000, rho3=1,
                       rbase=0xAB_1234_5660, sbase=0x01_0000_0020, abase=0xFF_FFFF_FFE0)
    regs = dict(job.regs())
    assert regs[0x100] == 4096 | 3 << 16 | 5 << 20 | 1 << 24 | 1 << 25 | 1 << 26
    assert regs[0x104] == 6 | 2 << 4
    assert regs[0x108] == 16 | 256 << 16
    assert (regs[0x10C], regs[0x110], regs[0x114]) == (0x00100000, 0xFFFF, 0xBEEF)
    assert (regs[0x118], regs[0x11C], regs[0x120]) == (0x3FFFF, 0x14000, 1)
    assert (regs[0x128], regs[0x12C]) == (0x12345660, 0xAB)
    assert (regs[0x130], regs[0x134]) == (0x00000020, 0x01)
    assert (regs[0x138], regs[0x13C]) == (0xFFFFFFE0, 0xFF)
    assert ang.AngleJob.from_regs(job.regs()) == job


def test_table_writes():
    bank = bank_on(32, 4)
    writes = bank.table_writes(1)
    assert writes[0] == (0x38, 0x2000) and writes[193] == (0x38, 0x3000)
    assert len(writes) == 2 + 192 + 768
    assert writes[1] == (0x3C, bank.chan[0]) and writes[194] == (0x3C, bank.coef[0])


def test_angle_record_layout():
    words = ang.angle_record(4095, 0b1010, 0x12345678, 0x9ABCDEF0,
                             (127, 7, 0xFFFF, -2048, 2047), (5, 3, 300, -1, 1))
    assert words == [0b1010 | 1 << 5 | 1 << 6 | 4095 << 16,
                     127 | 7 << 8 | 0xFFFF << 16,
                     0xF800 | 0x07FF << 16,
                     5 | 3 << 8 | 300 << 16,
                     0xFFFF | 1 << 16,
                     0x12345678, 0x9ABCDEF0, 0]
    data = ang.record_bytes(words)
    assert len(data) == 32 and data[:4] == words[0].to_bytes(4, "little")
    fields = ang.decode_angle_record(data)
    assert fields["peak1"] == dict(az=127, el=7, db=0xFFFF, aoff=-2048, eoff=2047)


def test_angle_record_empty_and_single():
    assert ang.angle_record(7, 0, 0xF0000000, 5) == [1 << 4 | 7 << 16, 0, 0, 0, 0,
                                                      0xF0000000, 5, 0]
    words = ang.angle_record(1, 1, 0, 0, (9, 0, 100, 3, 0))
    assert words[0] == 1 | 1 << 5 | 1 << 16 and words[3] == words[4] == 0


# Whole job

def scene_job(**fields):
    job = good_job(**fields)
    array = scene.VirtualArray()
    bank = scene.make_bank(array, job.na, job.ne)
    return job, array, bank


def test_job_reads_and_records():
    job, array, bank = scene_job(count=5, looks=3, mask=0x7, comp=0, na_log2=7, ne_log2=3,
                                 rbase=0xFF_FFFF_FFC0, sbase=0x3E00, abase=0x100)
    records = [dict(targets=[scene.Target(fa=0.1, fe=0.25, amplitude=4000)], blank=blank)
               for blank in (0, 0x2, 0x7, 0x8, 0x5)]
    mem = scene.write_scene(scene.new_memory(), job, array, records, np.random.default_rng(1))
    result = ang.run_angle_job(job, [bank, ang.TableBank()], mem)
    assert result.code == ang.CODE_DONE and result.count == 5
    expected = []
    for j, blank in enumerate((0, 0x2, 0x7, 0x8, 0x5)):
        expected.append((0, (job.rbase + 32 * j) % (1 << 40), 1))
        for look in range(3):
            if not (0x7 & ~blank) >> look & 1:
                continue
            start = 0x3E00 + 768 * (3 * j + look)
            end = start + 768
            if start // 4096 != (end - 1) // 4096:
                split = (end // 4096) * 4096
                expected += [(1, start, (split - start) // 32), (1, split, (end - split) // 32)]
            else:
                expected.append((1, start, 24))
    assert result.reads == expected
    assert any(beats < 24 for arid, _, beats in result.reads if arid == 1)
    assert [address for address, _ in result.records] == [0x100 + 32 * j for j in range(5)]
    fields = [ang.decode_angle_record(data) for _, data in result.records]
    assert [f["looks"] for f in fields] == [0x7, 0x5, 0x0, 0x7, 0x2]
    assert fields[2]["empty"] == 1 and fields[2]["words"][1:5] == [0, 0, 0, 0]
    for f in fields[:2] + fields[3:]:
        assert (f["empty"], f["valid1"]) == (0, 1)
        assert (f["peak1"]["az"], f["peak1"]["el"]) == (round(0.1 * 128), 2)
    assert [f["index"] for f in fields] == list(range(5))
    assert fields[1]["cword0"] == scene.cfar_words(blank=2, range_index=1)[0]


def test_two_targets_on_one_row():
    job, array, bank = scene_job(count=1, looks=1, mask=1, comp=0, na_log2=7, ne_log2=0)
    targets_ = [scene.Target(fa=scene.frequency_of_bin(20, 128), amplitude=5000, phase=0),
                scene.Target(fa=scene.frequency_of_bin(70, 128), amplitude=3000, phase=1)]
    mem = scene.write_scene(scene.new_memory(), job, array, [dict(targets=targets_)])
    record = ang.decode_angle_record(ang.run_angle_job(job, [bank, bank], mem).records[0][1])
    assert (record["valid1"], record["valid2"]) == (1, 1)
    assert (record["peak1"]["az"], record["peak2"]["az"]) == (20, 70)
    assert record["peak1"]["db"] - record["peak2"]["db"] == pytest.approx(256 * 20 * math.log10(5 / 3), abs=64)


def test_two_targets_on_two_rows():
    job, array, bank = scene_job(count=1, looks=1, mask=1, comp=0, na_log2=4, ne_log2=1)
    targets_ = [scene.Target(fa=scene.frequency_of_bin(3, 16), fe=0.0, amplitude=6000, phase=0),
                scene.Target(fa=scene.frequency_of_bin(11, 16), fe=0.5, amplitude=4000, phase=2)]
    mem = scene.write_scene(scene.new_memory(), job, array, [dict(targets=targets_)])
    record = ang.decode_angle_record(ang.run_angle_job(job, [bank, bank], mem).records[0][1])
    assert record["valid2"] == 1
    assert (record["peak1"]["az"], record["peak1"]["el"]) == (3, 0)
    assert (record["peak2"]["az"], record["peak2"]["el"]) == (11, 1)


def moving_case(comp, stagger, fold_field, d=77, doff=1234, fold=2):
    job = good_job(count=2, looks=2, mask=3, comp=comp, stagger=stagger, na_log2=6,
                   ne_log2=2, slots=12, dsize=128, rho1=81920)
    job.scale = ang.scale_for(12, 128)
    array = scene.VirtualArray()
    bank = scene.make_bank(array, job.na, job.ne)
    target = dict(fa=scene.frequency_of_bin(40, 64), fe=scene.frequency_of_bin(1, 4),
                  amplitude=3000, phase=0.3)
    static = scene.Target(**target)
    moving = scene.Target(d=d, doff=doff, fold=fold, **target)
    records = [dict(targets=[static], d=0, doff=0, fold=0, state=1, matched=7),
               dict(targets=[moving], fold=fold_field, state=1, matched=7)]
    mem = scene.write_scene(scene.new_memory(), job, array, records)
    result = ang.run_angle_job(job, [bank, bank], mem, keep=True)
    return [ang.decode_angle_record(data) for _, data in result.records], result


def test_compensation_removes_slot_phase():
    (static, moving), result = moving_case(comp=1, stagger=1, fold_field=2)
    assert (static["peak1"]["az"], static["peak1"]["el"]) == (40, 1)
    assert (moving["peak1"]["az"], moving["peak1"]["el"]) == (40, 1)
    assert moving["looks"] == 0x3
    assert abs(moving["peak1"]["db"] - static["peak1"]["db"]) <= 3
    assert result.fields[1]["psi"][1] != result.fields[1]["psi"][0]


def test_without_compensation_the_target_splits():
    (static, moving), _ = moving_case(comp=0, stagger=1, fold_field=2)
    assert moving["peak1"]["db"] < static["peak1"]["db"] - 256 * 3


def test_compensation_needs_the_fold():
    (static, moving), _ = moving_case(comp=1, stagger=0, fold_field=2)
    assert moving["peak1"]["db"] < static["peak1"]["db"] - 256 * 3
    (static, moving), _ = moving_case(comp=1, stagger=1, fold_field=-1)
    assert moving["peak1"]["db"] < static["peak1"]["db"] - 256 * 3


def test_full_size_job_is_quick():
    import time
    job, array, bank = scene_job(count=256, looks=4, mask=0xF, na_log2=7, ne_log2=3,
                                 rho1=70000, rho2=80000, rho3=90000)
    rng = np.random.default_rng(2)
    records = [dict(targets=[scene.Target(fa=rng.uniform(-0.5, 0.5), fe=rng.uniform(-0.5, 0.5),
                                          amplitude=2000, d=int(rng.integers(0, 128)))],
                    noise=30) for _ in range(256)]
    mem = scene.write_scene(scene.new_memory(), job, array, records, rng)
    start = time.process_time()
    result = ang.run_angle_job(job, [bank, bank], mem)
    assert result.count == 256 and len(result.records) == 256
    # 4,096 records of this kind must take under 60 s
    assert (time.process_time() - start) * 16 < 60
