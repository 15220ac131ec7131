#!/usr/bin/env python3
"""Draw one constrained-random top-level case from a seed and write its JSON."""

import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_model as am  # noqa: E402
import gen_case  # noqa: E402

# Per profile: jobs a case, cells (L*R*D) a job, records a job, chance of an
# R = 512 job and of a job deeper than 16 rows
PROFILES = {
    "ci": dict(jobs=(10, 13), cells=320, wide_cells=1024, deep_cells=400,
               records=12, wide=0.08, deep=0.10, max_deep=40),
    "long": dict(jobs=(8, 14), cells=2048, wide_cells=4096, deep_cells=2048,
                 records=96, wide=0.15, deep=0.12, max_deep=256),
}

# Share of the jobs that take OS2D or CMLD2D, about two estimators in nine
TWO_D_SHARE = 2.0 / 9.0

SLOT_BYTES = 1 << 32
ADDR_SPACE = 1 << 40
PAGE = 4096


def aligned(rng, limit):
    """A multiple of 32 in [0, limit)."""
    return am.BEAT_BYTES * rng.randrange(max(limit // am.BEAT_BYTES, 1))


def pick(rng, choices):
    """choices: [(weight, value), ...]"""
    total = sum(weight for weight, _ in choices)
    point = rng.uniform(0, total)
    for weight, value in choices:
        point -= weight
        if point <= 0:
            return value
    return choices[-1][1]


# Job shape and window

def draw_shape(rng, prof):
    """Kind, L, R and D of a job, within the profile's cell budget."""
    looks = pick(rng, [(3, 1), (3, 2), (2, 3), (2, 4)])
    kind = pick(rng, [(prof["wide"], "wide"), (prof["deep"], "deep"),
                      (1 - prof["wide"] - prof["deep"], "small")])
    if kind == "wide":
        looks = min(looks, prof["wide_cells"] // 512)
        rows = rng.randint(1, max(prof["wide_cells"] // (512 * looks), 1))
        return kind, looks, 512, min(rows, 16)
    for _ in range(1000):
        if kind == "deep":
            length = rng.randint(3, 24)
            rows = rng.randint(17, prof["max_deep"])
            budget = prof["deep_cells"]
        else:
            length = rng.choice([rng.randint(3, 64), rng.randint(3, 64), 64, 3])
            rows = rng.choice([rng.randint(1, 16), rng.randint(1, 16), 16, 1, 2])
            budget = prof["cells"]
        if looks * length * rows <= budget:
            return kind, looks, length, rows
    raise SystemExit("no %s shape fits %d looks" % (kind, looks))


def edge_biased(rng, low, high):
    if high <= low:
        return low
    return pick(rng, [(1, low), (1, high), (3, rng.randint(low, high))])


def draw_window(rng, length, rows):
    reach = (length - 1) // 2          # Tr+Gr at most
    guard = edge_biased(rng, 0, min(am.MAX_GR, reach - 1))
    train = edge_biased(rng, 1, min(am.MAX_TR, reach - guard))
    depth = (rows - 1) // 2            # Td+Gd at most
    doppler_guard = edge_biased(rng, 0, min(am.MAX_GD, depth))
    doppler_train = edge_biased(rng, 0, min(am.MAX_TD, depth - doppler_guard))
    return train, guard, doppler_train, doppler_guard


def draw_chmask(rng):
    full = (1 << am.CHANNELS) - 1
    kind = pick(rng, [(3, "all"), (3, "sparse"), (1, "one"), (1, "last_beat"),
                      (1, "none"), (1, "words")])
    if kind == "all":
        return kind, full
    if kind == "sparse":
        density = rng.choice([0.05, 0.2, 0.5, 0.9])
        return kind, sum(1 << c for c in range(am.CHANNELS) if rng.random() < density)
    if kind == "one":
        return kind, 1 << rng.randrange(am.CHANNELS)
    if kind == "last_beat":
        bits = rng.randrange(1, 256)
        return kind, bits << (am.CHANNELS - 8)
    if kind == "words":
        mask = 0
        for word in range(am.CHANNELS // 32):
            mask |= rng.choice([0, 0xFFFFFFFF, rng.getrandbits(32)]) << (32 * word)
        return kind, mask
    return kind, 0


# Scene

def draw_scene(rng, job, noise_mean):
    scene = {"noise_mean": noise_mean}
    rows, length, looks = job["doppler"], job["range"], job["looks"]

    def cell():
        return rng.randrange(rows), rng.randrange(length)

    def some_looks():
        if looks == 1 or rng.random() < 0.6:
            return None
        return sorted(rng.sample(range(looks), rng.randint(1, looks)))

    targets = []
    for _ in range(rng.randint(0, 6)):
        d, r = cell()
        target = {"d": d, "r": r, "snr_db": round(rng.uniform(3, 40), 1),
                  "model": rng.choice(["steady", "swerling1"])}
        chosen = some_looks()
        if chosen:
            target["looks"] = chosen
        targets.append(target)

    # Interferer group: adjacent equal targets along range or Doppler
    if rng.random() < 0.3:
        d, r = cell()
        count = rng.randint(2, 8)
        snr = round(rng.uniform(10, 35), 1)
        along_range = rng.random() < 0.7
        for k in range(count):
            dd, rr = (d, r + k) if along_range else ((d + k) % rows, r)
            if rr < length:
                targets.append({"d": dd, "r": rr, "snr_db": snr, "model": "steady"})
    if targets:
        scene["targets"] = targets

    # Clutter edge: a stronger noise floor over part of the map
    if rng.random() < 0.3:
        edge = rng.randrange(length)
        span = [edge, length - 1] if rng.random() < 0.5 else [0, edge]
        region = {"r": span, "gain_db": round(rng.uniform(5, 30), 1)}
        if rng.random() < 0.4:
            d_low = rng.randrange(rows)
            region["d"] = [d_low, rng.randrange(d_low, rows)]
        chosen = some_looks()
        if chosen:
            region["looks"] = chosen
        scene["clutter"] = [region]

    if rng.random() < 0.25:
        scene["saturate"] = [list(cell()) for _ in range(rng.randint(1, 4))]
    if rng.random() < 0.1:
        scene["zero"] = [list(cell()) for _ in range(rng.randint(1, 3))]
    if rng.random() < 0.08:
        scene["row_constant"] = [[rng.randrange(rows), rng.randint(0, 200)]]
    return scene


# Threshold table

def draw_table(rng, width):
    mode = pick(rng, [(6, "pfa"), (2, "code"), (2, "overrides")])
    if mode == "code":
        return {"code": rng.choice([0, 1, am.TENTRY_MAX, rng.getrandbits(24),
                                    rng.randint(1, 40) << 16])}
    table = {"pfa": rng.choice([1e-1, 1e-2, 1e-3, 1e-4, 1e-6])}
    if mode == "overrides":
        table["entries"] = {
            str(rng.randrange(width)): rng.choice([0, am.TENTRY_MAX, rng.getrandbits(24)])
            for _ in range(rng.randint(1, 6))}
    return table


# Memory layout

def cube_layout(rng, length, rows):
    """(rstride, dstride, bytes spanned) of one look's cube."""
    kind = pick(rng, [(4, "packed"), (3, "padded"), (1, "doppler_inner"), (1, "far")])
    if kind == "packed":
        rstride = am.CELL_BYTES
        dstride = length * rstride + rng.choice([0, 0, aligned(rng, 2048)])
    elif kind == "padded":
        rstride = am.CELL_BYTES + am.BEAT_BYTES * rng.randint(1, 40)
        dstride = length * rstride + rng.choice([0, aligned(rng, 4096)])
    elif kind == "doppler_inner":
        dstride = am.CELL_BYTES
        rstride = rows * am.CELL_BYTES + rng.choice([0, aligned(rng, 1024)])
    else:
        rstride = 4096 + am.BEAT_BYTES * rng.randint(0, 24)
        dstride = length * rstride + aligned(rng, 8192)
    span = (rows - 1) * dstride + (length - 1) * rstride + am.CELL_BYTES
    if kind == "doppler_inner":
        span = (length - 1) * rstride + rows * am.CELL_BYTES
    return rstride, dstride, span


def place_job(rng, job, slot, wrap):
    """Cube, map, record and snapshot bases of a job inside its own 4 GB slot.

    Items go in a random order with random gaps, so 4 KB crossings fall
    anywhere. With wrap the slot is the last one and its items straddle the top
    of the 40-bit space.
    """
    looks = job["looks"]
    items = []
    for look in range(looks):
        rstride, dstride, span = cube_layout(rng, job["range"], job["doppler"])
        job["rstride"][look] = rstride
        job["dstride"][look] = dstride
        items.append(("cube", look, span))
        items.append(("map", look, am.MAP_PITCH * job["doppler"]))
    items.append(("rec", 0, am.RECORD_BYTES * am.MAX_CAP))
    items.append(("snap", 0, am.CELL_BYTES * looks * am.MAX_CAP))
    rng.shuffle(items)

    total = sum(size for _, _, size in items) + len(items) * 2 * PAGE
    if wrap:
        cursor = ADDR_SPACE - aligned(rng, total)
    else:
        cursor = slot * SLOT_BYTES + aligned(rng, 1 << 20)
    for name, look, size in items:
        cursor += aligned(rng, 2 * PAGE)
        base = cursor & am.ADDR_MASK
        if name == "cube":
            job["cube_base"][look] = base
        elif name == "map":
            job["map_base"][look] = base
        elif name == "rec":
            job["rec_base"] = base
        else:
            job["snap_base"] = base
        cursor += (size + am.BEAT_BYTES - 1) // am.BEAT_BYTES * am.BEAT_BYTES

    # Registers of unused looks are not checked, so they get junk
    for look in range(looks, am.MAX_LOOKS):
        job["cube_base"][look] = rng.getrandbits(40)
        job["map_base"][look] = rng.getrandbits(40)
        job["dstride"][look] = rng.getrandbits(32)
        job["rstride"][look] = rng.getrandbits(10)


# Whole job

def draw_job(rng, prof, tag, shape, level=None):
    """A job of the given shape. level, the noise mean and integration shift of
    an earlier job, gives it the same map-word level."""
    kind, looks, length, rows = shape
    train, guard, doppler_train, doppler_guard = draw_window(rng, length, rows)
    est = rng.randrange(7)
    pooled = int(looks > 1 and rng.random() < 0.3 or looks == 1 and rng.random() < 0.05)
    noise_mean = int(2 ** rng.uniform(3, 22))
    mask_kind, chmask = draw_chmask(rng)
    job = {
        "comment": "%s %dx%dx%d %s mask %s" % (kind, looks, rows, length,
                                              [k for k, v in am.EST_NAMES.items()
                                               if v == est][0], mask_kind),
        "looks": looks, "est": est, "pooled": pooled,
        "fuse_k": rng.randint(0, 7) if pooled else edge_biased(rng, 1, looks),
        "filter": int(rng.random() < 0.7),
        "range": length, "doppler": rows,
        "tr": train, "gr": guard, "td": doppler_train, "gd": doppler_guard,
        "shift": pick(rng, [(3, rng.randint(0, 31)), (1, 0), (1, 31)]),
        "osk": edge_biased(rng, 1, 2 * train),
        "wa": rng.choice([0, 65535, 16384, rng.getrandbits(16)]),
        "wb": rng.choice([0, 65535, 16384, rng.getrandbits(16)]),
        "censor": rng.getrandbits(32),
        "chmask": "0x%048X" % chmask,
        "tag": tag,
        "cube_base": [0] * am.MAX_LOOKS, "map_base": [0] * am.MAX_LOOKS,
        "dstride": [0] * am.MAX_LOOKS, "rstride": [0] * am.MAX_LOOKS,
    }
    if level:
        noise_mean, job["shift"] = level[:2]
        job["comment"] += " level of job %d" % level[2]
    if est == am.EST_CC:
        job["censor"] = pick(rng, [
            (6, int(noise_mean * rng.choice([0.5, 1, 1.5, 2, 4, 8]))),
            (1, 0), (1, am.WORD_MAX)])
    if est not in (am.EST_OS, am.EST_CMLD) and rng.random() < 0.5:
        job["osk"] = rng.randint(0, 127)
    job["scene"] = draw_scene(rng, job, noise_mean)
    job["table"] = draw_table(rng, am.TROW_ENTRIES)
    if pooled:
        job["pool_table"] = draw_table(rng, am.POOL_ENTRIES)
    return job


def draw_two_d(rng, job):
    """Turn some jobs into OS2D or CMLD2D, with a rank K from 1 to 2*Tr+2*Td.

    This stream is drawn after every other field, so that a job which stays
    as it was keeps all of its draws. A CENSOR left from CC is ignored.
    """
    if rng.random() >= TWO_D_SHARE:
        return
    names = {code: name for name, code in am.EST_NAMES.items()}
    old = names[job["est"]]
    job["est"] = rng.choice([am.EST_OS2D, am.EST_CMLD2D])
    job["osk"] = edge_biased(rng, 1, 2 * job["tr"] + 2 * job["td"])
    job["comment"] = job["comment"].replace(" %s mask " % old,
                                            " %s mask " % names[job["est"]], 1)


def assign_rows(rng, jobs):
    """Per-look rows and pooled regions that no two jobs share."""
    pooled = [job for job in jobs if job["pooled"]]
    while 4 * len(pooled) + len(jobs) > am.TABLE_ENTRIES // am.TROW_ENTRIES:
        job = pooled.pop()
        job["pooled"] = 0
        job["fuse_k"] = edge_biased(rng, 1, job["looks"])
        del job["pool_table"]
    regions = list(range(am.TABLE_ENTRIES // am.POOL_ENTRIES))
    rng.shuffle(regions)
    taken = set()
    for job in jobs:
        if job["pooled"]:
            job["pregion"] = regions.pop()
            taken.update(range(4 * job["pregion"], 4 * job["pregion"] + 4))
        else:
            job["pregion"] = rng.randrange(8)
    for job in jobs:
        free = [row for row in range(32) if row not in taken]
        job["trow"] = rng.choice(free)
        taken.add(job["trow"])


# Clutter map

READ_MODES = ("LEARN", "DETECT", "ALONE")
CLUTTER_CASES = 0.6     # cases that use the clutter map at all
CLUTTER_FAULT = 0.35    # of those, cases with a job failing each clutter check


def draw_tc(rng):
    """Tc over its whole range, mostly multipliers between 1 and 40."""
    return pick(rng, [(1, 0), (1, am.TC_MAX), (1, rng.getrandbits(24)),
                      (1, rng.randrange(1 << 16)),
                      (6, int(2 ** rng.uniform(0, 5.3) * 65536))])


def draw_cshift(rng, mode):
    """1 to 8, edges often. Init and Off ignore the field, so any value goes."""
    if mode in READ_MODES:
        return pick(rng, [(1, 1), (1, 8), (4, rng.randint(1, 8))])
    return pick(rng, [(3, rng.randint(1, 8)), (1, 0), (1, rng.randint(9, 15))])


def draw_offset(rng, length):
    """Map offset in its region. A row of 8R bytes crosses 4 KB when it starts
    less than 8R bytes below a page boundary, which needs R > 4."""
    rows_cross = (length + 3) // 4 - 1          # beats of a row past its first
    choices = [(3, 0), (2, aligned(rng, PAGE))]
    if rows_cross > 0:
        choices.append((5, PAGE - am.BEAT_BYTES * rng.randint(1, rows_cross)))
    return pick(rng, choices)


def plan_clutter(rng, count):
    """Which jobs carry a clutter map, in which mode and on which map.

    A case either leaves the clutter map off or runs up to three maps, each
    a chain of jobs that read what the job before wrote. The later jobs of a
    chain mostly repeat the shape and noise floor of its first job, so the
    map keeps its meaning. A few jobs may be drawn to fail a clutter check.
    """
    plans = [{"mode": None} for _ in range(count)]
    if rng.random() >= CLUTTER_CASES:
        return plans
    faults = {}
    for check in ("CMODE", "CSHIFT", "CALIGN"):
        index = rng.randrange(count)
        if rng.random() < CLUTTER_FAULT and index not in faults:
            faults[index] = check
    names = ["A", "B", "C"][:rng.randint(1, 3)]
    chains = {}
    for index, plan in enumerate(plans):
        if index in faults:
            # A failed job writes no clutter word, so it may sit inside a chain
            plan["fault"] = faults[index]
            if plan["fault"] == "CMODE":
                plan["mode"] = rng.randint(5, 7)
            elif plan["fault"] == "CSHIFT":
                plan["mode"] = rng.choice(READ_MODES)
                if chains and rng.random() < 0.4:
                    name = rng.choice(sorted(chains))
                    plan.update(map=name, separate=chains[name]["separate"],
                                init=chains[name]["init"])
            else:
                plan["mode"] = rng.choice(("INIT",) + READ_MODES)
            continue
        role = pick(rng, [(2, "off"), (7, "chain"), (1, "single")])
        if role == "off":
            # Off alone, or with junk in the fields that Off ignores
            plan["mode"] = "OFF" if rng.random() < 0.3 else None
            continue
        name = rng.choice(names) if role == "chain" else "S%d" % index
        chain = chains.get(name)
        if chain is None:
            chains[name] = {"first": index, "separate": rng.random() < 0.4}
            plan["mode"] = pick(rng, [(6, "INIT"), (4, "read")])
            if plan["mode"] == "read":
                plan["mode"] = pick(rng, [(3, "LEARN"), (4, "DETECT"), (2, "ALONE")])
                plan["init"] = pick(rng, [(6, "random"), (2, "mean"), (1, "none")])
            else:
                plan["init"] = pick(rng, [(3, "none"), (1, "random")])
        else:
            plan["mode"] = pick(rng, [(3, "LEARN"), (4, "DETECT"), (2, "ALONE"),
                                      (1, "INIT")])
            plan["init"] = chain["init"]
            if rng.random() < 0.9:
                plan["shape_of"] = chain["first"]
            if rng.random() < 0.8:
                plan["noise_of"] = chain["first"]
        chain = chains[name]
        chain.setdefault("init", plan["init"])
        plan["map"] = name
        plan["separate"] = chain["separate"]
    return plans


def clutter_keys(rng, plan, job, maps):
    """The clutter keys of one job, its comment word and the CFG_ERR bits it
    is meant to raise."""
    mode = plan["mode"]
    if mode is None:
        return {}, None, 0
    keys = {"cmode": mode, "cshift": draw_cshift(rng, mode), "tc": "0x%06X" % draw_tc(rng)}
    fault = plan.get("fault")
    if mode == "OFF" or fault in ("CMODE", "CALIGN"):
        # Bases that no check looks at: any value for Off, CMODE above 4 and
        # looks past L, and cin for Init
        keys["cin"] = ["0x%010X" % rng.getrandbits(40) for _ in range(am.MAX_LOOKS)]
        keys["cout"] = ["0x%010X" % rng.getrandbits(40) for _ in range(am.MAX_LOOKS)]
        if mode == "OFF":
            return keys, "cmap off", 0
        if fault == "CMODE":
            return keys, "cmode %d" % mode, 1 << am.CFGERR_CMODE
        checked = ["cout"] if mode == "INIT" else ["cin", "cout"]
        for look in range(job["looks"]):
            for key in checked:
                keys[key][look] = "0x%010X" % aligned(rng, ADDR_SPACE)
        look = rng.randrange(job["looks"])
        key = rng.choice(checked)
        keys[key][look] = "0x%010X" % (aligned(rng, ADDR_SPACE) + rng.randint(1, 31))
        return keys, "%s misaligned %s look %d" % (mode.lower(), key, look), 1 << am.CFGERR_CALIGN
    expected = 0
    if fault == "CSHIFT":
        keys["cshift"] = rng.choice([0, rng.randint(9, 15)])
        expected = 1 << am.CFGERR_CSHIFT
        if "map" not in plan:
            return keys, "%s cshift %d" % (mode.lower(), keys["cshift"]), expected
    if mode == "ALONE" and job["est"] == am.EST_CC and rng.random() < 0.4:
        # Every training cell censored: the estimator is unused, and Alone
        # still declares on the clutter test
        job["censor"] = 0
    name = plan["map"]
    cmap = maps.get(name)
    if cmap is None:
        init = plan["init"]
        if init == "mean":
            init = {"mean": max(1, int(job["scene"]["noise_mean"]
                                       * rng.choice([0.25, 0.5, 1, 2, 4])))}
        cmap = maps[name] = {"name": name, "separate": plan.get("separate", False),
                             "init": init, "offset": draw_offset(rng, job["range"])}
    keys["cmap"] = dict(cmap)
    word = "cmap %s %s" % (name, mode.lower())
    if cmap["separate"]:
        word += " separate"
    if expected:
        word += " cshift %d" % keys["cshift"]
    return keys, word, expected


def stress_clutter(rng, cfg, jobs, steps):
    """Slow clutter reads and held clutter writes, through the memory's own
    knobs and, for one map, extra latency on ARID 2 alone."""
    if not any(job.get("cmap") for job in jobs):
        return 0
    if rng.random() < 0.35:
        cfg["w_stall"] = rng.choice([25, 50])
        cfg["b_stall"] = rng.choice([30, 60])
        cfg["aw_stall"] = 30
    if rng.random() < 0.25:
        cfg["rd_lat"] = rng.randint(121, 300)
        cfg["r_stall"] = rng.choice([25, 40])
    readers = [index for index, job in enumerate(jobs)
               if job.get("cmap") and job.get("cmode") in READ_MODES]
    if not readers or rng.random() >= 0.5:
        return 0
    index = rng.choice(readers)
    extra = pick(rng, [(2, rng.randint(50, 400)), (1, rng.randint(400, 2000))])
    steps.insert(1, {"op": "slow", "job": index, "stream": "cmap_rd",
                     "look": rng.randrange(jobs[index]["looks"]), "extra": extra})
    return extra


def clutter_cycles(job, cfg, extra):
    """Time-out allowance for a job's clutter traffic, as if every chunk were
    read and written one after another."""
    if job.get("cmode") not in ("INIT",) + READ_MODES:
        return 0
    chunks = job["looks"] * job["doppler"] * ((job["range"] + 63) // 64)
    latency = cfg.get("rd_lat", 200) + extra + cfg.get("wr_lat", 1) + 128
    stall = max(cfg.get(k, 0) for k in ("r_stall", "w_stall", "aw_stall", "b_stall"))
    return int(2 * chunks * latency * 100 / max(100 - stall, 10))


# Interference detection and blanking

BLANK_SHARE = 0.3       # jobs that run the column tests
BLANK_FAULT = 0.3       # cases with a job failing one of the blanking checks


def blanking_allowed(job):
    """Estimator and fusion that the blanking checks accept."""
    if job["est"] == am.EST_WCA:
        return False
    return not job["pooled"] or job["est"] in (am.EST_CA, am.EST_CC)


def draw_raise(rng, job):
    """A few columns of one look with a raised noise floor."""
    length = job["range"]
    first = rng.randrange(length)
    last = min(length - 1, first + pick(rng, [(3, 0), (3, rng.randint(1, 3)),
                                               (1, rng.randint(4, 16))]))
    entry = {"look": rng.randrange(job["looks"]),
             "cols": {"from": first, "to": last},
             "factor_db": round(pick(rng, [(4, rng.uniform(3, 15)),
                                           (1, rng.uniform(15, 30)),
                                           (1, rng.uniform(0.5, 3))]), 1)}
    job["scene"].setdefault("raise", []).append(entry)


def blank_keys(rng, job):
    """IMODE, Ti, Pc and Nf of a job, and its comment word."""
    looks = job["looks"]
    mean = job["scene"]["noise_mean"]
    cross = looks >= 2 and rng.random() < 0.5
    keys = {"imode": "CROSS" if cross else "ABSOLUTE"}
    keys["ti"] = "0x%06X" % pick(rng, [(1, 0), (1, am.TI_MAX),
                                       (1, rng.getrandbits(24)),
                                       (7, int(rng.uniform(1.1, 4.0) * 65536))])
    keys["pc"] = pick(rng, [(5, am.WORD_MAX), (3, int(mean * rng.uniform(1.5, 8))),
                            (1, rng.getrandbits(32)), (1, 0)])
    keys["nf"] = [pick(rng, [(6, int(mean * rng.uniform(0.5, 1.5))),
                             (1, 0), (1, am.WORD_MAX), (1, rng.getrandbits(32))])
                  for _ in range(am.MAX_LOOKS)]
    return keys, "blank %s" % keys["imode"].lower()


def mask_base_of(rng, slot, wrap):
    """A 64-byte aligned mask in the job's slot, clear of its other items.

    The items of a slot take its first few tens of MB, so the second half is
    free. A wrapped job's items reach into slot 0 from address 0, and its mask
    goes to the middle of that slot instead.
    """
    offset = SLOT_BYTES // 2 + am.MASK_ALIGN * rng.randrange(1 << 20)
    return (0 if wrap else slot * SLOT_BYTES) + offset


def blank_fault(rng, job):
    """Make a job fail one of the blanking checks. Returns the word and bits."""
    checks = ["IMODE", "IEST", "IALIGN"]
    if job["looks"] == 1:
        checks.append("ICROSS")
    check = rng.choice(checks)
    bits = 0
    if check == "IMODE":
        job["imode"] = 3
        bits = 1 << am.CFGERR_IMODE
        if not blanking_allowed(job):
            bits |= 1 << am.CFGERR_IEST
    elif check == "ICROSS":
        job["imode"] = "CROSS"
        bits = 1 << am.CFGERR_ICROSS
        if not blanking_allowed(job):
            bits |= 1 << am.CFGERR_IEST
    elif check == "IEST":
        if job["pooled"] and rng.random() < 0.5:
            job["est"] = rng.choice([am.EST_GO, am.EST_SO, am.EST_OS2D, am.EST_CMLD2D])
            job["osk"] = edge_biased(rng, 1, 2 * job["tr"])
        else:
            job["est"] = am.EST_WCA
        bits = 1 << am.CFGERR_IEST
    else:
        job["mask_base"] += pick(rng, [(3, am.BEAT_BYTES), (1, rng.randint(1, 63))])
        bits = 1 << am.CFGERR_IALIGN
        if not blanking_allowed(job):
            bits |= 1 << am.CFGERR_IEST
    return "fails %s" % check, bits


def draw_blanking(rng, jobs, slots, wrap_job, faults):
    """Turn some jobs into blanking jobs, and maybe one into a failing one.

    This stream is drawn after every other field, so a job that stays Off
    keeps all of its draws. Jobs already drawn to fail a check are left alone.
    """
    fault_job = None
    if rng.random() < BLANK_FAULT:
        fault_job = rng.randrange(len(jobs))
        # A job on a clutter map chain stays as planned
        if fault_job in faults or "cmap" in jobs[fault_job]:
            fault_job = None
    for index, job in enumerate(jobs):
        chosen = rng.random() < BLANK_SHARE
        if index != fault_job and (not chosen or index in faults
                                   or not blanking_allowed(job)):
            continue
        keys, word = blank_keys(rng, job)
        job.update(keys)
        job["mask_base"] = mask_base_of(rng, slots[index], index == wrap_job)
        for _ in range(pick(rng, [(2, 0), (5, 1), (2, 2)])):
            draw_raise(rng, job)
        if index == fault_job:
            word, bits = blank_fault(rng, job)
            faults[index] = bits
        job["comment"] += " " + word


# Doppler ambiguity resolution

STAGGER_SHARE = 0.15    # jobs that run in stagger mode
STAGGER_FAULT = 0.25    # cases with a job failing one of the stagger checks
NICE_RATIOS = (17 / 16, 9 / 8, 15 / 16, 5 / 4, 7 / 8, 33 / 32)


def aliased(doppler, rhos, folds, tau):
    """Some hypothesis step h up to 2M lies within 2*tau of 0 in every look."""
    size = doppler << 16
    for h in range(1, 2 * folds + 1):
        if all(min(h * (doppler * rho) % size, -h * (doppler * rho) % size) <= tau << 12
               for rho in rhos):
            return True
    return False


def draw_ratios(rng, looks):
    """RHO fields of looks 1 to 3, from chirp periods and carriers or a plain
    fraction. Looks past L get junk, which no check reads."""
    out = []
    for _ in range(1, am.MAX_LOOKS):
        if rng.random() < 0.3:
            ratio = rng.choice(NICE_RATIOS)
        else:
            ratio = rng.uniform(0.9, 1.2) * rng.uniform(76.0, 81.0) / rng.uniform(76.0, 81.0)
        out.append(int(ratio * 65536 + 0.5))
    for look in range(max(looks, 1), am.MAX_LOOKS):
        out[look - 1] = rng.getrandbits(18)
    return out


def stagger_keys(rng, job, alias):
    """SMODE, FOLDS, TAU and RHO of a stagger job, aliasing or not as asked,
    and moving targets at several folds. None when no draw fits."""
    looks, rows = job["looks"], job["doppler"]
    for _ in range(200):
        rho = draw_ratios(rng, looks)
        folds = pick(rng, [(1, 0), (2, rng.randint(1, 3)), (2, rng.randint(4, 7))])
        tau = pick(rng, [(5, rng.randint(8, 48)), (1, rng.randint(0, 255)), (1, 0)])
        if aliased(rows, rho[:looks - 1], folds, tau) == alias:
            break
    else:
        return None
    keys = {"smode": 1, "folds": folds, "tau": tau, "rho": rho,
            "fuse_k": rng.randint(0, 7)}
    if looks >= 2 and not alias:
        scene = job["scene"]
        scene["stagger"] = {"rho": [value / 65536 for value in rho[:looks - 1]]}
        moving = []
        for _ in range(rng.randint(0, 5)):
            fold = rng.randint(-folds, folds)
            target = {"u": round(fold * rows + rng.uniform(0, rows), 2),
                      "r": rng.randrange(job["range"]),
                      "snr_db": round(rng.uniform(10, 35), 1)}
            if job["range"] > 2 and rng.random() < 0.3:
                target["walk"] = [0] + [rng.choice([-1, 0, 1]) for _ in range(1, looks)]
                edge = [target["r"] + step for step in target["walk"]]
                if min(edge) < 0 or max(edge) >= job["range"]:
                    del target["walk"]
            if rng.random() < 0.3:
                target["split"] = True
            moving.append(target)
        if moving:
            scene["moving"] = moving
    return keys


def draw_stagger(rng, jobs, faults):
    """Turn some jobs into stagger jobs, and maybe one into a failing one.

    This stream is drawn after every other field, so a job that stays as it
    was keeps all of its draws. Jobs already drawn to fail a check and jobs on
    a clutter map chain that would fail are left alone.
    """
    fault_job = None
    if rng.random() < STAGGER_FAULT:
        fault_job = rng.randrange(len(jobs))
        if fault_job in faults or "cmap" in jobs[fault_job]:
            fault_job = None
    for index, job in enumerate(jobs):
        if index == fault_job:
            bits = 0
            if job["looks"] < 2:
                bits |= 1 << am.CFGERR_SLOOKS
            if job["pooled"]:
                bits |= 1 << am.CFGERR_SPOOL
            alias = not bits or rng.random() < 0.5
            keys = stagger_keys(rng, job, alias)
            if keys is None:
                continue
            job.update(keys)
            # SALIAS is judged only with two or more looks
            if job["looks"] >= 2 and aliased(job["doppler"], keys["rho"][:job["looks"] - 1],
                                             keys["folds"], keys["tau"]):
                bits |= 1 << am.CFGERR_SALIAS
            # A job that fails FUSE without stagger passes it now
            faults[index] = bits
            job["comment"] += " stagger fails %05X" % bits
            continue
        if (rng.random() >= STAGGER_SHARE or index in faults or job["looks"] < 2
                or job["pooled"]):
            continue
        keys = stagger_keys(rng, job, False)
        if keys is None:
            continue
        job.update(keys)
        job["comment"] += " stagger M %d" % keys["folds"]


def draw_cfg(rng):
    return {
        "rd_lat": pick(rng, [(2, rng.randint(1, 8)), (3, rng.randint(9, 120)),
                             (2, rng.randint(121, 300))]),
        "wr_lat": pick(rng, [(1, 1), (3, rng.randint(2, 60)), (1, rng.randint(61, 250))]),
        "r_stall": rng.choice([0, 0, 5, 10, 25, 40]),
        "w_stall": rng.choice([0, 0, 5, 10, 25, 50]),
        "ar_stall": rng.choice([0, 0, 10, 30]),
        "aw_stall": rng.choice([0, 0, 10, 30]),
        "b_stall": rng.choice([0, 0, 10, 30, 60]),
        "reorder": int(rng.random() < 0.6),
    }


def draw_steps(rng, count, faults=()):
    """Push while fewer than four jobs wait for their result, pop as results come.

    A job drawn to fail its config check halts the queue, so its result is
    followed by RESUME, and ERROR stays raised to the end.
    """
    steps = [{"op": "tables"}]
    pushed = popped = 0
    changes = []
    while popped < count:
        waiting = pushed - popped
        if pushed < count and (waiting == 0 or (waiting < 4 and rng.random() < 0.6)):
            steps.append({"op": "push", "job": pushed})
            pushed += 1
        else:
            steps.append({"op": "result", "job": popped})
            # CFG_ERR belongs to the latest job to start, which may be a
            # failing one already queued behind this result
            if not any(popped < fault < pushed for fault in faults):
                steps.append({"op": "read", "addr": "CFG_ERR", "value": 0})
            steps.append({"op": "read", "addr": "ERR_INFO", "value": 0})
            if popped in faults:
                steps.append({"op": "resume"})
            popped += 1
        if rng.random() < 0.15:
            steps.append({"op": "delay", "cycles": rng.randint(1, 1000)})
        if rng.random() < 0.1 and popped < count:
            key = rng.choice(["rd_lat", "r_stall", "w_stall", "b_stall", "reorder"])
            value = {"rd_lat": rng.randint(1, 300), "reorder": rng.randint(0, 1)}.get(
                key, rng.choice([0, 10, 30]))
            steps.append({"op": "raw", "line": "CFG %s %d" % (key, value)})
            changes.append((key, value))

    # Idle at the end, an empty result queue, and only JOB_END raised
    steps += [
        {"op": "read", "addr": "STATUS", "value": 0, "mask": "0x77F"},
        {"op": "read", "addr": "OUTSTANDING", "value": 0},
        {"op": "read", "addr": "RESULT_STATUS", "value": 0},
        {"op": "read", "addr": "RESULT_TAG", "value": 0},
        {"op": "read", "addr": "RESULT_RECORDS", "value": 0},
        {"op": "read", "addr": "RESULT_SAT", "value": 0},
        {"op": "raw", "line": "WE %04X %08X" % (am.REG_CTRL, am.CTRL_POP)},
        {"op": "read", "addr": "IRQ_STATUS", "mask": 7,
         "value": am.IRQ_JOB_END | (am.IRQ_ERROR if faults else 0)},
        {"op": "write", "addr": "IRQ_STATUS", "value": 7},
        {"op": "read", "addr": "IRQ_STATUS", "value": 0, "mask": 7},
    ]
    return steps, changes


def draw_case(seed, profile):
    prof = PROFILES[profile]
    rng = random.Random("%s:%d" % (profile, seed))
    name = "rnd_%s_%d" % (profile, seed)
    count = rng.randint(*prof["jobs"])
    tags = rng.sample(range(1 << 16), count)

    # The clutter map draws from its own stream, so the other fields keep theirs
    clutter_rng = random.Random("%s:%d:clutter" % (profile, seed))
    plans = plan_clutter(clutter_rng, count)
    jobs, shapes = [], []
    for tag, plan in zip(tags, plans):
        if "shape_of" in plan:
            shapes.append(shapes[plan["shape_of"]])
        else:
            shapes.append(draw_shape(rng, prof))
        level = None
        if "noise_of" in plan:
            first = jobs[plan["noise_of"]]
            level = (first["scene"]["noise_mean"], first["shift"], plan["noise_of"])
        jobs.append(draw_job(rng, prof, tag, shapes[-1], level))

        # Targets that stay put from frame to frame, which the map learns
        first = plan.get("shape_of")
        if first is not None and clutter_rng.random() < 0.6:
            fixed = jobs[first]["scene"].get("targets", [])
            scene = jobs[-1]["scene"]
            scene["targets"] = [dict(target, model="steady") for target in fixed] + \
                scene.get("targets", [])
            if not scene["targets"]:
                del scene["targets"]
    assign_rows(rng, jobs)
    slots = rng.sample(range(1, 255), count)

    # The clutter maps have an area of their own, which no job slot may take
    reserved = gen_case.CMAP_AREA // SLOT_BYTES
    free = [slot for slot in range(1, 255) if slot not in slots and slot != reserved]
    slots = [free[0] if slot == reserved else slot for slot in slots]
    wrap_job = rng.randrange(count) if rng.random() < 0.2 else None
    for index, job in enumerate(jobs):
        place_job(rng, job, slots[index], index == wrap_job)
    cfg = draw_cfg(rng)

    maps = {}
    faults = {}
    for index, (job, plan) in enumerate(zip(jobs, plans)):
        keys, word, expected = clutter_keys(clutter_rng, plan, job, maps)
        job.update(keys)
        if word:
            job["comment"] += " " + word
        if expected:
            faults[index] = expected
    estimator_rng = random.Random("%s:%d:estimator" % (profile, seed))
    for job in jobs:
        draw_two_d(estimator_rng, job)
    blank_rng = random.Random("%s:%d:blank" % (profile, seed))
    draw_blanking(blank_rng, jobs, slots, wrap_job, faults)
    stagger_rng = random.Random("%s:%d:stagger" % (profile, seed))
    draw_stagger(stagger_rng, jobs, faults)
    steps, changes = draw_steps(rng, count, faults)
    slow = stress_clutter(clutter_rng, cfg, jobs, steps)
    return {
        "name": name,
        "description": "Constrained-random case drawn by gen_random.py from seed %d, "
                       "profile %s." % (seed, profile),
        "category": "random",
        "seed": rng.randrange(1 << 31),
        "cfg": cfg,
        "jobs": jobs,
        "steps": steps,
    }, prof, changes, {"faults": faults, "slow": slow}


def settle(spec, prof, changes, clutter):
    """Run the model once, then set each job's cap and result time-out.

    Caps keep the records a job writes within the profile's budget. Some jobs
    get a cap below their detection count, some exactly at it, so the overflow
    flag is seen both ways. The cap changes no clutter word, so the model run
    with the largest cap gives every job's map.
    """
    rng = random.Random(spec["name"] + ":cap")
    for job in spec["jobs"]:
        job["cap"] = am.MAX_CAP
    case = gen_case.Case(json.loads(json.dumps(spec)))
    case.prepare()
    worst = dict(spec["cfg"])
    for key, value in changes:
        worst[key] = max(worst.get(key, 0), value)
    budget = prof["records"]
    timeouts = {}
    for index, (job, result) in enumerate(zip(spec["jobs"], case.results)):
        wanted = clutter["faults"].get(index, 0)
        if result.cfg_err != wanted:
            raise SystemExit("%s job %d fails the config checks with %04X, not %04X"
                             % (spec["name"], index, result.cfg_err, wanted))
        found = len(result.detections) + (result.overflow and am.MAX_CAP)
        if found > budget:
            cap = rng.randint(1, budget)
        elif found and rng.random() < 0.3:
            cap = rng.randint(1, found)
        else:
            cap = rng.choice([max(found, 1), found + 1, rng.randint(max(found, 1), am.MAX_CAP),
                              am.MAX_CAP])
        job["cap"] = cap
        case.jobs[index].cap = cap
        timeouts[index] = (gen_case.job_cycles(case.jobs[index], worst, min(found, cap))
                           + clutter_cycles(job, worst, clutter["slow"]))
    for step in spec["steps"]:
        if step["op"] == "result":
            step["timeout"] = timeouts[step["job"]]
            pending = step["job"]
        elif step["op"] == "read" and step["addr"] == "CFG_ERR":
            step["value"] = case.results[pending].cfg_err
    spec["steps"] = delta_pushes(rng, spec, case.jobs)

    # A watchdog budget far above any job's length must never expire
    extra = random.Random(spec["name"] + ":watchdog")
    if extra.random() < 0.4:
        budget = min(2 * max(timeouts.values()), am.WORD_MAX)
        spec["steps"].insert(1, {"op": "watchdog", "cycles": budget})


def delta_pushes(rng, spec, jobs):
    """Turn some pushes into writes of only the staging registers that change.

    The staging registers reset to 0 and keep their values after a push, so a
    push may rewrite just what differs from the job pushed before it, in any
    order.
    """
    staged = {}
    steps = []
    for step in spec["steps"]:
        if step["op"] != "push":
            steps.append(step)
            continue
        writes = jobs[step["job"]].register_writes()
        if rng.random() < 0.5:
            steps.append(step)
        else:
            changed = [(addr, value) for addr, value in writes
                       if staged.get(addr, 0) != value]
            rng.shuffle(changed)
            steps.append({"op": "raw", "line": "MARK push job %d, %d staging writes"
                          % (step["job"], len(changed))})
            steps += [{"op": "raw", "line": "W %04X %08X" % (addr, value)}
                      for addr, value in changed]
            steps.append({"op": "raw", "line": "W %04X %08X" % (am.REG_CTRL, am.CTRL_PUSH)})
        staged.update(writes)
    return steps


def readable(key, value):
    """Addresses in hex and the estimator by name (gen_case reads both)."""
    if key in ("cube_base", "map_base"):
        return ["0x%010X" % v for v in value]
    if key in ("rec_base", "snap_base", "mask_base"):
        return "0x%010X" % value
    if key == "est":
        return [name for name, code in am.EST_NAMES.items() if code == value][0]
    return value


def case_text(spec):
    """JSON with one key of a job, and one step, a line."""
    lines = []
    for key, value in spec.items():
        if key == "jobs":
            jobs = []
            for job in value:
                fields = ",\n".join("   %s: %s" % (json.dumps(k), json.dumps(readable(k, v)))
                                     for k, v in job.items())
                jobs.append("  {\n%s\n  }" % fields)
            lines.append(' "jobs": [\n%s\n ]' % ",\n".join(jobs))
        elif key == "steps":
            steps = ",\n".join("  " + json.dumps(step) for step in value)
            lines.append(' "steps": [\n%s\n ]' % steps)
        else:
            lines.append(" %s: %s" % (json.dumps(key), json.dumps(value)))
    return "{\n%s\n}\n" % ",\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("seed", type=int)
    parser.add_argument("--profile", choices=sorted(PROFILES), default="ci",
                        help="size of the drawn jobs")
    parser.add_argument("-o", "--output", metavar="CASE.json",
                        help="file to write, else standard output")
    args = parser.parse_args()
    spec, prof, changes, clutter = draw_case(args.seed, args.profile)
    settle(spec, prof, changes, clutter)
    text = case_text(spec)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    for index, job in enumerate(spec["jobs"]):
        print("%s job %d: %s cap %d" % (spec["name"], index, job["comment"], job["cap"]),
              file=sys.stderr)


if __name__ == "__main__":
    main()
