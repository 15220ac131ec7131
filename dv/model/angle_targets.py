#!/usr/bin/env python3
"""Angle accuracy of the bit-exact model against a double-precision FFT."""

import argparse
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_angle_model as ang  # noqa: E402
import angle_scene as scene  # noqa: E402

# Fixed-point error of the transform. The model and numpy.fft transform the
# same calibrated grid g, so they differ only by the arithmetic, which we bound
# here. A twiddle product rounds each part once, so it adds at most RHO. The
# 18-bit twiddle is within DELTA of exp(-j*2*pi*k/128), which adds at most
# DELTA*|z|, and a twiddle can grow a value by GAMMA. Butterfly sums are exact
# and the 25-bit parts never wrap (the model checks every value).
RHO = math.sqrt(2) / 2
DELTA = math.sqrt(2) * 2.0 ** -17
GAMMA = max(math.hypot(c, s) for c, s in zip(ang.TWIDDLE_C, ang.TWIDDLE_S)) / 65536
DOUBLE_MARGIN = 1e-12

# The accuracy targets hold only where the signal stands well above the
# rounding of the transform, which adds some tens of LSB to a 128 x 8
# spectrum. So each target is drawn for a coherent peak of PEAK_MIN to
# PEAK_MAX in each look's spectrum, before the loss between bins, and the run
# prints the smallest peak it met.
PEAK_MIN = 2.0 ** 16
PEAK_MAX = 2.0 ** 22
AMP_MAX = 24000.0
SNR_MIN = 0.0
SNR_MAX = 30.0
RECORDS_PER_JOB = 50

# Offsets within 2^-9 bin of 4096*(p+ - p-)/(2c) on the double powers, in LSB
# of 2^-12 bin, and DB within 2/256 dB of 256*10*log10(P)
OFFSET_LIMIT = 8.0
DB_LIMIT = 2.0


def pass_bound(n_log2, s1):
    """E1: error bound of one pass of size 2^n_log2 on inputs of magnitude sum s1.

    In a transform of size N = 2^n, stage s feeds each output through
    N/2^(s+1) nodes, each then multiplied by at most n-1-s further twiddles.
    The last stage has twiddle 0, which is exact. The nodes of one block of a
    stage sum disjoint sets of the inputs, so their twiddle errors add up to
    at most DELTA*s1.
    """
    if n_log2 < 2:
        return 0.0
    size = 1 << n_log2
    return GAMMA ** (n_log2 - 1) * (RHO * (size - 2) + (n_log2 - 1) * DELTA * s1)


def error_bound(na_log2, ne_log2, s1):
    """E: bound on |F - F_exact| of every spectrum value of one look.

    The azimuth pass adds E1 to each of the Ne rows, and the elevation
    transform adds those errors up with unit factors. The elevation pass then
    adds its own E1 on inputs of magnitude sum at most s1 plus the azimuth
    errors. For a 128 x 8 grid E is about 717 LSB plus 1e-4*s1.
    """
    ne = 1 << ne_log2
    rows = ne * pass_bound(na_log2, s1 / ne)
    return rows + pass_bound(ne_log2, s1 + rows)


def power_bound(spectra, bounds):
    """dP of every bin from the double spectra (L, Ne, Na) and each look's E.

    dP is the sum over the looks of 2*|F|*E + E^2, plus DOUBLE_MARGIN*P for
    the rounding of the double FFT itself.
    """
    bounds = np.asarray(bounds, dtype=np.float64)[:, None, None]
    magnitude = np.abs(spectra) + 1e-6
    power = (magnitude ** 2).sum(axis=0)
    return (2 * magnitude * bounds + bounds ** 2).sum(axis=0) + DOUBLE_MARGIN * power


def random_job(rng, count, base):
    """A job of `count` single-target records with a random grid, looks and
    compensation, and its bank."""
    looks = int(rng.integers(1, 5))
    comp = int(rng.integers(0, 2))
    job = ang.AngleJob(count=count, looks=looks, mask=(1 << looks) - 1,
                       na_log2=int(rng.integers(4, 8)), ne_log2=int(rng.integers(0, 4)),
                       comp=comp, stagger=comp and int(rng.integers(0, 2)),
                       slots=12, dsize=int(rng.choice([64, 128, 256])),
                       thr=int(rng.integers(0, 65536)), tag=base & 0xFFFF,
                       rbase=0x10000, sbase=0x200000, abase=0x10000000)
    job.scale = ang.scale_for(job.slots, job.dsize)
    job.rho1, job.rho2, job.rho3 = (int(r * 65536) for r in rng.uniform(0.8, 1.4, 3))
    errors = rng.uniform(-math.pi, math.pi, (ang.MAX_LOOKS, ang.CHANNELS))
    array = scene.VirtualArray()
    kind = str(rng.choice(["uniform", "hann"]))
    bank = scene.make_bank(array, job.na, job.ne, kind, errors)
    return job, bank, array, errors, kind


def coherent_gain(job, bank):
    """|F| of a unit target on a bin: the sum of the used coefficient magnitudes."""
    _, _, _, en = bank.fields()
    cr, ci = bank.coefficients()
    return float(np.hypot(cr[0], ci[0])[en == 1].sum()) / 32768


def random_records(rng, job, bank):
    records = []
    gain = coherent_gain(job, bank)
    for _ in range(job.count):
        peak = math.exp(rng.uniform(math.log(PEAK_MIN), math.log(PEAK_MAX)))
        amplitude = min(peak / gain, AMP_MAX)
        snr = rng.uniform(SNR_MIN, SNR_MAX)
        target = scene.Target(fa=rng.uniform(-0.5, 0.5), fe=rng.uniform(-0.5, 0.5),
                              amplitude=amplitude)
        entry = dict(targets=[target], noise=amplitude * 10 ** (-snr / 20))
        if job.comp:
            target.d = int(rng.integers(0, job.dsize))
            target.doff = int(rng.integers(-2048, 2048))
            if job.stagger:
                target.fold = int(rng.integers(-3, 4))
                entry.update(state=ang.ST_RESOLVED, matched=7)
        records.append(entry)
    return records


class Tally:
    def __init__(self):
        self.targets = 0
        self.compared = 0
        self.near = 0
        self.near_moved = 0
        self.bin_misses = []
        self.offset_worst = (0.0, None)
        self.db_worst = (0.0, None)
        self.offset_misses = []
        self.db_misses = []
        self.bounds = []
        self.offset_errors = []
        self.db_errors = []
        self.smallest_peak = math.inf

    def worst(self, name, value, where):
        if value > getattr(self, name)[0]:
            setattr(self, name, (value, where))


def measure_job(job, bank, mem, tally, label):
    result = ang.run_angle_job(job, [bank, bank], mem, keep=True)
    if result.code != ang.CODE_DONE:
        raise RuntimeError("%s: job ended with code %d, CFG_ERR %#x"
                           % (label, result.code, result.cfg_err))
    na, ne = job.na, job.ne
    for j, (_, data) in enumerate(result.records):
        record = ang.decode_angle_record(data)
        detail = result.detail[j]
        where = "%s record %d (%d x %d, looks %#x)" % (label, j, na, ne, record["looks"])
        tally.targets += 1

        g_re, g_im = detail["grid"]
        spectra = ang.float_spectrum((g_re, g_im))
        power = ang.float_power(spectra)
        s1 = np.hypot(g_re.astype(np.float64), g_im.astype(np.float64)).sum(axis=(-2, -1))
        bounds = [error_bound(job.na_log2, job.ne_log2, value) for value in s1]
        tally.bounds.extend(bounds)
        slack = power_bound(spectra, bounds)
        double = ang.float_peaks(power, na, ne)
        peak = (record["peak1"]["az"], record["peak1"]["el"])
        magnitude = np.abs(spectra[:, double["peak"][1], double["peak"][0]]).min()
        tally.smallest_peak = min(tally.smallest_peak, float(magnitude))

        # Where the double peak leads the second bin by more than its own dP
        # plus the largest dP, no bin can overtake it in fixed point, so peak 1
        # must be that bin
        margin = float(slack[double["peak"][1], double["peak"][0]] + slack.max())
        if double["top"] - double["second"] > margin:
            tally.compared += 1
            if peak != double["peak"]:
                tally.bin_misses.append("%s: peak %s, double %s" % (where, peak, double["peak"]))
        else:
            tally.near += 1
            tally.near_moved += peak != double["peak"]
        if peak != double["peak"]:
            continue

        at = ang.float_peaks(power, na, ne, at=peak)
        for axis, fixed, exact in (("azimuth", record["peak1"]["aoff"], at["aoff"]),
                                   ("elevation", record["peak1"]["eoff"], at["eoff"])):
            error = abs(fixed - exact)
            tally.offset_errors.append(error)
            tally.worst("offset_worst", error, "%s %s" % (where, axis))
            if error > OFFSET_LIMIT:
                tally.offset_misses.append("%s: %s offset %d, double %.3f"
                                           % (where, axis, fixed, exact))
        error = abs(record["peak1"]["db"] - at["db"])
        tally.db_errors.append(error)
        tally.worst("db_worst", error, where)
        if error > DB_LIMIT:
            tally.db_misses.append("%s: DB %d, double %.3f" % (where, record["peak1"]["db"],
                                                               at["db"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=10_000, help="targets to draw, one a record")
    parser.add_argument("--seed", type=int, default=1, help="seed of the draw")
    args = parser.parse_args()

    start = time.process_time()
    rng = np.random.default_rng(args.seed)
    tally = Tally()
    done = 0
    jobs = 0
    while done < args.count:
        count = min(RECORDS_PER_JOB, args.count - done)
        job, bank, array, errors, kind = random_job(rng, count, jobs)
        mem = scene.new_memory()
        scene.write_scene(mem, job, array, random_records(rng, job, bank), rng, errors)
        label = "job %d (%s taper, COMP %d, STAGGER %d)" % (jobs, kind, job.comp, job.stagger)
        measure_job(job, bank, mem, tally, label)
        done += count
        jobs += 1

    offsets = np.array(tally.offset_errors)
    dbs = np.array(tally.db_errors)
    bounds = np.array(tally.bounds)
    print("targets: %d in %d jobs, seed %d, peaks 2^%.0f to 2^%.0f, SNR %.0f to %.0f dB a channel"
          % (tally.targets, jobs, args.seed, math.log2(PEAK_MIN), math.log2(PEAK_MAX),
             SNR_MIN, SNR_MAX))
    print("smallest peak magnitude met: %.0f LSB" % tally.smallest_peak)
    print("fixed-point bound E: %.0f to %.0f LSB a spectrum value"
          % (bounds.min(), bounds.max()))
    print("peak bins: %d compared, %d differ (target 0); %d within the bound, %d of them moved"
          % (tally.compared, len(tally.bin_misses), tally.near, tally.near_moved))
    print("offsets: worst %.3f LSB of 2^-12 bin, rms %.3f (target %.0f LSB = 2^-9 bin), at %s"
          % (tally.offset_worst[0], math.sqrt((offsets ** 2).mean()), OFFSET_LIMIT,
             tally.offset_worst[1]))
    print("DB: worst %.3f LSB of 1/256 dB, rms %.3f (target %.0f LSB), at %s"
          % (tally.db_worst[0], math.sqrt((dbs ** 2).mean()), DB_LIMIT, tally.db_worst[1]))
    print("CPU time: %.1f s" % (time.process_time() - start))

    misses = tally.bin_misses + tally.offset_misses + tally.db_misses
    for line in misses[:20]:
        print("miss:", line)
    if misses or tally.compared == 0:
        print("FAIL: %d misses" % len(misses))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
