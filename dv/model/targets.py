#!/usr/bin/env python3
"""Detection targets measured on the reference model's integer decision path."""

import argparse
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
STAGGER_DOPPLER = 256
STAGGER_RANGE = 512
STAGGER_RHO = 17 << 12
STAGGER_FOLDS = 7
STAGGER_TAU = 40
STAGGER_SNR_DB = 20.0
STAGGER_SPACING = 20
STAGGER_TARGETS = 10_000
STAGGER_LIMIT = 0.99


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


def stagger_frame_maps(rng, job, targets):
    """Two look maps of complex Gaussian noise with point targets added.

    A target at unwrapped look-0 position u sits at u mod D in look 0 and at
    u*rho mod D in look 1. Its power is split linearly over the two nearest bins
    and each share is added to the noise with a random phase.
    """
    shape = (job.looks, job.doppler, job.range)
    scale = math.sqrt(NOISE_MEAN / 2.0)
    field = rng.normal(0.0, scale, shape) + 1j * rng.normal(0.0, scale, shape)
    power = NOISE_MEAN * 10.0 ** (STAGGER_SNR_DB / 10.0)
    rho = job.rho[0] / 65536.0
    for u, r in targets:
        for look, where in ((0, u % job.doppler), (1, u * rho % job.doppler)):
            low = math.floor(where)
            share = where - low
            for d, weight in ((low, 1.0 - share), (low + 1, share)):
                phase = np.exp(2j * math.pi * rng.random())
                field[look, d % job.doppler, r] += math.sqrt(power * weight) * phase
    cells = np.abs(field) ** 2
    return am.round_half_even_shift(np.floor(cells * (1 << FRACTION_BITS)).astype(np.int64),
                                    FRACTION_BITS)


def stagger_resolution(rng, count):
    """Targets at uniform random folds -M to M and uniform positions within the
    fold, one a range column at a time, separated beyond the range window. A target
    counts when both looks detect it at one of its two bins, and it is right when
    its look-0 record is RESOLVED at the fold that puts d0 + m*D within a bin of
    u."""
    job = am.Job(looks=2, est=am.EST_CA, range=STAGGER_RANGE, doppler=STAGGER_DOPPLER,
                 tr=8, gr=1, td=0, gd=0, smode=1, folds=STAGGER_FOLDS, tau=STAGGER_TAU,
                 rho=[STAGGER_RHO, 0, 0], filter=1, cap=am.MAX_CAP)
    if am.config_errors(job):
        raise SystemExit("the stagger job is not one the block could run")
    table = table_for(job, DESIGN_PFA)
    columns = list(range(STAGGER_SPACING // 2, STAGGER_RANGE, STAGGER_SPACING))
    rho = STAGGER_RHO / 65536.0
    tally = dict(targets=0, both=0, right=0, wrong=0, ambiguous=0, unresolved=0,
                 entries=0, states=[0, 0, 0], alarms=0, cells=0)
    while tally["targets"] < count:
        folds = rng.integers(-STAGGER_FOLDS, STAGGER_FOLDS + 1, len(columns))
        unwrapped = folds * STAGGER_DOPPLER + rng.random(len(columns)) * STAGGER_DOPPLER
        targets = list(zip(unwrapped.tolist(), columns))
        maps = stagger_frame_maps(rng, job, targets)
        decisions = am.decide(job, maps, table)
        frame = am.stagger_frame(job, decisions)
        tally["entries"] += len(frame.entries)
        for resolved in frame.resolved:
            tally["states"][resolved["state"]] += 1
        listed = {cell: index for index, cell in enumerate(frame.entries)}
        own = np.zeros(frame.peaks[1].shape, dtype=bool)
        for u, r in targets:
            low = math.floor(u * rho % STAGGER_DOPPLER)
            own[[low % STAGGER_DOPPLER, (low + 1) % STAGGER_DOPPLER], r] = True
        tally["alarms"] += int((frame.peaks[1] & ~own).sum())
        tally["cells"] += own.size
        for u, r in targets:
            tally["targets"] += 1
            bins = []
            for look, where in ((0, u % STAGGER_DOPPLER), (1, u * rho % STAGGER_DOPPLER)):
                low = math.floor(where)
                hits = [d % STAGGER_DOPPLER for d in (low, low + 1)
                        if frame.peaks[look][d % STAGGER_DOPPLER, r]]
                bins.append(hits)
            if not (bins[0] and bins[1]):
                continue
            tally["both"] += 1
            d0 = bins[0][0]
            resolved = frame.resolved[listed[(d0, r)]]
            right = round((u - d0) / STAGGER_DOPPLER)
            if resolved["state"] == am.ST_RESOLVED:
                tally["right" if resolved["fold"] == right else "wrong"] += 1
            elif resolved["state"] == am.ST_AMBIGUOUS:
                tally["ambiguous"] += 1
            else:
                tally["unresolved"] += 1
    return tally


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", choices=("all", "spatial", "stagger"), default="all",
                        help="spatial: false-alarm and detection rates; stagger: fold resolution")
    args = parser.parse_args()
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

    if args.part != "stagger":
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

    if args.part != "spatial":
        stagger_start = time.time()
        tally = stagger_resolution(np.random.default_rng(20242), STAGGER_TARGETS)
        fraction = tally["right"] / max(tally["both"], 1)
        verdict(fraction >= STAGGER_LIMIT,
                "stagger rho 17/16 D=256 M=7 tau 1.25 SNR %.0f dB: %.4f of %d targets "
                "found in both looks resolved at the right fold (limit %.2f); "
                "%d wrong, %d ambiguous, %d unresolved, %d of %d targets found in both"
                % (STAGGER_SNR_DB, fraction, tally["both"], STAGGER_LIMIT, tally["wrong"],
                   tally["ambiguous"], tally["unresolved"], tally["both"], tally["targets"]))
        # A wrong fold is accepted when a look-1 false alarm lies within tau of its
        # prediction, about 2*tau bins at each of three ranges for each of 2M folds
        rate = tally["alarms"] / tally["cells"]
        exposed = 2 * STAGGER_FOLDS * 3 * 2 * STAGGER_TAU / 32.0
        print("stagger: look-1 false alarm rate %.3e, expected ambiguous share %.4f; "
              "%d look-0 entries, %d unresolved, %d resolved, %d ambiguous, %.1f s"
              % (rate, 1.0 - (1.0 - rate) ** exposed, tally["entries"], tally["states"][0],
                 tally["states"][1], tally["states"][2], time.time() - stagger_start))

    print("elapsed %.1f s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
