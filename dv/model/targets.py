#!/usr/bin/env python3
"""Detection targets measured on the reference model's integer decision path."""

import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_model as am  # noqa: E402
import thresholds  # noqa: E402

DESIGN_PFA = 1e-4
NOISE_MEAN = 1 << 10
FRACTION_BITS = 8
ROW_CELLS = 512
TOTAL_CELLS = 10_000_000
CHUNK_ROWS = 1000
PFA_TOLERANCE = 0.10
PD_TOLERANCE = 0.02
PD_TRIALS = 200_000
SNR_DB = (5.0, 10.0, 13.0, 16.0, 20.0)
CLUTTER_SHIFTS = (3, 5)
CLUTTER_CELLS = 100_000
CLUTTER_FRAMES = 200
SETTLE_WEIGHTS = 20
CROSS_TR = 4
CROSS_TD = 4
CROSS_K = 12
CROSS_ROWS = 250


def map_words(rng, shape, mean):
    """Exponential cells of the given mean in map LSBs, rounded as the
    integrator rounds (half to even) from a fixed-point power."""
    power = rng.exponential(mean * (1 << FRACTION_BITS), size=shape)
    return am.round_half_even_shift(np.floor(power).astype(np.int64), FRACTION_BITS)


def table_for(job, pfa):
    entries = thresholds.row_entries(job, pfa, NOISE_MEAN)
    table = [None] * am.TABLE_ENTRIES
    for n in range(am.TROW_ENTRIES):
        table[n] = entries.get(n, am.TENTRY_MAX)
    return table


def false_alarm_rates(rng):
    """Rate of declared cells for CA, GO, SO and OS on homogeneous rows."""
    jobs = {
        "CA": am.Job(est=am.EST_CA, range=ROW_CELLS, tr=8, gr=1, td=0, gd=0),
        "GO": am.Job(est=am.EST_GO, range=ROW_CELLS, tr=8, gr=1, td=0, gd=0),
        "SO": am.Job(est=am.EST_SO, range=ROW_CELLS, tr=8, gr=1, td=0, gd=0),
        "OS": am.Job(est=am.EST_OS, range=ROW_CELLS, tr=8, gr=1, td=0, gd=0, osk=12),
    }
    tables = {name: table_for(job, DESIGN_PFA) for name, job in jobs.items()}
    counts = dict.fromkeys(jobs, 0)
    rows_total = -(-TOTAL_CELLS // ROW_CELLS)
    done = 0
    while done < rows_total:
        rows = min(CHUNK_ROWS, rows_total - done)
        power = map_words(rng, (rows, ROW_CELLS), NOISE_MEAN)
        sums = am.window_sums(power, 8, 1, 0, 0, am.WORD_MAX)
        for name, job in jobs.items():
            z, m, n = am.estimate(job, sums, power)
            multiplier = am.table_lookup(tables[name], 0, n)
            decided = am.test_decision(power, m, am.cut_scale(job.est), multiplier, z)
            counts[name] += int(decided.sum())
        done += rows
    cells = rows_total * ROW_CELLS
    return {name: counts[name] / cells for name in jobs}, cells


def os_product(multiplier, cells, rank):
    """prod over i < rank of (n-i)/(n-i+T)."""
    return math.prod((cells - i) / (cells - i + multiplier) for i in range(rank))


def os2d_false_alarm_rate(rng):
    """OS2D rate over homogeneous maps of 512 range cells, edges included, and
    the OS product of every cell's own n, k' and entry, averaged over the cells.

    Each block of rows is a map of its own, so its Doppler arms wrap within it.
    """
    job = am.Job(est=am.EST_OS2D, range=ROW_CELLS, doppler=CROSS_ROWS, tr=CROSS_TR,
                 gr=1, td=CROSS_TD, gd=1, osk=CROSS_K)
    if am.config_errors(job):
        raise SystemExit("the OS2D map is not a job the block could run")
    table = table_for(job, DESIGN_PFA)
    span = 2 * CROSS_TR + 2 * CROSS_TD
    blocks = -(-TOTAL_CELLS // (CROSS_ROWS * ROW_CELLS))
    count = 0
    expected = 0.0
    for _ in range(blocks):
        power = map_words(rng, (CROSS_ROWS, ROW_CELLS), NOISE_MEAN)
        sums = am.window_sums(power, job.tr, job.gr, job.td, job.gd, am.WORD_MAX)
        z, m, n = am.estimate(job, sums, power)
        multiplier = am.table_lookup(table, 0, n)
        decided = am.test_decision(power, m, am.cut_scale(job.est), multiplier, z)
        count += int(decided.sum())
        cells, often = np.unique(n, return_counts=True)
        for cell_count, times in zip(cells.tolist(), often.tolist()):
            rank = -(-CROSS_K * cell_count // span)
            expected += times * os_product(table[cell_count] / 65536.0, cell_count, rank)
    total = blocks * CROSS_ROWS * ROW_CELLS
    interior = os_product(table[span] / 65536.0, span, CROSS_K)
    return count / total, expected / total, interior, total


def interior_trials(rng, trials, snr, looks):
    """Maps (looks, trials, 17): 16 noise cells around a Swerling 1 CUT at 8."""
    maps = map_words(rng, (looks, trials, 17), NOISE_MEAN)
    maps[:, :, 8] = map_words(rng, (looks, trials), NOISE_MEAN * (1.0 + snr))
    return maps


def detection_probability(rng, snr_db, looks, fuse_k, pfa_look):
    """Measured fused detection probability of an interior CUT, and the closed
    form [1 + T/(1+S)]^-N with T on the window sum (Adaptive Cell-Averaging CFAR
    Radar Signal Detection, section 2.3), raised to the look count for the AND
    rule's product form (section 4.2-1)."""
    job = am.Job(est=am.EST_CA, looks=looks, fuse_k=fuse_k, range=17,
                 doppler=PD_TRIALS, tr=8, gr=0, td=0, gd=0)
    table = table_for(job, pfa_look)
    snr = 10.0 ** (snr_db / 10.0)
    maps = interior_trials(rng, PD_TRIALS, snr, looks)
    decisions = am.decide(job, maps, table)
    measured = float(decisions.fused[:, 8].mean())
    report_t = table[16] / 65536.0 / 16.0
    single = (1.0 + report_t / (1.0 + snr)) ** -16
    return measured, single ** looks if fuse_k == looks else None


def clutter_map_rates(rng, shift, tc):
    """Clutter-test alarm rate and Swerling 1 detection rates of one shift.

    The map starts from an Init frame and settles over 20/w noise frames, after
    which the alarms of CLUTTER_FRAMES frames are counted. A last frame then
    puts a one-frame target in every cell, each SNR on its own share of the
    cells, against the steady-state map that never saw a target. No frame
    follows it, so the target never reaches a measured map.
    """
    cells = CLUTTER_CELLS
    level = am.clutter_init(map_words(rng, cells, NOISE_MEAN))
    for _ in range(SETTLE_WEIGHTS << shift):
        level = am.clutter_update(map_words(rng, cells, NOISE_MEAN), level, shift)

    alarms = 0
    for _ in range(CLUTTER_FRAMES):
        cut = map_words(rng, cells, NOISE_MEAN)
        alarms += int(am.clutter_test(cut, level, tc).sum())
        level = am.clutter_update(cut, level, shift)

    group = np.arange(cells) % len(SNR_DB)
    gain = 1.0 + 10.0 ** (np.asarray(SNR_DB)[group] / 10.0)
    cut = map_words(rng, cells, NOISE_MEAN * gain)
    detected = am.clutter_test(cut, level, tc)
    detection = [float(detected[group == index].mean()) for index in range(len(SNR_DB))]
    return alarms / (cells * CLUTTER_FRAMES), cells * CLUTTER_FRAMES, detection


def main():
    start = time.time()
    rng = np.random.default_rng(20240)
    passed = failed = 0

    def verdict(ok, text):
        nonlocal passed, failed
        print("%s %s" % ("PASS" if ok else "FAIL", text))
        if ok:
            passed += 1
        else:
            failed += 1

    rates, cells = false_alarm_rates(rng)
    for name, rate in rates.items():
        error = rate / DESIGN_PFA - 1.0
        verdict(abs(error) <= PFA_TOLERANCE,
                "pfa %-2s N=16 %d cells: %.4e (design %.0e, %+.1f%%, limit 10%%)"
                % (name, cells, rate, DESIGN_PFA, 100 * error))

    # Own generator, so the figures above and below keep their draws
    cross_start = time.time()
    rate, expected, interior, cells = os2d_false_alarm_rate(np.random.default_rng(20241))
    error = rate / expected - 1.0
    verdict(abs(error) <= PFA_TOLERANCE,
            "pfa OS2D N=16 K=12 %d cells: %.4e (OS product %.4e, interior %.4e, "
            "%+.1f%%, limit 10%%; design %.0e, %+.1f%%)"
            % (cells, rate, expected, interior, 100 * error, DESIGN_PFA,
               100 * (rate / DESIGN_PFA - 1.0)))
    print("OS2D: %.1f s" % (time.time() - cross_start))

    for snr_db in SNR_DB:
        measured, expected = detection_probability(rng, snr_db, 1, 1, DESIGN_PFA)
        verdict(abs(measured - expected) <= PD_TOLERANCE,
                "pd CA N=16 SNR %4.1f dB: %.4f (closed form %.4f, limit 0.02)"
                % (snr_db, measured, expected))

    look_pfa = math.sqrt(DESIGN_PFA)
    for snr_db in SNR_DB:
        measured, expected = detection_probability(rng, snr_db, 2, 2, look_pfa)
        verdict(abs(measured - expected) <= PD_TOLERANCE,
                "pd AND two looks N=16 SNR %4.1f dB: %.4f (product form %.4f, limit 0.02)"
                % (snr_db, measured, expected))

    for shift in CLUTTER_SHIFTS:
        clutter_start = time.time()
        tc = thresholds.clutter_entry(DESIGN_PFA, shift)
        multiplier = tc / 65536.0
        rate, cell_frames, detection = clutter_map_rates(rng, shift, tc)
        expected = thresholds.pfa_clutter_map(multiplier, shift)
        error = rate / expected - 1.0
        verdict(abs(error) <= PFA_TOLERANCE,
                "pfa clutter map s=%d Tc %06X %d cell-frames: %.4e "
                "(product %.4e, %+.1f%%, limit 10%%)"
                % (shift, tc, cell_frames, rate, expected, 100 * error))
        for snr_db, measured in zip(SNR_DB, detection):
            snr = 10.0 ** (snr_db / 10.0)
            expected = thresholds.pfa_clutter_map(multiplier / (1.0 + snr), shift)
            verdict(abs(measured - expected) <= PD_TOLERANCE,
                    "pd clutter map s=%d SNR %4.1f dB: %.4f (product %.4f, limit 0.02)"
                    % (shift, snr_db, measured, expected))
        print("clutter map s=%d: %.1f s" % (shift, time.time() - clutter_start))

    print("elapsed %.1f s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
