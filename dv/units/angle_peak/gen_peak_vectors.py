#!/usr/bin/env python3
"""Jobs of the peak unit test, with records from the model."""

import argparse
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

import anm_angle_model as model  # noqa: E402

FFT_MAX = (1 << (model.FFT_BITS - 1)) - 1
FFT_MIN = -(1 << (model.FFT_BITS - 1))
POWER_LIMIT = (1 << model.POWER_BITS) - 1


class Job:
    def __init__(self, na_log2, ne_log2, thr, abase, fo_gap=20, gw_stall=20, pd_gap=20,
                 unwind_at=-1, measure=0):
        self.na_log2, self.ne_log2 = na_log2, ne_log2
        self.na, self.ne = 1 << na_log2, 1 << ne_log2
        self.thr, self.abase = thr, abase
        self.fo_gap, self.gw_stall, self.pd_gap = fo_gap, gw_stall, pd_gap
        self.unwind_at, self.measure = unwind_at, measure
        self.records = []

    def add(self, rng, looks, spectra=None):
        """Add record j with look mask `looks`; spectra is one (re, im) pair of
        [ne][na] arrays for each look of the mask, random when None."""
        index = len(self.records)
        used = bin(looks).count("1")
        if looks and spectra is None:
            spectra = random_spectra(rng, self.na, self.ne, used)
        self.records.append(dict(index=index, looks=looks, cword0=rng.getrandbits(32),
                                 cword1=rng.getrandbits(32), spectra=spectra or []))

    def expected(self, record):
        if not record["looks"]:
            return model.angle_record(record["index"], 0, record["cword0"], record["cword1"])
        power = model.power_map(record["spectra"])
        (a1, e1), second, valid2 = model.find_peaks(power, self.na, self.ne, self.thr)
        peak1 = peak_fields(power, a1, e1, self.na, self.ne)
        peak2 = None
        if second is not None and valid2:
            peak2 = peak_fields(power, second[0], second[1], self.na, self.ne)
        return model.angle_record(record["index"], record["looks"], record["cword0"],
                                  record["cword1"], peak1, peak2)

    def write(self, out):
        out.write("job %d %d %d %x %d %d %d %d %d %d\n" % (
            self.na_log2, self.ne_log2, self.thr, self.abase, self.fo_gap, self.gw_stall,
            self.pd_gap, self.unwind_at, self.measure, len(self.records)))
        for record in self.records:
            out.write("pd %d %d %x %x\n" % (record["index"], record["looks"],
                                             record["cword0"], record["cword1"]))
            spectra = record["spectra"]
            for number, (re, im) in enumerate(spectra):
                out.write("look %d %d\n" % (self.na * self.ne // 2,
                                            int(number == len(spectra) - 1)))
                for values in transfers(re, im, self.na, self.ne):
                    out.write("%d %d %d %d\n" % values)
            out.write("rec %s\n" % " ".join("%x" % w for w in self.expected(record)))
        out.write("end\n")


def peak_fields(power, a, e, na, ne):
    aoff, eoff = model.peak_offsets(power, a, e, na, ne)
    return a, e, model.power_db(power[e][a]), aoff, eoff


def transfers(re, im, na, ne):
    """(re0, im0, re1, im1) in output order: azimuth-major, two bins a transfer."""
    order = [(a, e) for a in range(na) for e in range(ne)]
    for t in range(0, len(order), 2):
        (a0, e0), (a1, e1) = order[t], order[t + 1]
        yield (int(re[e0][a0]), int(im[e0][a0]), int(re[e1][a1]), int(im[e1][a1]))


def fit_power(re, im, used):
    """Scale a look down until every bin's power times the looks fits 49 bits."""
    limit = POWER_LIMIT // used
    power = re.astype(object) ** 2 + im.astype(object) ** 2
    worst = int(power.max()) if power.size else 0
    if worst > limit:
        scale = (limit / worst) ** 0.5 * 0.999999
        re = np.floor(re * scale).astype(np.int64)
        im = np.floor(im * scale).astype(np.int64)
    return re, im


def random_spectra(rng, na, ne, used, bits=None, full=False):
    """Random looks: a scale of 1 to 24 bits, a few strong bins, or full scale."""
    seed = rng.getrandbits(32)
    gen = np.random.default_rng(seed)
    if bits is None:
        bits = rng.choice([1, 2, 4, 8, 12, 16, 20, 24])
    top = (1 << bits) - 1 if bits < 25 else FFT_MAX
    spectra = []
    for _ in range(used):
        if full:
            re = gen.choice([FFT_MIN, FFT_MAX, FFT_MAX - 1], size=(ne, na))
            im = gen.integers(FFT_MIN, FFT_MAX, size=(ne, na), endpoint=True)
        else:
            re = gen.integers(-top, top, size=(ne, na), endpoint=True)
            im = gen.integers(-top, top, size=(ne, na), endpoint=True)
        spectra.append(fit_power(re.astype(np.int64), im.astype(np.int64), used))
    return spectra


def amplitude_spectra(amplitude, used, rng):
    """Looks whose power is used * A^2, the amplitude moved between the parts
    and signs so that the looks differ while ties stay exact."""
    amplitude = np.asarray(amplitude, dtype=np.int64)
    zero = np.zeros_like(amplitude)
    spectra = []
    for _ in range(used):
        choice = rng.randrange(4)
        if choice == 0:
            spectra.append((amplitude, zero))
        elif choice == 1:
            spectra.append((zero, -amplitude))
        elif choice == 2:
            spectra.append((-amplitude, zero))
        else:
            spectra.append((zero, amplitude))
    return spectra


def constructed(rng, na, ne):
    """Amplitude maps with ties, plateaus, edge peaks across the wrap and
    adjacent peaks, each as (name, map)."""
    maps = []
    flat = np.full((ne, na), 1000, dtype=np.int64)
    maps.append(("flat", flat))
    maps.append(("zero", np.zeros((ne, na), dtype=np.int64)))

    plateau = np.full((ne, na), 10, dtype=np.int64)
    a0 = rng.randrange(na)
    for da in range(3):
        for e in range(ne):
            plateau[e][(a0 + da) % na] = 900
    plateau[rng.randrange(ne)][(a0 + na // 2) % na] = 500
    maps.append(("plateau", plateau))

    corner = np.full((ne, na), 7, dtype=np.int64)
    corner[ne - 1][na - 1] = 3000
    corner[0][0] = 3000
    corner[0][na - 1] = 2999
    corner[ne - 1][0] = 2998
    corner[ne // 2][na // 2] = 1500
    maps.append(("corner_tie", corner))

    edge = np.full((ne, na), 3, dtype=np.int64)
    edge[0][0] = 100
    edge[ne - 1][na - 1] = 100
    edge[0][na - 1] = 99
    edge[ne - 1][1 % na] = 50
    maps.append(("edge_wrap", edge))

    adjacent = gen_noise(rng, na, ne, 20)
    a = rng.randrange(na)
    e = rng.randrange(ne)
    adjacent[e][a] = 5000
    adjacent[e][(a + 1) % na] = 4990
    adjacent[(e + 1) % ne][(a + 2) % na] = 5000
    adjacent[(e + ne // 2) % ne][(a + na // 2) % na] = 4000
    maps.append(("adjacent", adjacent))

    twin = gen_noise(rng, na, ne, 20)
    a = rng.randrange(na)
    e = rng.randrange(ne)
    twin[e][a] = 7000
    twin[e][(a - 1) % na] = 7000
    twin[(e - 1) % ne][a] = 7000
    twin[(e + ne // 2) % ne][(a + na // 2 + 3) % na] = 7000
    maps.append(("twin_ties", twin))

    maps.append(("small_ties", gen_noise(rng, na, ne, 2)))

    # Equal columns 0 and Na-1, and equal rows 0 and Ne-1, so that ties meet
    # across both wraps
    columns = gen_noise(rng, na, ne, 30)
    for e in range(ne):
        columns[e][0] = columns[e][na - 1] = 600 + rng.randrange(3)
    columns[rng.randrange(ne)][na // 2] = 400
    maps.append(("wrap_columns", columns))
    rows = gen_noise(rng, na, ne, 30)
    for a in range(na):
        rows[0][a] = rows[ne - 1][a] = 200 + rng.randrange(3)
    rows[ne // 2][rng.randrange(na)] = 150
    maps.append(("wrap_rows", rows))
    return maps


def gen_noise(rng, na, ne, top):
    return np.array([[rng.randrange(top + 1) for _ in range(na)] for _ in range(ne)],
                    dtype=np.int64)


def random_looks(rng):
    return rng.randrange(1, 16)


def build_jobs(seed):
    rng = random.Random(seed)
    jobs = []
    base = 0x1000

    def next_base():
        return (rng.randrange(1 << 35) << 5) & model.ADDR_MASK

    # Every grid, random and constructed records with empty ones between
    for na_log2 in range(4, 8):
        for ne_log2 in range(0, 4):
            na, ne = 1 << na_log2, 1 << ne_log2
            thr = [0, 65535, rng.randrange(65536), rng.randrange(1 << 14)][ne_log2]
            job = Job(na_log2, ne_log2, thr, next_base(), fo_gap=rng.choice([0, 10, 40]),
                      gw_stall=rng.choice([0, 20, 60]), pd_gap=rng.choice([0, 20, 70]))
            small = na * ne <= 128
            for name, amplitude in constructed(rng, na, ne):
                if not small and rng.random() < 0.6:
                    continue
                looks = random_looks(rng)
                job.add(rng, looks, amplitude_spectra(amplitude, bin(looks).count("1"), rng))
                if rng.random() < 0.3:
                    job.add(rng, 0)
            for _ in range(3 if small else 1):
                job.add(rng, random_looks(rng))
                if rng.random() < 0.4:
                    job.add(rng, 0)
            jobs.append(job)

    # Full-scale bins, P close to 2^49, one to four looks
    for used in range(1, 5):
        job = Job(rng.randrange(4, 6), rng.randrange(0, 4), rng.randrange(65536), next_base())
        looks = (1 << used) - 1
        job.add(rng, looks, random_spectra(rng, job.na, job.ne, used, bits=25, full=True))
        job.add(rng, 0)
        job.add(rng, 1 << rng.randrange(4), random_spectra(rng, job.na, job.ne, 1, full=True))
        jobs.append(job)

    # Thresholds at the edge of the second-peak test
    for _ in range(4):
        na_log2, ne_log2 = rng.randrange(4, 6), rng.randrange(0, 4)
        probe = Job(na_log2, ne_log2, 0, 0)
        while True:
            used = rng.randrange(1, 5)
            spectra = random_spectra(rng, probe.na, probe.ne, used, bits=rng.choice([6, 16]))
            power = model.power_map(spectra)
            (a1, e1), second, _ = model.find_peaks(power, probe.na, probe.ne, 0)
            if second is None:
                continue
            p1, p2 = int(power[e1][a1]), int(power[second[1]][second[0]])
            edge = (p2 << 16) // p1 if p1 else 65535
            if edge < 65535:
                break
        for thr in (edge, edge + 1):
            job = Job(na_log2, ne_log2, thr, next_base())
            job.add(rng, (1 << used) - 1, spectra)
            jobs.append(job)

    # P2 * 2^16 equal to THR * P1: P1 = 256^2, P2 = THR
    for ne_log2 in (0, 3):
        na = 16
        amplitude = np.full((1 << ne_log2, na), 3, dtype=np.int64)
        amplitude[0][2] = 256
        amplitude[(1 << ne_log2) - 1][9] = 200
        for thr in (40000, 40001):
            job = Job(4, ne_log2, thr, next_base())
            job.add(rng, 1, amplitude_spectra(amplitude, 1, rng))
            jobs.append(job)

    # Writes stalled for long, so results queue up and the transform waits,
    # and descriptors that come long after their records' data
    job = Job(4, 0, rng.randrange(65536), next_base(), fo_gap=0, gw_stall=95, pd_gap=0)
    for _ in range(12):
        job.add(rng, 1 << rng.randrange(4))
        if rng.random() < 0.3:
            job.add(rng, 0)
    jobs.append(job)
    job = Job(4, 1, rng.randrange(65536), next_base(), fo_gap=0, gw_stall=10, pd_gap=97)
    for _ in range(8):
        job.add(rng, random_looks(rng))
        if rng.random() < 0.3:
            job.add(rng, 0)
    jobs.append(job)

    # Only empty records, and a single one-look record
    job = Job(4, 0, 100, next_base())
    for _ in range(5):
        job.add(rng, 0)
    jobs.append(job)
    job = Job(4, 0, 0, base, fo_gap=0, gw_stall=0, pd_gap=0)
    job.add(rng, 1)
    jobs.append(job)

    # Unwind in mid-record, then a clean job
    for unwind_at in (40, 300, 700):
        job = Job(6, 2, rng.randrange(65536), next_base(), unwind_at=unwind_at)
        for _ in range(4):
            job.add(rng, random_looks(rng))
            job.add(rng, 0)
        jobs.append(job)
        job = Job(4, 1, rng.randrange(65536), next_base())
        for _ in range(2):
            job.add(rng, random_looks(rng))
        jobs.append(job)

    # Rate: four-look 128 x 8 records at full transform rate, and one-look
    # 16 x 1 records, with no write stall
    job = Job(7, 3, rng.randrange(65536), next_base(), fo_gap=0, gw_stall=0, pd_gap=0,
              measure=1)
    for _ in range(5):
        job.add(rng, 15)
    jobs.append(job)
    job = Job(4, 0, rng.randrange(65536), next_base(), fo_gap=0, gw_stall=0, pd_gap=0,
              measure=2)
    for _ in range(16):
        job.add(rng, 1 << rng.randrange(4))
    jobs.append(job)
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    jobs = build_jobs(args.seed)
    with open(args.out, "w") as out:
        out.write("jobs %d\n" % len(jobs))
        for job in jobs:
            job.write(out)
    records = sum(len(job.records) for job in jobs)
    print("%d jobs, %d records written to %s" % (len(jobs), records, args.out))


if __name__ == "__main__":
    main()
