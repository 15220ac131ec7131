#!/usr/bin/env python3
"""Stimulus and expected output of the FFT unit test, from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import anm_angle_model as model  # noqa: E402

GRID_BITS = 24
FFT_BITS = 25
CHANNELS = 192
SIZES = [(na, ne) for na in (4, 5, 6, 7) for ne in (0, 1, 2, 3)]

# Ready patterns of the peak side and fill patterns of the cal side
FO_FULL, FO_RANDOM_HIGH, FO_RANDOM_LOW, FO_LONG = 0, 1, 2, 3
CAL_AT_ONCE, CAL_RANDOM, CAL_SLOW = 0, 1, 2
STOP_NONE, STOP_UNWIND, STOP_CLEAR = 0, 1, 2


class Writer:
    def __init__(self):
        self.jobs = []
        self.grid = []
        self.expect = []

    def job(self, na_log2, ne_log2, grids, fo=FO_FULL, cal=CAL_AT_ONCE, per_record=1,
            stop=STOP_NONE, stop_cycle=0, tag="job"):
        na, ne = 1 << na_log2, 1 << ne_log2
        for re, im in grids:
            self.grid.append(pack(im, GRID_BITS) << GRID_BITS | pack(re, GRID_BITS))
            f_re, f_im = model.transform_2d((re, im), na, ne)
            self.expect.append(transfers(np.asarray(f_re), np.asarray(f_im), na, ne))
        self.jobs.append("%d %d %d %d %d %d %d %d %s" % (
            na_log2, ne_log2, len(grids), fo, cal, per_record, stop, stop_cycle, tag))

    def write(self, folder):
        # A grid word is {im, re} of 24-bit parts and an expected word one transfer
        # {im1, re1, im0, re0} of 25-bit parts. The job list goes last, so make
        # takes it as the sign of a whole set.
        os.makedirs(folder, exist_ok=True)
        write_hex(os.path.join(folder, "grid.hex"), self.grid, 12)
        write_hex(os.path.join(folder, "expect.hex"), self.expect, 25)
        with open(os.path.join(folder, "jobs.txt"), "w") as out:
            out.write("\n".join(self.jobs) + "\n")


def pack(values, bits):
    """Two's complement parts as Python ints, so wide words can be formed."""
    flat = np.asarray(values, dtype=np.int64).reshape(-1)
    return np.array([int(v) & ((1 << bits) - 1) for v in flat], dtype=object)


def transfers(f_re, f_im, na, ne):
    """Words of the transfers in port order: bins ascending, e within a."""
    if ne == 1:
        lane0 = [(0, 2 * t) for t in range(na // 2)]
    else:
        lane0 = [(e, a) for a in range(na) for e in range(0, ne, 2)]
    words = []
    for e, a in lane0:
        e1, a1 = (e, a + 1) if ne == 1 else (e + 1, a)
        parts = (int(f_re[e][a]), int(f_im[e][a]), int(f_re[e1][a1]), int(f_im[e1][a1]))
        word = 0
        for i, part in enumerate(parts):
            word |= (part & ((1 << FFT_BITS) - 1)) << (FFT_BITS * i)
        words.append(word)
    return np.array(words, dtype=object)


def write_hex(path, chunks, digits):
    fmt = "%%0%dx" % digits
    with open(path, "w") as out:
        for chunk in chunks:
            out.write("\n".join(fmt % int(w) for w in chunk))
            out.write("\n")


def impulse(na, ne, a, e, value):
    re = np.zeros((ne, na), dtype=np.int64)
    im = np.zeros((ne, na), dtype=np.int64)
    re[e][a], im[e][a] = value
    return re, im


def tone(na, ne, ka, ke):
    # Peak of Na*Ne*A stays below 2^24
    amplitude = (15 << 20) // (na * ne)
    a = np.arange(na)[None, :]
    e = np.arange(ne)[:, None]
    phase = 2 * np.pi * (a * ka / na + e * ke / ne)
    re = np.floor(amplitude * np.cos(phase) + 0.5).astype(np.int64)
    im = np.floor(amplitude * np.sin(phase) + 0.5).astype(np.int64)
    return re, im


def cal_grid(rng, na, ne, spots=None, aligned=False):
    """A grid as cal can build it: 192 full-scale values y summed on positions."""
    re = np.zeros((ne, na), dtype=np.int64)
    im = np.zeros((ne, na), dtype=np.int64)
    if spots is None:
        positions = [(rng.integers(ne), rng.integers(na)) for _ in range(CHANNELS)]
    else:
        places = [(rng.integers(ne), rng.integers(na)) for _ in range(spots)]
        positions = [places[rng.integers(spots)] for _ in range(CHANNELS)]
    ka, ke = rng.integers(na), rng.integers(ne)
    for e, a in positions:
        if aligned:
            angle = 2 * np.pi * (a * ka / na + e * ke / ne)
            y_re = int(np.clip(np.floor(32768 * np.cos(angle) + 0.5), -32768, 32767))
            y_im = int(np.clip(np.floor(32768 * np.sin(angle) + 0.5), -32768, 32767))
        else:
            y_re = int(rng.choice([-32768, 32767, rng.integers(-32768, 32768)]))
            y_im = int(rng.choice([-32768, 32767, rng.integers(-32768, 32768)]))
        re[e][a] += y_re
        im[e][a] += y_im
    return re, im


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Writer()
    full = (1 << (GRID_BITS - 1)) - 1

    # Impulses at corners, the middle and random bins, full-scale parts
    for na_log2, ne_log2 in SIZES:
        na, ne = 1 << na_log2, 1 << ne_log2
        places = [(0, 0), (1, 0), (na - 1, ne - 1), (na // 2, ne // 2),
                  (rng.integers(na), rng.integers(ne))]
        values = [(full, -full - 1), (-full - 1, full), (1, 0), (0, -1),
                  (int(rng.integers(-full, full)), int(rng.integers(-full, full)))]
        grids = [impulse(na, ne, a, e, v) for (a, e), v in zip(places, values)]
        out.job(na_log2, ne_log2, grids, per_record=len(grids), tag="impulse")

    # A tone at every bin of every size, at full rate
    for na_log2, ne_log2 in SIZES:
        na, ne = 1 << na_log2, 1 << ne_log2
        grids = [tone(na, ne, ka, ke) for ka in range(na) for ke in range(ne)]
        out.job(na_log2, ne_log2, grids, per_record=4, tag="tone")

    # Grids as cal builds them, spread, piled on a few places and phase-aligned
    for index, (na_log2, ne_log2) in enumerate(SIZES):
        na, ne = 1 << na_log2, 1 << ne_log2
        grids = [cal_grid(rng, na, ne), cal_grid(rng, na, ne, spots=1),
                 cal_grid(rng, na, ne, spots=3), cal_grid(rng, na, ne, aligned=True),
                 cal_grid(rng, na, ne, spots=2, aligned=True), cal_grid(rng, na, ne)]
        fo = (FO_FULL, FO_RANDOM_HIGH, FO_RANDOM_LOW)[index % 3]
        out.job(na_log2, ne_log2, grids, fo=fo, cal=CAL_RANDOM, per_record=3, tag="random")

    # Backpressure: random and long stalls with looks arriving at once
    for na_log2, ne_log2, fo in ((7, 3, FO_RANDOM_LOW), (7, 3, FO_LONG), (4, 0, FO_LONG),
                                 (5, 2, FO_RANDOM_HIGH), (6, 1, FO_LONG), (4, 3, FO_RANDOM_LOW)):
        na, ne = 1 << na_log2, 1 << ne_log2
        grids = [cal_grid(rng, na, ne, spots=int(rng.integers(1, 20))) for _ in range(8)]
        out.job(na_log2, ne_log2, grids, fo=fo, cal=CAL_AT_ONCE, per_record=2, tag="stall")

    # Unwind and job_clear in mid-look, each followed by a clean job
    for na_log2, ne_log2, stop, cycle, fo in ((7, 3, STOP_UNWIND, 700, FO_FULL),
                                              (7, 3, STOP_UNWIND, 1900, FO_FULL),
                                              (7, 3, STOP_UNWIND, 2500, FO_RANDOM_LOW),
                                              (5, 1, STOP_UNWIND, 90, FO_LONG),
                                              (4, 0, STOP_UNWIND, 37, FO_RANDOM_HIGH),
                                              (5, 3, STOP_UNWIND, 333, FO_RANDOM_HIGH),
                                              (6, 2, STOP_CLEAR, 400, FO_FULL),
                                              (7, 0, STOP_CLEAR, 150, FO_RANDOM_LOW),
                                              (4, 3, STOP_CLEAR, 61, FO_LONG),
                                              (6, 3, STOP_CLEAR, 1000, FO_FULL)):
        na, ne = 1 << na_log2, 1 << ne_log2
        grids = [cal_grid(rng, na, ne) for _ in range(5)]
        out.job(na_log2, ne_log2, grids, fo=fo, cal=CAL_AT_ONCE, per_record=1, stop=stop,
                stop_cycle=cycle, tag="stop")
        grids = [cal_grid(rng, na, ne) for _ in range(3)]
        out.job(na_log2, ne_log2, grids, fo=FO_RANDOM_HIGH, cal=CAL_SLOW, per_record=3,
                tag="after")

    out.write(args.folder)


if __name__ == "__main__":
    main()
