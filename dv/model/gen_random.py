#!/usr/bin/env python3
"""Draw one constrained-random top-level case from a seed and write its JSON.

Usage: gen_random.py SEED [--profile ci|long] [-o CASE.json]
"""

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

def draw_job(rng, prof, tag):
    kind, looks, length, rows = draw_shape(rng, prof)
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


def draw_steps(rng, count):
    """Push while fewer than four jobs wait for their result, pop as results come."""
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
            steps.append({"op": "read", "addr": "CFG_ERR", "value": 0})
            steps.append({"op": "read", "addr": "ERR_INFO", "value": 0})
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
        {"op": "read", "addr": "IRQ_STATUS", "value": am.IRQ_JOB_END, "mask": 7},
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
    jobs = [draw_job(rng, prof, tag) for tag in tags]
    assign_rows(rng, jobs)
    slots = rng.sample(range(1, 255), count)
    wrap_job = rng.randrange(count) if rng.random() < 0.2 else None
    for index, job in enumerate(jobs):
        place_job(rng, job, slots[index], index == wrap_job)
    cfg = draw_cfg(rng)
    steps, changes = draw_steps(rng, count)
    return {
        "name": name,
        "description": "Constrained-random case drawn by gen_random.py from seed %d, "
                       "profile %s." % (seed, profile),
        "category": "random",
        "seed": rng.randrange(1 << 31),
        "cfg": cfg,
        "jobs": jobs,
        "steps": steps,
    }, prof, changes


def settle(spec, prof, changes):
    """Run the model once, then set each job's cap and result time-out.

    Caps keep the records a job writes within the profile's budget. Some jobs
    get a cap below their detection count, some exactly at it, so the overflow
    flag is seen both ways.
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
        if result.cfg_err:
            raise SystemExit("%s job %d fails the config checks (%03X)"
                             % (spec["name"], index, result.cfg_err))
        found = len(result.detections) + (result.overflow and am.MAX_CAP)
        if found > budget:
            cap = rng.randint(1, budget)
        elif found and rng.random() < 0.3:
            cap = rng.randint(1, found)
        else:
            cap = rng.choice([max(found, 1), found + 1, rng.randint(max(found, 1), am.MAX_CAP),
                              am.MAX_CAP])
        job["cap"] = cap
        timeouts[index] = gen_case.job_cycles(case.jobs[index], worst, min(found, cap))
    for step in spec["steps"]:
        if step["op"] == "result":
            step["timeout"] = timeouts[step["job"]]
    spec["steps"] = delta_pushes(rng, spec)

    # A watchdog budget far above any job's length must never expire
    extra = random.Random(spec["name"] + ":watchdog")
    if extra.random() < 0.4:
        budget = min(2 * max(timeouts.values()), am.WORD_MAX)
        spec["steps"].insert(1, {"op": "watchdog", "cycles": budget})


def delta_pushes(rng, spec):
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
        job = gen_case.build_job(step["job"], spec["jobs"][step["job"]])
        writes = job.register_writes()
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
    if key in ("rec_base", "snap_base"):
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
    parser.add_argument("--profile", choices=sorted(PROFILES), default="ci")
    parser.add_argument("-o", "--output")
    args = parser.parse_args()
    spec, prof, changes = draw_case(args.seed, args.profile)
    settle(spec, prof, changes)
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
