#!/usr/bin/env python3
"""Jobs of the calibration unit test, with grids from the model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

import anm_angle_model as model  # noqa: E402

CHANNELS = model.CHANNELS
COEFS = model.COEFS


class Job:
    def __init__(self, rng, comp, na_log2, ne_log2, slots=16, dsize=256, stagger=0,
                 scale=None, rho=None):
        self.rng = rng
        self.job = model.AngleJob(comp=comp, na_log2=na_log2, ne_log2=ne_log2, slots=slots,
                                  dsize=dsize, stagger=stagger)
        self.job.scale = model.scale_for(slots, dsize) if scale is None else scale
        rho = rho or [rng.randrange(1 << 18) for _ in range(3)]
        self.job.rho1, self.job.rho2, self.job.rho3 = rho
        self.bank = model.TableBank()
        # Testbench settings: snapshot stall and transform delays in percent
        # and cycles, the job beat after which unwind rises (-1 for none) and
        # the cycles it then waits, whether the transform frees its buffers
        # while unwinding, and
        # whether the look rate is measured
        self.snap_stall = 0
        self.take_wait = 4
        self.free_wait = 8
        self.read_gap = 20
        self.unwind_beat = -1
        self.unwind_wait = 0
        self.unwind_free = 0
        self.measure = 0
        self.records = []

    def random_table(self, enable=1.0, positions=None):
        job, rng = self.job, self.rng
        slots = job.slots if job.comp else 16
        chan = []
        for c in range(CHANNELS):
            en = 1 if rng.random() < enable else 0
            if positions:
                apos, epos = positions[c % len(positions)]
            elif en:
                apos, epos = rng.randrange(job.na), rng.randrange(job.ne)
            else:
                apos, epos = rng.randrange(128), rng.randrange(8)
            chan.append(model.chan_word(apos, epos, rng.randrange(slots), en))
        self.bank.chan = chan
        self.bank.coef = [rng.randrange(1 << 32) for _ in range(COEFS)]

    def samples(self, extreme=False):
        rng = self.rng
        if extreme:
            pick = lambda: rng.choice([-32768, 32767, -32767])  # noqa: E731
        else:
            pick = lambda: rng.randrange(-32768, 32768)  # noqa: E731
        return [(pick(), pick()) for _ in range(CHANNELS)]

    def record(self, looks, d=None, doff=None, fold=None, extreme=False):
        job, rng = self.job, self.rng
        d = rng.randrange(job.dsize) if d is None else d
        doff = rng.randrange(-32768, 32768) if doff is None else doff
        fold = rng.randrange(-8, 8) if fold is None else fold
        items = []
        used = [look for look in range(4) if looks >> look & 1]
        for look in used:
            samples = self.samples(extreme)
            psi = model.phase_step(job, look, d, doff, fold) if job.comp else None
            grid = model.build_grid(job, self.bank, look, samples, psi)
            items.append((look, look == used[-1], samples, grid))
        # The sequencer passes the fold only in stagger mode
        self.records.append((looks, d, doff, fold if job.stagger else 0, items))

    def write(self, out):
        job = self.job
        out.write("job %d %d %d %d %d %08x %d %d %d %d %d %d %d %d %d %d %d\n" % (
            job.comp, job.na_log2, job.ne_log2, job.slots, job.dsize, job.scale,
            job.rho1, job.rho2, job.rho3, self.snap_stall, self.take_wait, self.free_wait,
            self.read_gap, self.unwind_beat, self.unwind_wait, self.unwind_free, self.measure))
        out.write("chan %s\n" % " ".join("%08x" % w for w in self.bank.chan))
        out.write("coef %s\n" % " ".join("%08x" % w for w in self.bank.coef))
        for looks, d, doff, fold, items in self.records:
            out.write("desc %d %d %d %d\n" % (looks, d, doff, fold))
            for look, last, samples, (re, im) in items:
                out.write("look %d %d\n" % (look, int(last)))
                out.write("s %s\n" % " ".join(
                    "%08x" % ((q & 0xFFFF) << 16 | (i & 0xFFFF)) for i, q in samples))
                values = []
                for e in range(job.ne):
                    for a in range(job.na):
                        values.append("%d %d" % (re[e][a], im[e][a]))
                out.write("g %s\n" % " ".join(values))
        out.write("end\n")


def random_looks(rng):
    return rng.randrange(1, 16)


def build(seed):
    rng = random.Random(seed)
    jobs = []

    # No compensation, every grid size, one to four looks
    for na_log2, ne_log2 in ((7, 3), (4, 0), (5, 1), (6, 2)):
        job = Job(rng, 0, na_log2, ne_log2)
        job.random_table(enable=0.8)
        for looks in (1, 8, 6, 15, random_looks(rng)):
            job.record(looks)
        jobs.append(job)

    # Compensation: slots, D, S, rho, d, DOFF and fold
    for slots, dsize, stagger, scale in ((16, 256, 1, None), (12, 128, 1, None),
                                         (3, 17, 0, None), (16, 256, 1, "random"),
                                         (1, 2, 1, None), (7, 200, 1, "random")):
        job = Job(rng, 1, rng.randrange(4, 8), rng.randrange(4), slots=slots, dsize=dsize,
                  stagger=stagger, scale=rng.randrange(1 << 32) if scale else None)
        job.random_table(enable=0.9)
        job.snap_stall = 10
        job.record(15, d=10, doff=0, fold=0)
        job.record(15, d=dsize - 1, doff=-32768, fold=-8)
        job.record(random_looks(rng), d=0, doff=32767, fold=7)
        for _ in range(2):
            job.record(random_looks(rng))
        jobs.append(job)

    # Channels summed onto shared positions, back to back and at distance 2
    for positions in ([(5, 1)], [(3, 0), (9, 2)], [(1, 1), (2, 1), (1, 1), (70, 3)]):
        job = Job(rng, 1, 7, 2, slots=16, dsize=256, stagger=1)
        job.random_table(enable=1.0, positions=positions)
        for _ in range(2):
            job.record(random_looks(rng))
        jobs.append(job)

    # Saturation of y on one position and spread out
    for positions in ([(0, 0)], None):
        job = Job(rng, 0, 5, 1)
        job.random_table(enable=1.0, positions=positions)
        job.bank.coef = [model.coef_word(rng.choice([32767, -32768, -32767]),
                                         rng.choice([32767, -32768, -32767]))
                         for _ in range(COEFS)]
        job.record(15, extreme=True)
        job.record(random_looks(rng), extreme=True)
        jobs.append(job)

    # Every channel disabled after full grids in both buffers
    job = Job(rng, 1, 7, 3, slots=12, dsize=64)
    job.random_table(enable=0.0)
    job.record(15)
    job.record(random_looks(rng))
    jobs.append(job)

    # Snapshot stalls and a slow transform
    job = Job(rng, 1, 6, 3, slots=12, dsize=128, stagger=1)
    job.random_table(enable=0.9)
    job.snap_stall = 60
    job.take_wait = 40
    job.free_wait = 200
    job.read_gap = 50
    for _ in range(4):
        job.record(random_looks(rng))
    jobs.append(job)

    # Unwind mid-look, each followed by a clean job. A slow transform leaves
    # complete looks waiting in the unit when unwind comes.
    for unwind_beat, unwind_wait, unwind_free, take_wait in (
            (30, 3, 1, 2), (61, 0, 0, 2), (5, 5, 0, 2), (100, 2, 1, 2),
            (96, 30, 0, 400), (48, 25, 1, 400)):
        job = Job(rng, 1, 7, 3, slots=16, dsize=256, stagger=1)
        job.random_table(enable=0.9)
        job.unwind_beat = unwind_beat
        job.unwind_wait = unwind_wait
        job.unwind_free = unwind_free
        job.take_wait = take_wait
        job.free_wait = 4
        job.read_gap = 0
        for _ in range(3):
            job.record(15)
        jobs.append(job)
        job = Job(rng, 1, 4, 1, slots=16, dsize=256)
        job.random_table(enable=0.9)
        job.record(random_looks(rng))
        job.record(random_looks(rng))
        jobs.append(job)

    # Look rate with beats unstalled and a transform that keeps up
    job = Job(rng, 1, 4, 0, slots=16, dsize=256, stagger=1)
    job.random_table(enable=1.0)
    job.take_wait = 0
    job.free_wait = 0
    job.read_gap = 0
    job.measure = 1
    for _ in range(3):
        job.record(15)
    jobs.append(job)
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    jobs = build(args.seed)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    # Written aside and renamed, so runs that generate it side by side never
    # read a partial file
    scratch = "%s.%d" % (args.out, os.getpid())
    with open(scratch, "w") as out:
        for job in jobs:
            job.write(out)
        out.write("done\n")
    os.replace(scratch, args.out)
    print("%s: %d jobs, %d looks" % (args.out, len(jobs), sum(
        len(items) for job in jobs for _, _, _, _, items in job.records)))


if __name__ == "__main__":
    main()
