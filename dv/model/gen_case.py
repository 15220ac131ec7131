#!/usr/bin/env python3
"""Build one top-level test case: mem.hex, apb.txt and expect.txt."""

import argparse
import copy
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_model as am  # noqa: E402
import thresholds  # noqa: E402

DEFAULT_PFA = 1e-4
TARGET_AMPLITUDE = 576  # wanted mean |x|^2 per channel, in LSB^2
JOB_REGION = 1 << 32
CUBE_REGION = 0x0800_0000
MAP_OFFSET = 0x2000_0000
MAP_REGION = 0x0010_0000
REC_OFFSET = 0x2100_0000
SNAP_OFFSET = 0x2200_0000
MASK_OFFSET = 0x2300_0000
STATUS_JOB_FIELDS = 0x77F  # BUSY, HALTED, TABLE_BUSY, UNWINDING, JOBQ, RESQ
STATUS_NAMES = {"DONE": am.RES_DONE, "CONFIG": am.RES_CONFIG, "BUS": am.RES_BUS,
                "TIMEOUT": am.RES_TIMEOUT, "ABORTED": am.RES_ABORTED}

# Clutter maps live apart from the per-job blocks, so that jobs can share them.
# A map name gets a region with two buffers (the second for separate bases),
# and each buffer holds four looks of up to 256 rows of 4 KB.
CMAP_AREA = 0x80_0000_0000
CMAP_REGION = 0x0100_0000
CMAP_BUFFER = 0x0080_0000
CMAP_LOOK = 0x0020_0000
CMAP_PITCH = 4096
CMAP_CHUNK_WORDS = 64
CMAP_WORD_BYTES = 8
CMODES = {"OFF": 0, "INIT": 1, "LEARN": 2, "DETECT": 3, "ALONE": 4}
CMODE_READS = (2, 3, 4)
CMODE_WRITES = (1, 2, 3, 4)

# Registers added with the clutter map, for reset checks and names in steps
CLUTTER_REGS = {"JOB_CMAP": 0x138, "JOB_CMAP_TC": 0x13C}
for _look in range(am.MAX_LOOKS):
    for _offset, _name in ((0x0, "CIN_LO"), (0x4, "CIN_HI"), (0x8, "COUT_LO"),
                           (0xC, "COUT_HI")):
        CLUTTER_REGS["CMAP%d_%s" % (_look, _name)] = 0x200 + 0x10 * _look + _offset


def hex_beat(data):
    return bytes(reversed(data)).hex().upper()


def number(value):
    """Register offsets may be given by name, numbers as decimal or "0x" strings."""
    if isinstance(value, str):
        name = "REG_" + value.upper()
        if hasattr(am, name):
            return getattr(am, name)
        if value.upper() in CLUTTER_REGS:
            return CLUTTER_REGS[value.upper()]
        return int(value, 0)
    return value


# Job layout

CASE_KEYS = ("scene", "table", "pool_table", "layout", "interrupted", "rejected", "cmap",
             "like", "finds", "spatial_misses", "misses", "cube_of", "same_records",
             "done_or_timeout", "expect_blank", "expect_flags", "expect_records")


def build_job(index, spec):
    """The job as staged. Clutter map bases come from Case, which follows the
    maps from job to job; alone this gives only explicit cin and cout."""
    fields = {k: v for k, v in spec.items() if k not in CASE_KEYS}
    if isinstance(fields.get("cmode"), str) and fields["cmode"].upper() in CMODES:
        fields["cmode"] = CMODES[fields["cmode"].upper()]
    if isinstance(fields.get("tc"), str):
        fields["tc"] = int(fields["tc"], 0)
    job = am.Job.from_dict(fields)
    layout = spec.get("layout", {})
    base = layout.get("base", JOB_REGION * (index + 1))
    rstride = layout.get("rstride", am.CELL_BYTES)
    dstride = layout.get("dstride", job.range * rstride)
    if "cube_base" not in spec:
        offset = layout.get("cube_offset", 0)
        job.cube_base = [base + CUBE_REGION * l + offset for l in range(am.MAX_LOOKS)]
    if "dstride" not in spec:
        job.dstride = [dstride] * am.MAX_LOOKS
    if "rstride" not in spec:
        job.rstride = [rstride] * am.MAX_LOOKS
    if "map_base" not in spec:
        job.map_base = [base + MAP_OFFSET + MAP_REGION * l for l in range(am.MAX_LOOKS)]
    if "rec_base" not in spec:
        job.rec_base = base + REC_OFFSET + layout.get("rec_offset", 0)
    if "snap_base" not in spec:
        job.snap_base = base + SNAP_OFFSET + layout.get("snap_offset", 0)
    if "mask_base" not in spec and getattr(job, "imode", 0) & 3:
        job.mask_base = base + MASK_OFFSET + layout.get("mask_offset", 0)
    if "tag" not in spec:
        job.tag = 0x100 + index
    skew = layout.get("skew", {})
    for key in ("cube_base", "dstride", "rstride", "map_base"):
        offsets = skew.get(key, [])
        setattr(job, key, [value + (offsets[l] if l < len(offsets) else 0)
                           for l, value in enumerate(getattr(job, key))])
    job.rec_base += skew.get("rec_base", 0)
    job.snap_base += skew.get("snap_base", 0)
    if "mask_base" in skew:
        job.mask_base += skew["mask_base"]
    ratios = look_ratios(spec.get("scene", {}))
    if ratios is not None and "rho" not in spec:
        job.rho = [rho_field(ratios[l]) if l < len(ratios) else 0
                   for l in range(1, am.MAX_LOOKS)]
    if "shift" not in spec:
        mean = spec.get("scene", {}).get("noise_mean", 1024)
        used = max(bin(job.chmask).count("1"), 1)
        job.shift = int(min(31, max(0, math.ceil(math.log2(TARGET_AMPLITUDE * used / mean)))))
    return job


# Staggered chirp timing

def look_ratios(scene):
    """rho of every look named by a scene's "stagger" entry, look 0 first, or
    None. The ratio of look l is f[l]*T[l] / (f[0]*T[0]), from chirp periods
    and carriers, or given directly as "rho" (looks 1 up)."""
    stagger = scene.get("stagger")
    if stagger is None:
        return None
    if "rho" in stagger:
        return [1.0] + [float(value) for value in stagger["rho"]]
    periods = stagger["periods_us"]
    carriers = stagger.get("carriers_ghz", [1.0] * len(periods))
    if len(carriers) != len(periods):
        raise SystemExit("stagger gives %d periods and %d carriers"
                         % (len(periods), len(carriers)))
    first = periods[0] * carriers[0]
    return [period * carrier / first for period, carrier in zip(periods, carriers)]


def rho_field(ratio):
    """RHO field of a ratio, to the nearest 2^-16."""
    return int(math.floor(ratio * 65536 + 0.5))


def per_look(value, look, default=None):
    """A per-look target value given once or as a list by look."""
    if isinstance(value, list):
        return value[look] if look < len(value) else default
    return default if value is None else value


def stagger_cells(job, scene, target):
    """Cells of a target given by its unwrapped look-0 position u, look by
    look: (look, [(d, r, amplitude share), ...]). Look l sees the target at
    u*rho[l] mod D in the bin nearest to it, or with "split" shared between
    the two bins around it, at range r plus the look's "walk"."""
    ratios = look_ratios(scene)
    if ratios is None or len(ratios) < job.looks:
        raise SystemExit("a target with u needs stagger timing for every look")
    rows = job.doppler
    out = []
    for look in target.get("looks", range(job.looks)):
        if per_look(target.get("snr_db"), look, 20.0) is None:
            continue
        r = target["r"] + per_look(target.get("walk", 0), look, 0)
        if not 0 <= r < job.range:
            raise SystemExit("target u=%s walks to range %d in look %d"
                             % (target["u"], r, look))
        position = (target["u"] * ratios[look]) % rows
        if target.get("split"):
            low = math.floor(position)
            share = position - low
            cells = [(low % rows, r, 1.0 - share), ((low + 1) % rows, r, share)]
        else:
            cells = [(int(math.floor(position + 0.5)) % rows, r, 1.0)]
        out.append((look, cells))
    return out


def stagger_truth(job, scene, target):
    """Look-0 cell, fold and nearest look-l cells of a target with u."""
    rows = job.doppler
    nearest = int(math.floor(target["u"] + 0.5))
    d0 = nearest % rows
    fold = (nearest - d0) // rows
    cells = {look: max(cells, key=lambda cell: cell[2])[:2]
             for look, cells in stagger_cells(job, scene, target)}
    return (d0, target["r"]), fold, cells


# Cube synthesis

def synthesize(job, scene, rng):
    """Samples (L, D, R, 192, 2) int16 for the job's scene."""
    looks, rows, length = job.looks, job.doppler, job.range
    used = max(bin(job.chmask).count("1"), 1)
    mean = scene.get("noise_mean", 1024)
    amplitude = math.sqrt(mean * 2.0 ** job.shift / used)
    phase = rng.uniform(0, 2 * np.pi, size=(looks, 1, 1, am.CHANNELS))
    steer = np.exp(1j * phase)
    gain = (rng.standard_normal((looks, rows, length, 1))
            + 1j * rng.standard_normal((looks, rows, length, 1))) / math.sqrt(2)
    field = amplitude * gain * steer

    for look, columns, factor_db in raised_columns(scene, looks, length):
        field[look, :, columns] *= 10.0 ** (factor_db / 20.0)

    for region in scene.get("clutter", []):
        d_low, d_high = region.get("d", [0, rows - 1])
        r_low, r_high = region.get("r", [0, length - 1])
        scale = 10.0 ** (region.get("gain_db", 10.0) / 20.0)
        for look in region.get("looks", range(looks)):
            field[look, d_low:d_high + 1, r_low:r_high + 1] *= scale

    for target in scene.get("targets", []):
        snr = 10.0 ** (target.get("snr_db", 20.0) / 10.0)
        target_looks = target.get("looks", list(range(looks)))
        angle = np.exp(1j * rng.uniform(0, 2 * np.pi, size=am.CHANNELS))
        for look in target_looks:
            if target.get("model", "swerling1") == "steady":
                weight = np.exp(1j * rng.uniform(0, 2 * np.pi))
            else:
                weight = (rng.standard_normal() + 1j * rng.standard_normal()) / math.sqrt(2)
            d, r = target["d"], target["r"]
            field[look, d, r] += amplitude * math.sqrt(snr) * weight * angle

    for target in scene.get("moving", []):
        angle = np.exp(1j * rng.uniform(0, 2 * np.pi, size=am.CHANNELS))
        for look, cells in stagger_cells(job, scene, target):
            snr = 10.0 ** (per_look(target.get("snr_db"), look, 20.0) / 10.0)
            weight = np.exp(1j * rng.uniform(0, 2 * np.pi))
            for d, r, share in cells:
                field[look, d, r] += amplitude * math.sqrt(snr) * share * weight * angle

    samples = np.empty((looks, rows, length, am.CHANNELS, 2), dtype=np.float64)
    samples[..., 0] = np.rint(field.real)
    samples[..., 1] = np.rint(field.imag)
    samples = np.clip(samples, -32768, 32767).astype(np.int16)

    for cell in scene.get("saturate", []):
        d, r = cell[0], cell[1]
        for look in (cell[2:] or range(looks)):
            samples[look, d, r] = np.array([32767, -32768], dtype=np.int16)
    for cell in scene.get("zero", []):
        d, r = cell[0], cell[1]
        for look in (cell[2:] or range(looks)):
            samples[look, d, r] = 0
    for block in scene.get("zero_rows", []):
        look, d = block
        samples[look, d] = 0
    for row in scene.get("row_constant", []):
        d, value = row[0], row[1]
        for look in (row[2:] or range(looks)):
            samples[look, d, :, :, 0] = value
            samples[look, d, :, :, 1] = 0
    for cell in scene.get("constant", []):
        d, r, value = cell[0], cell[1], cell[2]
        for look in (cell[3:] or range(looks)):
            samples[look, d, r] = np.array([value, 0], dtype=np.int16)
    for cell in scene.get("fill", []):
        d, r, value_i, value_q = cell[:4]
        for look in (cell[4:] or range(looks)):
            samples[look, d, r] = np.array([value_i, value_q], dtype=np.int16)
    for cell in scene.get("power", []):
        for look in cell.get("looks", range(looks)):
            samples[look, cell["d"], cell["r"]] = exact_cell(job, cell, rng)
    return samples


def column_list(columns, length):
    """Columns as a list, or {"from": a, "to": b} inclusive."""
    if isinstance(columns, dict):
        columns = list(range(columns["from"], columns["to"] + 1))
    for r in columns:
        if not 0 <= r < length:
            raise SystemExit("column %d is outside the range of %d" % (r, length))
    return list(columns)


def raised_columns(scene, looks, length):
    """(look, columns, factor in dB) of every "raise" entry of a scene."""
    out = []
    for entry in scene.get("raise", []):
        look = entry["look"]
        if not 0 <= look < looks:
            raise SystemExit("raise names look %d of a job with %d looks" % (look, looks))
        out.append((look, column_list(entry["cols"], length), entry.get("factor_db", 10.0)))
    return out


def exact_cell(job, cell, rng):
    """Samples of one cell whose unmasked channel power sums to exactly S.

    S is "sum", or q*2^SHIFT, plus 2^(SHIFT-1) with "half", plus "delta".
    Masked-out channels hold -32768 in I and Q, so that a channel the mask
    should drop shows up in the map word.
    """
    total = cell.get("sum")
    if total is None:
        total = cell["q"] << job.shift
        if cell.get("half"):
            if job.shift == 0:
                raise SystemExit("a half-way sum needs a shift of at least 1")
            total += 1 << (job.shift - 1)
        total += cell.get("delta", 0)
    total = int(total, 0) if isinstance(total, str) else int(total)
    used = [c for c in range(am.CHANNELS) if (job.chmask >> c) & 1]
    slots = [(c, part) for part in (0, 1) for c in used]
    full = max(0, min((total >> 30) - 3, len(slots) - 4))
    roots = square_terms(total - (full << 30), min(len(slots) - full, 6))
    if total < 0 or roots is None:
        raise SystemExit("sum %d does not fit the %d unmasked channels" % (total, len(used)))
    roots = [32768] * full + roots
    values = np.full((am.CHANNELS, 2), -32768, dtype=np.int64)
    for c in used:
        values[c] = 0
    for (c, part), root in zip(slots, roots):
        sign = -1 if root == 32768 or rng.integers(2) else 1
        values[c, part] = sign * root
    assert int((values[used] ** 2).sum()) == total
    return values.astype(np.int16)


def square_terms(total, count):
    """At most count squares, each at most 32768^2, that sum to total."""
    if total == 0:
        return []
    if count == 0:
        return None
    top = min(math.isqrt(total), 32768)
    for root in range(top, max(top - 40, 0), -1):
        if total - root * root > (count - 1) << 30:
            break
        rest = square_terms(total - root * root, count - 1)
        if rest is not None:
            return [root] + rest
    return None


def store_cube(job, mem, samples):
    for look in range(job.looks):
        for d in range(job.doppler):
            for r in range(job.range):
                mem.write(am.cell_address(job, look, d, r),
                          samples[look, d, r].astype("<i2").tobytes())


# Threshold table

def multiplier_entries(job, spec, pooled, scene):
    key = "pool_table" if pooled else "table"
    table_spec = spec.get(key, {})
    pfa = table_spec.get("pfa", DEFAULT_PFA)
    width = am.POOL_ENTRIES if pooled else am.TROW_ENTRIES
    if "const" in table_spec:
        code = thresholds.to_entry(table_spec["const"])
        entries = {n: code for n in range(width)}
    elif "code" in table_spec:
        entries = {n: table_spec["code"] for n in range(width)}
    else:
        mean = scene.get("noise_mean", 1024)
        make = thresholds.pooled_entries if pooled else thresholds.row_entries
        entries = make(job, pfa, mean)
    for key_n, value in table_spec.get("entries", {}).items():
        entries[int(key_n)] = value
    return entries


def load_table(table, base, width, entries, owner):
    """Entries the job reads. The rest of its row is filled later."""
    for n, value in entries.items():
        assert 0 <= n < width
        if table[base + n] is not None and table[base + n] != value:
            raise SystemExit("table entry %d written twice with different values (%s)"
                             % (base + n, owner))
        table[base + n] = value


def fill_rows(table, spans):
    """Complete every loaded row, so the start-up copy never reads an
    unwritten entry."""
    for base, width in spans:
        for n in range(width):
            if table[base + n] is None:
                table[base + n] = am.TENTRY_MAX


# Script

class Script:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)

    def write(self, addr, value):
        self.add("W %04X %08X" % (addr, value & 0xFFFFFFFF))

    def write_error(self, addr, value):
        self.add("WE %04X %08X" % (addr, value & 0xFFFFFFFF))

    def read(self, addr, value, mask=0xFFFFFFFF):
        self.add("R %04X %08X %08X" % (addr, value & mask, mask))

    def poll(self, addr, value, mask, timeout):
        self.add("POLL %04X %08X %08X %d" % (addr, value, mask, timeout))


# Bursts as the specification cuts runs, for placing errors by burst index

PAGE_BYTES = 4096


def page_pieces(addr, beats):
    pieces = []
    while beats > 0:
        room = (PAGE_BYTES - addr % PAGE_BYTES) // am.BEAT_BYTES
        take = min(room, beats)
        pieces.append((addr, take))
        addr += take * am.BEAT_BYTES
        beats -= take
    return pieces


def read_bursts(addr, beats):
    bursts = []
    for start, length in page_pieces(addr, beats):
        if length <= am.CELL_BEATS:
            bursts.append((start, length))
            continue
        while length > 0:
            take = min(16, length)
            bursts.append((start, take))
            start += take * am.BEAT_BYTES
            length -= take
    return bursts


def write_bursts(addr, beats):
    bursts = []
    for start, length in page_pieces(addr, beats):
        while length > 0:
            take = min(16, length)
            bursts.append((start, take))
            start += take * am.BEAT_BYTES
            length -= take
    return bursts


def fill_rows_in_order(job):
    reach = job.doppler_reach
    return [(job.doppler - reach + i) % job.doppler for i in range(job.doppler)]


def blanking_of(job):
    """The column tests run: IMODE Absolute or Cross."""
    return getattr(job, "imode", 0) & 3 in (1, 2)


def readback_rows_in_order(job):
    """Rows read back, in issue order. With blanking pass 2 reads every
    fill index back, else only the last 2W."""
    reach = job.doppler_reach
    first = 0 if blanking_of(job) else job.doppler
    return [(job.doppler - reach + i) % job.doppler
            for i in range(first, job.doppler + 2 * reach)]


def cube_runs(job, look, d):
    if job.rstride[look] == am.CELL_BYTES:
        return [(am.cell_address(job, look, d, 0), am.CELL_BEATS * job.range)]
    return [(am.cell_address(job, look, d, r), am.CELL_BEATS) for r in range(job.range)]


def cmode_of(job):
    """The clutter mode, Off for a model without the clutter map."""
    return getattr(job, "cmode", 0)


def clutter_runs(job, bases, look=None):
    """Clutter runs (addr, beats) in issue order: row, chunk, then look."""
    runs = []
    for d in range(job.doppler):
        for chunk in range(-(-job.range // CMAP_CHUNK_WORDS)):
            words = min(CMAP_CHUNK_WORDS, job.range - CMAP_CHUNK_WORDS * chunk)
            for l in range(job.looks):
                if look is None or l == look:
                    addr = bases[l] + CMAP_PITCH * d + CMAP_CHUNK_WORDS * CMAP_WORD_BYTES * chunk
                    runs.append((addr & am.ADDR_MASK, -(-words // 4)))
    return runs


def clutter_beats(job):
    """Beat addresses of the clutter rows a job writes."""
    if cmode_of(job) not in CMODE_WRITES:
        return set()
    return {(addr + am.BEAT_BYTES * beat) & am.ADDR_MASK
            for addr, beats in clutter_runs(job, job.cout) for beat in range(beats)}


# Streams: (channel for ERRAT, [low, high] of the addresses, bursts in issue
# order within that range, ERR_INFO source). The clutter streams take every
# look unless one is named.
def stream_bursts(job, result, stream, look):
    if stream == "cmap_rd":
        if cmode_of(job) not in CMODE_READS:
            return "R2", [], 4
        bursts = [burst for addr, beats in clutter_runs(job, job.cin, look)
                  for burst in read_bursts(addr, beats)]
        return "R2", bursts, 4
    if stream == "cmap_wr":
        if cmode_of(job) not in CMODE_WRITES:
            return "B", [], 5
        bursts = [burst for addr, beats in clutter_runs(job, job.cout, look)
                  for burst in write_bursts(addr, beats)]
        return "B", bursts, 5
    if stream == "mask_write":
        if not blanking_of(job):
            return "B", [], 6
        looks = range(job.looks) if look is None else [look]
        bursts = [(job.mask_base + am.MASK_BYTES * l, am.MASK_BYTES // am.BEAT_BYTES)
                  for l in looks]
        return "B", bursts, 6
    look = 0 if look is None else look
    row_beats = (job.range + 7) // 8
    if stream == "cube":
        bursts = []
        for d in fill_rows_in_order(job):
            for addr, beats in cube_runs(job, look, d):
                bursts += read_bursts(addr, beats)
        return "R0", bursts, 0
    if stream == "readback":
        bursts = []
        for d in readback_rows_in_order(job):
            bursts += read_bursts(job.map_base[look] + am.MAP_PITCH * d, row_beats)
        return "R0", bursts, 0
    if stream == "map_write":
        bursts = []
        for d in fill_rows_in_order(job):
            bursts += write_bursts(job.map_base[look] + am.MAP_PITCH * d, row_beats)
        return "B", bursts, 2
    if stream == "snap_read":
        bursts = []
        for _, cells in gathered(job, result):
            for l, (d, r) in enumerate(cells):
                bursts += read_bursts(am.cell_address(job, l, d, r), am.CELL_BEATS)
        return "R1", bursts, 1
    if stream == "snap_write":
        bursts = []
        for index, _ in gathered(job, result):
            for l in range(job.looks):
                slot = job.snap_base + am.CELL_BYTES * (index * job.looks + l)
                bursts += write_bursts(slot, am.CELL_BEATS)
        return "B", bursts, 3
    if stream == "rec_write":
        bursts = [(job.rec_base + am.RECORD_BYTES * index, 1)
                  for index, _ in gathered(job, result)]
        return "B", bursts, 3
    raise SystemExit("unknown stream %r" % stream)


def stagger_of(job):
    return bool(getattr(job, "smode", 0) & 1)


def field_of(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def stagger_records(job, result):
    """Fields of the stagger records a job writes, read from the record
    images in record order."""
    out = []
    for addr in sorted(result.records, key=lambda a: (a - job.rec_base) & am.ADDR_MASK):
        image = result.records[addr]
        words = [int.from_bytes(image[4 * k:4 * k + 4], "little") for k in range(8)]
        d0, r = field_of(words[0], 16, 9), field_of(words[0], 0, 10)
        matched = field_of(words[0], 25, 3)
        cells = [(d0, r)]
        for look in range(1, job.looks):
            if matched >> (look - 1) & 1:
                low = 10 * (look - 1)
                cells.append((field_of(words[3], low, 8),
                              r + field_of(words[3], low + 8, 2, signed=True)))
            else:
                cells.append((d0, r))
        out.append({"index": ((addr - job.rec_base) & am.ADDR_MASK) // am.RECORD_BYTES,
                    "d": d0, "r": r, "nacc": field_of(words[0], 10, 4), "matched": matched,
                    "state": field_of(words[1], 26, 2),
                    "fold": field_of(words[1], 28, 4, signed=True), "cells": cells})
    return out


def gathered(job, result):
    """(record index, snapshot cell of every look) in gather order. In stagger
    mode a look with a matched cell is copied from that cell."""
    if stagger_of(job):
        return [(rec["index"], rec["cells"]) for rec in stagger_records(job, result)]
    return [(det["index"], [(det["d"], det["r"])] * job.looks) for det in result.detections]


def apply_writes(mem, result):
    """A job's writes as they land in memory, strobes included."""
    for addr, (data, mask) in result.writes.items():
        old = mem.read(addr, am.BEAT_BYTES)
        mem.write(addr, bytes(d if m else o for d, m, o in zip(data, mask, old)))
    for addr, image in result.records.items():
        mem.write(addr, image)


def job_cycles(job, cfg, detections):
    """Generous bound on the cycles a job takes, for POLL time-outs."""
    latency = cfg.get("rd_lat", 200)
    stall = max(cfg.get(k, 0) for k in ("r_stall", "w_stall", "ar_stall",
                                        "aw_stall", "b_stall"))
    beats = job.range * job.doppler * job.looks * am.CELL_BEATS
    base = beats * 2 + job.doppler * job.looks * (latency + 100)
    base += detections * job.looks * (2 * latency + 200) + 40000
    # Pass 2 reads every row back after the column tests
    if blanking_of(job):
        rows = job.doppler + 2 * job.doppler_reach
        base += rows * job.looks * (latency + 3 * job.range + 100)
        base += job.looks * job.range + 16 + 2 * latency
    # The resolve pass runs through the look-0 list after the scan
    if stagger_of(job):
        base += detections * (2 * job.folds + 32) + 32
    # The scan waits for clutter chunks, which a slow peer returns one by one
    if cmode_of(job) in CMODE_WRITES:
        chunks = job.doppler * job.looks * -(-job.range // CMAP_CHUNK_WORDS)
        base += chunks * (2 * latency + 400)
    return int(base * 100 / max(100 - stall, 10)) * 2


# Case file keys: name, description, category (normal, error, throughput or
# estimators, so a runner can list them apart), seed, cfg (memory-model settings),
# optional max_range and max_doppler (the build the case needs), jobs and steps.
#
# A job holds any Job field plus:
#   scene        noise_mean (map LSBs), targets [{d, r, snr_db, looks, model}],
#                clutter [{d: [first, last], r: [first, last], gain_db, looks}],
#                saturate [[d, r, looks...]], zero [[d, r, looks...]],
#                zero_rows [[look, d]], row_constant [[d, I, looks...]],
#                constant [[d, r, I, looks...]], fill [[d, r, I, Q, looks...]],
#                power [{d, r, sum or q/half/delta, looks}] (exact channel power),
#                raise [{look, cols: [r, ...] or {from, to}, factor_db}] (noise
#                mean of those columns of the look raised in every row),
#                stagger {periods_us, carriers_ghz} or {rho: [look 1 up]} (the
#                look ratios, which also give the job's RHO fields unless it
#                names rho), moving [{u, r, walk, snr_db, split, looks, expect}]
#                (steady targets at unwrapped look-0 position u in bins: look l
#                sees one at u*rho[l] mod D and range r + walk, walk and snr_db
#                a number or a list by look, snr_db null leaving a look out;
#                split shares it between the two bins around that position)
#   table        {"pfa": p} (default 1e-4), {"const": T} or {"code": entry},
#                plus "entries" overrides; pool_table the same for the pooled region
#   layout       base, rstride, dstride, cube_offset, rec_offset, snap_offset,
#                mask_offset, skew (byte offsets added per look to cube_base,
#                dstride, rstride, map_base, cin and cout, and to rec_base,
#                snap_base and mask_base)
#   interrupted  the job may stop anywhere (error, abort, reset): its outputs
#                are preloaded into memory, so a write may happen or not. Its
#                clutter beats are not preloaded but left free (compared only
#                where a later job that ends DONE writes them again)
#   rejected     pushed but never run, so the model skips it
#   like         index of an earlier job whose keys this one starts from (its
#                own keys replace them whole)
#   finds        [[d, r], ...] cells the model must report, else the case is
#                refused; misses the cells it must not report; spatial_misses
#                the cells the same job with the clutter map Off must not report
#                (checks on the case, not the design)
#   cube_of      index of an earlier job whose cube this one reads (its bases and
#                strides); the job gets no scene of its own, and its L, R and D
#                must fit inside that cube
#   same_records index of an earlier job whose map words, records and counts the
#                model must give this job as well, else the case is refused
#   done_or_timeout  the job may end DONE or TIMEOUT (its watchdog may expire in
#                the cycle its frame completes). Its writes and records are
#                allowed but not compared at the end. The done_or_timeout step
#                compares them all when the job ends DONE
#   expect_blank "raise" (the pairs the scene raises) or [[look, cols], ...]:
#                the model must blank exactly these (look, column) pairs, else
#                the case is refused
#   expect_records, expect_flags {ovf, tovf}: the record count and result
#                flags the model must give, else the case is refused. In stagger
#                mode a moving target with expect (RESOLVED, AMBIGUOUS or
#                UNRESOLVED) must get that state in its look-0 record, and a
#                RESOLVED one its true fold and the cells it was placed in
#
# Blanking keys of a job: imode (0 Off, 1 Absolute, 2 Cross, 3 a config error,
# or a name), ti, pc, nf (a list by look) and mask_base. Without mask_base a job
# with IMODE not Off gets a 64-aligned mask region of its own in its block.
#
# Clutter map keys of a job (the Job fields of the model, names or numbers):
#   cmode        0 Off, 1 Init, 2 Learn, 3 Detect, 4 Alone (5 to 7 are config
#                errors); names are taken in any case
#   cshift       s, 1 to 8 in Learn, Detect and Alone
#   tc           Tc, an int or a "0x" string (UQ8.16)
#   cin, cout    explicit bases per look; they override cmap
#   cmap         {"name": "A", "separate": false, "init": "none", "offset": 0}.
#                Jobs naming the same map share it. Its region holds two
#                buffers of four looks (CMAP_BUFFER, CMAP_LOOK apart) at
#                CMAP_AREA + CMAP_REGION * (order of first use) + offset. With
#                separate false every job updates the map in place (cin = cout);
#                with true it writes the other buffer, which the next job naming
#                the map reads. A job that ends early leaves the map where it
#                was: with separate bases the next job reads the same input
#                again, in place the map is unknown and only Init may follow.
#                init (first job's input, read from the first buffer): "none"
#                leaves memory unwritten (0xA5 bytes), "random" preloads words
#                around noise_mean * 2^32 of the first job naming the map,
#                {"mean": M, "spread": f} around M * 2^32 (f = 0.5 by default).
#                offset moves the map within its region, so rows cross 4 KB
#                when offset % 4096 + 8R > 4096. The first job naming a map
#                sets separate, init and offset.
# The model runs the jobs in order on one memory, each seeing the writes of
# those before it. A later write of a clutter byte replaces the expectation of
# an earlier one, so the final check holds the last value; every other beat has
# one owner.
#
# Steps ({"op": NAME, ...}; "job" is an index into jobs):
#   tables, push, push_full, result, pop, read, read_error, write, write_error,
#   poll, raw, delay, abort, resume, ctrl, reset, reset_hold, reset_access,
#   reset_values, watchdog, holdb, releaseb, waitirq, timer, rate, config_fault,
#   trap, check, check_job, err, err_at, err_check, err_info, ended, noerr,
#   errbursts, slow, wait_addr, pending_read, axi_snap, axi_new, axi_count,
#   quiet, no_reads, waits, race, irq_latency, table_write, cfg, push_race,
#   done_or_timeout, hold_at, phase, no_readback, elapsed, pass2_rate
# ended takes "blank": true or false to check BLANK and NBLANK of a job that
# ended early (the model's once its column tests have run, else 0).
# wait_addr with "burst" waits for that burst of the stream, and hold_at holds
# the write response of one burst (and so every later one) until releaseb.
# Streams of err_at, slow, wait_addr and pending_read (with "look" where it
# applies, and burst "first", "middle", "last" or an index in issue order):
#   cube, readback (ARID 0), snap_read (ARID 1), cmap_rd (ARID 2, source 4),
#   map_write (source 2), snap_write, rec_write (source 3), cmap_wr (source 5),
#   mask_write (source 6, every look unless one is named). With blanking the
#   readback stream holds every read-back of pass 2 and map_write those of pass 1.
# Without steps every job is pushed and its result checked in turn.
class ClutterMap:
    def __init__(self, name, order, spec):
        self.name = name
        self.separate = bool(spec.get("separate", False))
        self.init = spec.get("init", "none")
        self.offset = int(spec.get("offset", 0))
        self.base = CMAP_AREA + CMAP_REGION * order + self.offset
        self.current = 0
        self.unknown = set()
        self.users = []

    def bases(self, buffer):
        return [self.base + CMAP_BUFFER * buffer + CMAP_LOOK * l for l in range(am.MAX_LOOKS)]


def resolve_like(specs):
    resolved = []
    for index, spec in enumerate(specs):
        if "like" in spec:
            if not 0 <= spec["like"] < index:
                raise SystemExit("job %d: like must name an earlier job" % index)
            merged = {k: v for k, v in resolved[spec["like"]].items() if k != "like"}
            merged.update(spec)
            spec = merged
        resolved.append(spec)
    return resolved


class Case:
    def __init__(self, spec):
        self.spec = spec
        self.name = spec["name"]
        self.cfg = dict(spec.get("cfg", {}))
        self.rng = np.random.default_rng(spec.get("seed", 1))
        self.mem = am.Memory()
        self.table = [None] * am.TABLE_ENTRIES
        self.job_specs = resolve_like(spec["jobs"])
        self.jobs = [build_job(i, j) for i, j in enumerate(self.job_specs)]
        self.share_cubes()
        self.maps = {}
        self.place_clutter_maps()
        self.results = []
        self.expect = {}
        self.records = {}
        self.prefill = {}
        self.free = {}
        self.captured = {}
        self.clutter = {}
        self.preloaded = set()
        self.job_expect = []
        self.script = Script()

    def share_cubes(self):
        for index, (job, spec) in enumerate(zip(self.jobs, self.job_specs)):
            if "cube_of" not in spec:
                continue
            source = spec["cube_of"]
            if not 0 <= source < index or "cube_of" in self.job_specs[source]:
                raise SystemExit("%s: job %d: cube_of must name an earlier job with a "
                                 "cube of its own" % (self.name, index))
            owner = self.jobs[source]
            if (job.looks > owner.looks or job.range > owner.range
                    or job.doppler > owner.doppler):
                raise SystemExit("%s: job %d does not fit the cube of job %d"
                                 % (self.name, index, source))
            job.cube_base = list(owner.cube_base)
            job.dstride = list(owner.dstride)
            job.rstride = list(owner.rstride)

    def place_clutter_maps(self):
        """Bases of every job naming a map, following in-place and separate
        updates from job to job, then the cin and cout skews of its layout."""
        for index, (job, spec) in enumerate(zip(self.jobs, self.job_specs)):
            cmap = None
            if "cmap" in spec:
                name = spec["cmap"].get("name", "A")
                if name not in self.maps:
                    self.maps[name] = ClutterMap(name, len(self.maps), spec["cmap"])
                cmap = self.maps[name]
                cmap.users.append(index)
                written = 1 - cmap.current if cmap.separate else cmap.current
                if "cin" not in spec:
                    job.cin = cmap.bases(cmap.current)
                if "cout" not in spec:
                    job.cout = cmap.bases(written)
            skew = spec.get("layout", {}).get("skew", {})
            for key in ("cin", "cout"):
                if key not in skew:
                    continue
                offsets = skew[key]
                setattr(job, key, [value + (offsets[l] if l < len(offsets) else 0)
                                   for l, value in enumerate(getattr(job, key))])
            if cmap is None or spec.get("rejected") or self.config_errors(job):
                continue
            if cmode_of(job) in CMODE_READS and cmap.current in cmap.unknown:
                raise SystemExit("%s: job %d reads map %s, which a job that ended early "
                                 "left partly written" % (self.name, index, cmap.name))
            if cmode_of(job) in CMODE_WRITES:
                if spec.get("interrupted"):
                    cmap.unknown.add(written)
                else:
                    cmap.unknown.discard(written)
                    cmap.current = written

    def preload_clutter(self):
        rng = np.random.default_rng(self.spec.get("seed", 1) + 7919)
        for cmap in self.maps.values():
            if cmap.init == "none":
                continue
            users = [self.jobs[i] for i in cmap.users]
            first = self.job_specs[cmap.users[0]]
            if cmap.init == "random":
                mean, spread = first.get("scene", {}).get("noise_mean", 1024), 0.5
            elif isinstance(cmap.init, dict):
                mean, spread = cmap.init["mean"], cmap.init.get("spread", 0.5)
            else:
                raise SystemExit("%s: map %s init %r not understood"
                                 % (self.name, cmap.name, cmap.init))
            looks = max(job.looks for job in users)
            rows = max(job.doppler for job in users)
            beats = -(-max(job.range for job in users) // 4)
            for look, base in enumerate(cmap.bases(0)[:looks]):
                for d in range(rows):
                    level = mean * (1.0 + spread * rng.uniform(-1.0, 1.0, size=4 * beats))
                    high = np.clip(np.floor(level), 0, am.WORD_MAX).astype(np.uint64)
                    low = rng.integers(0, 1 << 32, size=4 * beats, dtype=np.uint64)
                    words = (high << np.uint64(32)) | low
                    self.mem.write(base + CMAP_PITCH * d, words.astype("<u8").tobytes())
                    self.preloaded.update(base + CMAP_PITCH * d + am.BEAT_BYTES * beat
                                          for beat in range(beats))

    def prepare(self):
        spans = []
        for index, (job, spec) in enumerate(zip(self.jobs, self.job_specs)):
            scene = spec.get("scene", {})
            if not self.config_errors(job) and not spec.get("rejected"):
                if "cube_of" not in spec:
                    store_cube(job, self.mem, synthesize(job, scene, self.rng))
                rows = multiplier_entries(job, spec, False, scene)
                load_table(self.table, job.trow * am.TROW_ENTRIES,
                           am.TROW_ENTRIES, rows, "job %d" % index)
                spans.append((job.trow * am.TROW_ENTRIES, am.TROW_ENTRIES))
                if job.pooled:
                    pool = multiplier_entries(job, spec, True, scene)
                    load_table(self.table, job.pregion * am.POOL_ENTRIES,
                               am.POOL_ENTRIES, pool, "job %d pooled" % index)
                    spans.append((job.pregion * am.POOL_ENTRIES, am.POOL_ENTRIES))
        fill_rows(self.table, spans)
        self.preload_clutter()

        # The model memory takes every job's writes; mem.hex keeps the inputs
        state = self.mem.copy()
        for index, (job, spec) in enumerate(zip(self.jobs, self.job_specs)):
            if spec.get("rejected"):
                # Pushed but never run (refused push or emptied by an abort)
                self.results.append(None)
                self.job_expect.append(({}, {}))
                continue
            result = self.run_model(job, state)
            self.results.append(result)
            self.check_finds(index, job, spec, state, result)
            early = bool(spec.get("interrupted"))
            clutter = clutter_beats(job) if result.status == am.RES_DONE else set()
            own = {}
            if spec.get("done_or_timeout"):
                self.either_outcome(index, spec, result, clutter)
                apply_writes(state, result)
                continue
            for addr, (data, mask) in result.writes.items():
                if addr in clutter:
                    self.clutter_write(addr, data, mask, early, index)
                    own[addr] = (data, mask)
                    continue
                self.claim(addr, index)
                self.expect[addr] = (data, mask)
                own[addr] = (data, mask)
                if early:
                    self.prefill[addr] = data
            for addr, image in result.records.items():
                self.claim(addr, index)
                self.records[addr] = image
                if early:
                    self.prefill[addr] = image
            self.job_expect.append((own, dict(result.records)))
            apply_writes(state, result)

    def either_outcome(self, index, spec, result, clutter):
        """Writes of a job that may end DONE or TIMEOUT: allowed in the final
        check, and compared whole in its own expect file."""
        if spec.get("interrupted") or clutter or result.status != am.RES_DONE:
            raise SystemExit("%s: job %d: done_or_timeout needs a job that passes its checks, "
                             "with no clutter writes and not interrupted" % (self.name, index))
        for addr, (data, mask) in result.writes.items():
            self.claim(addr, index)
            self.free[addr] = bytes(0xFF if m else 0 for m in mask)
        for addr in result.records:
            self.claim(addr, index)
            self.free[addr] = b"\xff" * am.BEAT_BYTES
        self.job_expect.append((dict(result.writes), dict(result.records)))

    def run_model(self, job, mem):
        return am.run_job(job, mem, self.table, self.spec.get("max_range", am.MAX_RANGE),
                          self.spec.get("max_doppler", am.MAX_DOPPLER))

    def check_finds(self, index, job, spec, state, result):
        found = {(det["d"], det["r"]) for det in result.detections}
        for d, r in spec.get("finds", []):
            if (d, r) not in found:
                raise SystemExit("%s: job %d does not report (%d, %d)" % (self.name, index, d, r))
        for d, r in spec.get("misses", []):
            if (d, r) in found:
                raise SystemExit("%s: job %d reports (%d, %d)" % (self.name, index, d, r))
        if "same_records" in spec:
            self.check_same(index, spec["same_records"], result)
        if "expect_blank" in spec:
            self.check_blank(index, job, spec, result)
        if "expect_records" in spec and result.record_count != spec["expect_records"]:
            raise SystemExit("%s: job %d writes %d records, not %d"
                             % (self.name, index, result.record_count, spec["expect_records"]))
        for flag, bit in (("ovf", am.RESULT_OVF), ("tovf", getattr(am, "RESULT_TOVF", 0))):
            wanted = spec.get("expect_flags", {}).get(flag)
            if wanted is not None and bool(result.status_word & bit) != wanted:
                raise SystemExit("%s: job %d has %s %s" % (self.name, index, flag.upper(),
                                                           "clear" if wanted else "set"))
        if stagger_of(job) and not result.cfg_err:
            self.check_moving(index, job, spec, result)
        if spec.get("spatial_misses"):
            spatial = copy.copy(job)
            spatial.cmode = 0
            alone = self.run_model(spatial, state.copy())
            found = {(det["d"], det["r"]) for det in alone.detections}
            for d, r in spec["spatial_misses"]:
                if (d, r) in found:
                    raise SystemExit("%s: job %d reports (%d, %d) with the clutter map Off"
                                     % (self.name, index, d, r))

    def check_blank(self, index, job, spec, result):
        """The model's flags are exactly the (look, column) pairs named."""
        wanted = spec["expect_blank"]
        if wanted == "raise":
            pairs = {(look, r) for look, columns, _ in
                     raised_columns(spec.get("scene", {}), job.looks, job.range)
                     for r in columns}
        else:
            pairs = {(look, r) for look, columns in wanted
                     for r in column_list(columns, job.range)}
        flags = getattr(result, "blank_flags", None)
        if result.cfg_err or flags is None:
            raise SystemExit("%s: job %d runs no column tests" % (self.name, index))
        flags = np.asarray(flags, dtype=bool)
        found = {(look, r) for look in range(job.looks) for r in range(job.range)
                 if flags[look, r]}
        if found != pairs:
            extra = sorted(found - pairs)
            missing = sorted(pairs - found)
            raise SystemExit("%s: job %d blanks %d pairs not expected %s and misses %d %s"
                             % (self.name, index, len(extra), extra[:8], len(missing),
                                missing[:8]))

    def check_moving(self, index, job, spec, result):
        """Each moving target with "expect" gets that state in the model's
        record of its look-0 cell. A RESOLVED one must carry its true fold and,
        unless it is split over two bins, the cells the scene put it in."""
        scene = spec.get("scene", {})
        records = {(rec["d"], rec["r"]): rec for rec in stagger_records(job, result)}
        names = {"UNRESOLVED": 0, "RESOLVED": 1, "AMBIGUOUS": 2}
        for target in scene.get("moving", []):
            if "expect" not in target:
                continue
            cell, fold, cells = stagger_truth(job, scene, target)
            rec = records.get(cell)
            where = "%s: job %d target u=%s r=%d" % (self.name, index, target["u"], target["r"])
            if rec is None:
                raise SystemExit("%s has no record at look-0 cell %s" % (where, cell))
            if rec["state"] != names[target["expect"]]:
                raise SystemExit("%s is in state %d, not %s (NACC %d, fold %d)"
                                 % (where, rec["state"], target["expect"], rec["nacc"],
                                    rec["fold"]))
            if target["expect"] != "RESOLVED":
                continue
            if rec["fold"] != fold:
                raise SystemExit("%s resolves to fold %d, not %d" % (where, rec["fold"], fold))
            if target.get("split"):
                continue
            for look in range(1, job.looks):
                if look in cells and rec["matched"] >> (look - 1) & 1:
                    if rec["cells"][look] != cells[look]:
                        raise SystemExit("%s matches %s in look %d, not %s"
                                         % (where, rec["cells"][look], look, cells[look]))

    def check_same(self, index, other, result):
        """Map words, records and counts of two jobs agree (record images hold
        no address, so they compare whole)."""
        if not 0 <= other < index or self.results[other] is None:
            raise SystemExit("%s: job %d: same_records must name an earlier job that runs"
                             % (self.name, index))
        first = self.results[other]
        if first.maps is None or result.maps is None:
            raise SystemExit("%s: job %d or job %d fails its config check"
                             % (self.name, other, index))
        pairs = [("status", first.status, result.status),
                 ("record count", first.record_count, result.record_count),
                 ("overflow", first.overflow, result.overflow),
                 ("saturation count", first.sat_count, result.sat_count),
                 ("map words", first.maps.tolist(), result.maps.tolist()),
                 ("records", [first.records[addr] for addr in sorted(first.records)],
                  [result.records[addr] for addr in sorted(result.records)])]
        for what, want, got in pairs:
            if want != got:
                raise SystemExit("%s: job %d differs from job %d in its %s"
                                 % (self.name, index, other, what))

    def clutter_write(self, addr, data, mask, early, index):
        """A clutter beat: later writes replace earlier ones byte by byte, and
        a job that ends early leaves its bytes free."""
        if addr in self.expect or addr in self.records:
            raise SystemExit("%s: job %d writes clutter beat %010X that another write owns"
                             % (self.name, index, addr))
        if addr in self.mem.beats and addr not in self.preloaded:
            raise SystemExit("%s: job %d writes clutter beat %010X inside a cube"
                             % (self.name, index, addr))
        value, known, free = self.clutter.get(addr, (bytes(32), bytes(32), bytes(32)))
        value, known, free = bytearray(value), bytearray(known), bytearray(free)
        for b in range(am.BEAT_BYTES):
            if mask[b]:
                free[b] = 0xFF
                known[b] = 0 if early else 0xFF
                value[b] = 0 if early else data[b]
        self.clutter[addr] = (bytes(value), bytes(known), bytes(free))

    def config_errors(self, job):
        return am.config_errors(job, self.spec.get("max_range", am.MAX_RANGE),
                                self.spec.get("max_doppler", am.MAX_DOPPLER))

    def claim(self, addr, index):
        if (addr in self.expect or addr in self.records or addr in self.clutter
                or addr in self.free):
            raise SystemExit("%s: job %d writes beat %010X that another write owns"
                             % (self.name, index, addr))
        if addr in self.mem.beats:
            raise SystemExit("%s: job %d writes beat %010X inside a cube or a preloaded map"
                             % (self.name, index, addr))

    # Steps

    def default_steps(self):
        steps = [{"op": "tables"}]
        for index in range(len(self.jobs)):
            steps += [{"op": "push", "job": index}, {"op": "result", "job": index}]
        return steps

    def run_steps(self):
        s = self.script
        s.add("# %s" % self.name)
        for key in sorted(self.cfg):
            s.add("CFG %s %d" % (key, self.cfg[key]))
        s.read(am.REG_ID, am.ID_VALUE)
        s.write(am.REG_IRQ_EN, am.IRQ_JOB_END | am.IRQ_ERROR | am.IRQ_TIMEOUT)
        for step in self.spec.get("steps", self.default_steps()):
            getattr(self, "step_" + step["op"])(step)
        s.add("CHECK")

    def step_tables(self, step):
        s = self.script
        address = None
        for entry in range(am.TABLE_ENTRIES):
            value = self.table[entry]
            if value is None:
                address = None
                continue
            if address != entry:
                s.write(am.REG_TABLE_ADDR, entry)
            s.write(am.REG_TABLE_DATA, value)
            address = entry + 1

    def stage(self, job):
        for addr, value in job.register_writes():
            self.script.write(addr, value)

    def step_push(self, step):
        job = self.jobs[step["job"]]
        self.script.add("MARK push job %d" % step["job"])
        self.stage(job)
        self.script.write(am.REG_CTRL, am.CTRL_PUSH)

    def step_push_full(self, step):
        self.script.add("MARK push to a full queue")
        self.stage(self.jobs[step["job"]])
        self.script.write_error(am.REG_CTRL, am.CTRL_PUSH)

    def step_result(self, step):
        s = self.script
        index = step["job"]
        job = self.jobs[index]
        result = self.results[index]
        status = STATUS_NAMES[step.get("status", "DONE" if not result.cfg_err else "CONFIG")]
        timeout = step.get("timeout", job_cycles(job, self.cfg, len(result.detections)))
        s.add("MARK result of job %d" % index)
        s.poll(am.REG_RESULT_STATUS, am.RESULT_VALID, am.RESULT_VALID, timeout)
        s.read(am.REG_RESULT_TAG, job.tag)
        if status == am.RES_DONE:
            s.read(am.REG_RESULT_STATUS, result.status_word)
            s.read(am.REG_RESULT_RECORDS, result.record_count)
            s.read(am.REG_RESULT_SAT, result.sat_count)
        else:
            s.read(am.REG_RESULT_STATUS, am.RESULT_VALID | status, 0x800000FF)
            if status != am.RES_CONFIG and result is not None:
                # Counts reached so far, at most those of a DONE run
                s.add("RLE %04X %08X %08X" % (am.REG_RESULT_RECORDS, 0xFFFFFFFF,
                                              result.record_count))
                s.add("RLE %04X %08X %08X" % (am.REG_RESULT_SAT, 0xFFFFFFFF,
                                              result.sat_count))
        if status == am.RES_CONFIG:
            s.read(am.REG_RESULT_RECORDS, 0)
            s.read(am.REG_CFG_ERR, result.cfg_err)
        if step.get("pop", True):
            s.write(am.REG_CTRL, am.CTRL_POP)

    def step_pop(self, step):
        self.script.write(am.REG_CTRL, am.CTRL_POP)

    def step_read(self, step):
        self.script.read(number(step["addr"]), number(step["value"]),
                         number(step.get("mask", 0xFFFFFFFF)))

    def step_read_error(self, step):
        self.script.add("RE %04X" % number(step["addr"]))

    def step_write(self, step):
        self.script.write(number(step["addr"]), number(step["value"]))

    def step_poll(self, step):
        self.script.poll(number(step["addr"]), number(step["value"]),
                         number(step.get("mask", 0xFFFFFFFF)), step.get("timeout", 200000))

    def step_raw(self, step):
        self.script.add(step["line"])

    def step_delay(self, step):
        self.script.add("DELAY %d" % step["cycles"])

    def step_abort(self, step):
        self.script.add("MARK abort")
        self.script.write(am.REG_CTRL, am.CTRL_ABORT)

    def step_resume(self, step):
        self.script.write(am.REG_CTRL, am.CTRL_RESUME)

    def step_reset(self, step):
        self.script.add("MARK reset")
        self.script.add("RESET %d" % step.get("cycles", 10))

    def step_watchdog(self, step):
        self.script.write(am.REG_WATCHDOG, step["cycles"])

    def step_holdb(self, step):
        self.script.add("HOLDB %d" % step["count"])

    def step_releaseb(self, step):
        self.script.add("RELEASEB")

    def step_waitirq(self, step):
        self.script.add("WAITIRQ %d %d" % (step.get("level", 1), step.get("timeout", 2000000)))

    def step_timer(self, step):
        self.script.add("TIMER")

    def step_rate(self, step):
        job = self.jobs[step["job"]]
        samples = job.range * job.doppler * job.looks * am.CHANNELS
        self.script.add("RATE %s %d %d" % (step.get("name", self.name), samples,
                                           step.get("min_milli", 0)))

    def step_config_fault(self, step):
        """A job that fails its config check: CONFIG result with its CFG_ERR bits,
        ERROR raised, no AXI error captured, the queue halted. The job given as
        "then" is pushed while halted, must wait, and runs after RESUME."""
        s = self.script
        index = step["job"]
        if not self.results[index].cfg_err:
            raise SystemExit("%s: job %d passes its config check" % (self.name, index))
        self.step_push({"job": index})
        self.step_result({"job": index, "pop": False})
        s.read(am.REG_RESULT_STATUS, am.RESULT_VALID | am.RES_CONFIG, 0x800001FF)
        s.read(am.REG_RESULT_SAT, 0)
        s.write(am.REG_CTRL, am.CTRL_POP)
        s.read(am.REG_ERR_INFO, 0)
        s.read(am.REG_OUTSTANDING, 0)
        s.read(am.REG_STATUS, am.STATUS_HALTED, STATUS_JOB_FIELDS)
        s.add("WAITIRQ 1 4")
        s.read(am.REG_IRQ_STATUS, am.IRQ_JOB_END | am.IRQ_ERROR, 7)
        s.write(am.REG_IRQ_STATUS, 7)
        s.add("WAITIRQ 0 4")
        then = step.get("then")
        if then is not None:
            self.step_push({"job": then})
            s.add("DELAY %d" % step.get("wait", 2000))
            s.read(am.REG_STATUS, am.STATUS_HALTED | 1 << 4, STATUS_JOB_FIELDS)
            s.read(am.REG_RESULT_STATUS, 0)
            s.read(am.REG_IRQ_STATUS, 0, 7)
        s.write(am.REG_CTRL, am.CTRL_RESUME)
        if then is not None:
            self.step_result({"job": then})
            s.read(am.REG_CFG_ERR, 0)
            s.read(am.REG_IRQ_STATUS, am.IRQ_JOB_END, 7)
            s.write(am.REG_IRQ_STATUS, 7)
        s.read(am.REG_STATUS, 0, STATUS_JOB_FIELDS)

    def step_trap(self, step):
        """Error responses (DECERR) on reads and writes outside the 4 GB blocks
        that the jobs which pass their checks use. A burst of a failing job then
        shows as a captured error."""
        used = set()
        for job, result in zip(self.jobs, self.results):
            if result is None or result.cfg_err:
                continue
            for look in range(job.looks):
                used.add(job.cube_base[look] >> 32)
                used.add(job.map_base[look] >> 32)
                if cmode_of(job) in CMODE_READS:
                    used.add(job.cin[look] >> 32)
                if cmode_of(job) in CMODE_WRITES:
                    used.add(job.cout[look] >> 32)
            used.update((job.rec_base >> 32, job.snap_base >> 32))
            if blanking_of(job):
                used.add(job.mask_base >> 32)
        low = 0
        for block in sorted(used) + [am.ADDR_MASK + 1 >> 32]:
            if block << 32 > low:
                for channel in ("R", "B"):
                    self.script.add("ERR %s %010X %010X 3 0"
                                    % (channel, low, (block << 32) - 1))
            low = (block + 1) << 32

    def step_check(self, step):
        self.script.add("CHECK")

    def step_err(self, step):
        """Error responses on every burst of one look row of a job's cube."""
        job = self.jobs[step["job"]]
        look = step.get("look", 0)
        fill = step.get("fill", 1)
        d = (job.doppler - job.doppler_reach + fill) % job.doppler
        cells = [am.cell_address(job, look, d, r) for r in range(job.range)]
        low, high = min(cells), max(cells) + am.CELL_BYTES - 1
        self.script.add("ERR %s %010X %010X %d %d" % (
            step.get("channel", "R"), low, high, step.get("resp", 2), step.get("count", 0)))

    def stream(self, step):
        job = self.jobs[step["job"]]
        channel, bursts, source = stream_bursts(job, self.results[step["job"]],
                                                step["stream"], step.get("look"))
        if not bursts:
            raise SystemExit("%s: stream %s of job %d has no bursts"
                             % (self.name, step["stream"], step["job"]))
        low = min(addr for addr, _ in bursts)
        high = max(addr + beats * am.BEAT_BYTES - 1 for addr, beats in bursts)
        return channel, bursts, source, low, high

    def burst_index(self, step, bursts):
        which = step.get("burst", 0)
        if which == "first":
            return 0
        if which == "middle":
            return len(bursts) // 2
        if which == "last":
            return len(bursts) - 1
        if which < 0:
            return len(bursts) + which
        return which

    def step_err_at(self, step):
        """Error responses on bursts of one stream, counted in issue order
        from the given burst on. The first failing burst is what ERR_ADDR
        should capture, unless a step says another error comes first."""
        channel, bursts, source, low, high = self.stream(step)
        if "fill" in step:
            # Burst counted within the cube runs of one fill index
            job = self.jobs[step["job"]]
            look = step.get("look", 0)
            rows = fill_rows_in_order(job)
            before = sum(len(read_bursts(addr, beats)) for d in rows[:step["fill"]]
                         for addr, beats in cube_runs(job, look, d))
            row = [burst for addr, beats in cube_runs(job, look, rows[step["fill"]])
                   for burst in read_bursts(addr, beats)]
            index = before + self.burst_index(step, row)
        else:
            index = self.burst_index(step, bursts)
        resp = step.get("resp", 2)
        count = step.get("count", 1)
        self.script.add("ERRAT %s %010X %010X %d %d %d" % (channel, low, high, resp, index, count))
        if step.get("captured", True):
            self.captured[step["job"]] = (bursts[index][0], resp, source)

    def step_err_check(self, step):
        """ERR_INFO and ERR_ADDR after the job: the first error, or none."""
        index = step["job"]
        if index in self.captured and step.get("captured", True):
            addr, resp, source = self.captured[index]
            self.script.read(am.REG_ERR_INFO, 1 | resp << 1 | source << 4)
            self.script.read(am.REG_ERR_ADDR_LO, addr & 0xFFFFFFFF)
            self.script.read(am.REG_ERR_ADDR_HI, addr >> 32)
        else:
            self.script.read(am.REG_ERR_INFO, 0)
            self.script.read(am.REG_ERR_ADDR_LO, 0)
            self.script.read(am.REG_ERR_ADDR_HI, 0)

    def step_ended(self, step):
        """A job that did not finish: its result, then the error capture,
        queue state, interrupt and AXI port checked, the result popped, the
        causes cleared and the halt resumed."""
        s = self.script
        index = step["job"]
        status = step["status"]
        halted = step.get("halted", status in ("CONFIG", "BUS", "TIMEOUT"))
        irq = step.get("irq", am.IRQ_JOB_END
                       | (am.IRQ_ERROR if status in ("CONFIG", "BUS") else 0)
                       | (am.IRQ_TIMEOUT if status == "TIMEOUT" else 0))
        self.step_result({"job": index, "status": status, "pop": False,
                          "timeout": step.get("timeout", 2000000)})
        if "blank" in step:
            self.blank_fields(index, step["blank"])
        s.add("QUIET %d" % step.get("quiet", 300))
        if status != "CONFIG" and step.get("check_err", True):
            self.step_err_check({"job": index})
        s.read(am.REG_STATUS, (halted << 1) | step.get("jobq", 0) << 4 | 1 << 8,
               number(step.get("status_mask", 0x77B)))
        s.read(am.REG_IRQ_STATUS, irq, 7)
        s.add("WAITIRQ 1 1")
        s.read(am.REG_OUTSTANDING, 0)
        s.write(am.REG_CTRL, am.CTRL_POP)
        s.read(am.REG_STATUS, 0, 0x700)
        s.read(am.REG_RESULT_STATUS, 0)
        s.write(am.REG_IRQ_STATUS, 7)
        s.add("WAITIRQ 0 4")
        s.add("NOAR 0")
        s.add("NOERR")
        if halted and step.get("resume", True):
            s.write(am.REG_CTRL, am.CTRL_RESUME)
            s.read(am.REG_STATUS, 0, 2)

    def blank_fields(self, index, tested):
        """BLANK and NBLANK of a job that ended early: those of the model once
        the column tests have run, else 0."""
        result = self.results[index]
        field = am.RESULT_BLANK | 0xFFF << am.RESULT_NBLANK_LSB
        if tested and not getattr(result, "blank_tested", 0):
            raise SystemExit("%s: job %d runs no column tests" % (self.name, index))
        value = result.status_word & field if tested else 0
        self.script.read(am.REG_RESULT_STATUS, value, field)

    def step_push_race(self, step):
        """PUSH of the staged job, repeated on a full job queue until the head
        job has started. Every PUSH up to the start cycle must answer PSLVERR."""
        self.script.add("MARK push race at the start of the head job")
        self.script.add("PUSHRACE %d" % step.get("tries", 20000))

    def step_done_or_timeout(self, step):
        """The result of a job whose watchdog may expire in the cycle its frame
        completes. The specification leaves that order free, so the testbench
        reads the status and checks one of two outcomes: DONE with its counts
        and every write and record compared, or TIMEOUT with its cause raised,
        counts at most those of DONE and the queue halted, then resumed."""
        s = self.script
        index = step["job"]
        job, result = self.jobs[index], self.results[index]
        if not self.job_specs[index].get("done_or_timeout"):
            raise SystemExit("%s: job %d is not marked done_or_timeout" % (self.name, index))
        s.add("MARK result of job %d, DONE or TIMEOUT" % index)
        s.poll(am.REG_RESULT_STATUS, am.RESULT_VALID, am.RESULT_VALID,
               step.get("timeout", job_cycles(job, self.cfg, len(result.detections))))
        s.read(am.REG_RESULT_TAG, job.tag)
        s.add("QUIET %d" % step.get("quiet", 300))

        done = Script()
        done.read(am.REG_RESULT_STATUS, result.status_word)
        done.read(am.REG_RESULT_RECORDS, result.record_count)
        done.read(am.REG_RESULT_SAT, result.sat_count)
        done.read(am.REG_STATUS, 1 << 8, STATUS_JOB_FIELDS)
        done.read(am.REG_IRQ_STATUS, am.IRQ_JOB_END, 7)
        done.add("CHECKFILE expect_job%d.txt" % index)

        timeout = Script()
        timeout.read(am.REG_RESULT_STATUS, am.RESULT_VALID | am.RES_TIMEOUT, 0x800000FF)
        timeout.add("RLE %04X %08X %08X" % (am.REG_RESULT_RECORDS, 0xFFFFFFFF,
                                            result.record_count))
        timeout.add("RLE %04X %08X %08X" % (am.REG_RESULT_SAT, 0xFFFFFFFF, result.sat_count))
        timeout.read(am.REG_STATUS, am.STATUS_HALTED | 1 << 8, STATUS_JOB_FIELDS)
        timeout.read(am.REG_IRQ_STATUS, am.IRQ_JOB_END | am.IRQ_TIMEOUT, 7)
        timeout.write(am.REG_CTRL, am.CTRL_RESUME)

        s.add("IF %04X %08X %08X %d %d" % (am.REG_RESULT_STATUS, am.RESULT_VALID | am.RES_DONE,
                                           0x800000FF, len(done.lines), len(timeout.lines)))
        s.lines += done.lines + timeout.lines
        self.step_err_check({"job": index})
        s.read(am.REG_OUTSTANDING, 0)
        s.write(am.REG_CTRL, am.CTRL_POP)
        s.read(am.REG_RESULT_STATUS, 0)
        s.read(am.REG_STATUS, 0, STATUS_JOB_FIELDS)
        s.write(am.REG_IRQ_STATUS, 7)
        s.add("WAITIRQ 0 4")

    def step_ctrl(self, step):
        """One CTRL write with several bits, after staging a job if given."""
        bits = {"PUSH": am.CTRL_PUSH, "ABORT": am.CTRL_ABORT, "RESUME": am.CTRL_RESUME,
                "POP": am.CTRL_POP}
        value = 0
        for name in step["bits"]:
            value |= bits[name]
        self.script.add("MARK CTRL %s" % "+".join(step["bits"]))
        if "job" in step:
            self.stage(self.jobs[step["job"]])
        if step.get("error"):
            self.script.write_error(am.REG_CTRL, value)
        else:
            self.script.write(am.REG_CTRL, value)

    def step_noerr(self, step):
        self.script.add("NOERR")

    def step_errbursts(self, step):
        self.script.add("ERRBURSTS %d" % step["count"])

    def step_slow(self, step):
        """Extra read latency on a stream, to hold the job in that phase. With
        "fill" only the cube row of that fill index is slowed."""
        channel, _, _, low, high = self.stream(step)
        if "fill" in step:
            if step["stream"] != "cube":
                raise SystemExit("%s: slow takes fill on the cube stream only" % self.name)
            job = self.jobs[step["job"]]
            d = fill_rows_in_order(job)[step["fill"]]
            runs = cube_runs(job, step.get("look", 0), d)
            low = min(addr for addr, _ in runs)
            high = max(addr + beats * am.BEAT_BYTES - 1 for addr, beats in runs)
        line = "SLOWR %010X %010X %d" % (low, high, step["extra"])
        if channel in ("R0", "R1", "R2"):
            line += " %s" % channel[1]
        self.script.add(line)

    def step_wait_addr(self, step):
        """The first burst of a stream accepted, or with "burst" that one,
        counted in issue order within the stream's address range."""
        channel, bursts, _, low, high = self.stream(step)
        kind = "AW" if channel == "B" else "A" + channel
        line = "WAITADDR %s %010X %010X %d" % (kind, low, high, step.get("timeout", 400000))
        if "burst" in step:
            line += " %d" % (self.burst_index(step, bursts) + 1)
        self.script.add(line)

    def step_hold_at(self, step):
        """Write responses of one burst of a stream held until releaseb.
        Responses return in order, so every later one waits as well."""
        channel, bursts, _, _, _ = self.stream(step)
        if channel != "B":
            raise SystemExit("%s: hold_at needs a write stream" % self.name)
        addr = bursts[self.burst_index(step, bursts)][0]
        self.script.add("HOLDBAT %010X %010X" % (addr, addr))

    def step_phase(self, step):
        """Wait until a blanking job reaches a phase, seen from its traffic.
        pass1: a cube read burst of look 0 ("burst", middle by default).
        tests: the AW of the last map write of pass 1. between: the AW of the
        last mask write as well. Both need hold_at on that map write before
        the push, so pass 2 cannot start, and axi_snap before the push, as
        they check that only cube reads have been issued. pass2: a read-back
        burst of look 0 ("burst", first by default)."""
        index = step["job"]
        job = self.jobs[index]
        if not blanking_of(job):
            raise SystemExit("%s: phase needs a job with blanking" % self.name)
        at = step["at"]
        timeout = step.get("timeout", 400000)
        if at == "pass1":
            self.step_wait_addr({"job": index, "stream": "cube", "look": 0,
                                 "burst": step.get("burst", "middle"), "timeout": timeout})
        elif at in ("tests", "between"):
            self.step_wait_addr({"job": index, "stream": "map_write", "look": job.looks - 1,
                                 "burst": "last", "timeout": timeout})
            if at == "between":
                self.step_wait_addr({"job": index, "stream": "mask_write", "burst": "last",
                                     "timeout": timeout})
            self.step_no_readback({"job": index})
        elif at == "pass2":
            self.step_wait_addr({"job": index, "stream": "readback", "look": 0,
                                 "burst": step.get("burst", "first"), "timeout": timeout})
        else:
            raise SystemExit("%s: unknown phase %r" % (self.name, at))
        self.script.add("MARK job %d in %s" % (index, at))

    def step_no_readback(self, step):
        """Since axi_snap, ARID 0 has carried exactly the cube reads of the job."""
        job = self.jobs[step["job"]]
        cube = sum(len(stream_bursts(job, None, "cube", look)[1]) for look in range(job.looks))
        self.script.add("AXICOUNT AR0 %d" % cube)

    def step_elapsed(self, step):
        """Cycles since the last timer step, at most "max"."""
        self.script.add("CYCLES %s %d" % (step.get("name", self.name), step["max"]))

    def step_pass2_rate(self, step):
        """Cycles from the first read-back of pass 2 to the result, which the
        timer step after phase pass2 starts. Each of the (D+2W)L row reads of
        pass 2 may take 2R row-buffer port cycles and R+Gr+Tr of scan, plus
        "margin" cycles (64 by default), and "fixed" cycles (2,000 by default)
        cover the read latency at the start and the records at the end."""
        job = self.jobs[step["job"]]
        rows = (job.doppler + 2 * job.doppler_reach) * job.looks
        per_row = 3 * job.range + job.gr + job.tr + step.get("margin", 64)
        self.script.add("CYCLES %s_pass2 %d %d" % (step.get("name", self.name),
                                                    rows * per_row + step.get("fixed", 2000),
                                                    rows))

    def step_pending_read(self, step):
        channel, _, _, low, high = self.stream(step)
        line = "PENDR %010X %010X %d" % (low, high, step.get("want", 1))
        if channel in ("R0", "R1", "R2"):
            line += " %s" % channel[1]
        self.script.add(line)

    def step_axi_snap(self, step):
        self.script.add("AXISNAP")

    def step_axi_new(self, step):
        self.script.add("AXINEW %d %d" % (step.get("reads", 0), step.get("writes", 0)))

    def step_quiet(self, step):
        """Nothing open on AXI and no new request for a while."""
        self.script.add("QUIET %d" % step.get("cycles", 500))

    def step_no_reads(self, step):
        self.script.add("NOAR %d" % step.get("on", 1))

    def step_waits(self, step):
        self.script.add("WAITS %d %d" % (step["min"], step["max"]))

    def step_write_error(self, step):
        self.script.write_error(number(step["addr"]), number(step["value"]))

    def step_race(self, step):
        line = "RACE %s %d" % (step["kind"], step.get("tries", 20000))
        if step["kind"] == "READ":
            line += " %04X %08X %08X" % (number(step["addr"]), number(step["value"]),
                                         number(step.get("mask", 0xFFFFFFFF)))
        self.script.add(line)

    def step_irq_latency(self, step):
        """A write to IRQ_EN or IRQ_STATUS, with irq following one cycle later."""
        self.script.add("IRQLAT %04X %08X" % (number(step["addr"]), number(step["value"])))

    def step_table_write(self, step):
        self.script.write(am.REG_TABLE_ADDR, number(step["entry"]))
        self.script.write(am.REG_TABLE_DATA, number(step["value"]))

    def step_reset_hold(self, step):
        self.script.add("MARK reset with an access in progress")
        self.script.add("RESETHOLD %d %04X %d" % (step.get("cycles", 10), number(step["addr"]),
                                                  step.get("hold", 0)))

    def step_reset_access(self, step):
        self.script.add("MARK reset and access at once")
        if step.get("write"):
            self.script.add("RESETAPB %d W %04X %08X" % (step.get("cycles", 10),
                                                         number(step["addr"]),
                                                         number(step["value"])))
        else:
            self.script.add("RESETAPB %d R %04X %08X %08X" % (
                step.get("cycles", 10), number(step["addr"]), number(step["value"]),
                number(step.get("mask", 0xFFFFFFFF))))

    def step_reset_values(self, step):
        """Every register at its reset value (the table is not reset)."""
        s = self.script
        s.read(am.REG_ID, am.ID_VALUE)
        for reg in (am.REG_STATUS, am.REG_IRQ_EN, am.REG_IRQ_STATUS, am.REG_WATCHDOG,
                    am.REG_ERR_INFO, am.REG_ERR_ADDR_LO, am.REG_ERR_ADDR_HI,
                    am.REG_OUTSTANDING, am.REG_RESULT_TAG, am.REG_RESULT_STATUS,
                    am.REG_RESULT_RECORDS, am.REG_RESULT_SAT, am.REG_TABLE_ADDR,
                    am.REG_CFG_ERR):
            s.read(reg, 0)
        staging = [addr for addr, _ in am.Job().register_writes()]
        staging += [addr for addr in CLUTTER_REGS.values() if addr not in staging]
        for addr in staging:
            s.read(addr, 0)

    def step_err_info(self, step):
        """Check the captured error of the ERR step's row."""
        job = self.jobs[step["job"]]
        look = step.get("look", 0)
        fill = step.get("fill", 1)
        d = (job.doppler - job.doppler_reach + fill) % job.doppler
        addr = am.cell_address(job, look, d, 0)
        resp = step.get("resp", 2)
        source = step.get("source", 0)
        self.script.read(am.REG_ERR_INFO, 1 | resp << 1 | source << 4, 0x77)
        self.script.read(am.REG_ERR_ADDR_LO, addr & 0xFFFFFFFF)
        self.script.read(am.REG_ERR_ADDR_HI, addr >> 32, 0xFF)

    def step_check_job(self, step):
        """Compare what one job wrote, its clutter beats as that job left
        them, while no later job has run."""
        index = step["job"]
        if self.job_specs[index].get("interrupted"):
            raise SystemExit("%s: check_job needs a job that ends DONE" % self.name)
        self.script.add("CHECKFILE expect_job%d.txt" % index)

    def step_axi_count(self, step):
        """Exact burst counts since axi_snap, from the streams of the jobs
        named (each must end DONE): ARID 0, 1 and 2, and all writes."""
        counts = {"AR0": 0, "AR1": 0, "AR2": 0, "AW": 0}
        for index in step["jobs"]:
            job, result = self.jobs[index], self.results[index]
            if result is None or result.cfg_err:
                continue
            for stream in ("cube", "readback", "snap_read", "cmap_rd", "map_write",
                           "snap_write", "rec_write", "cmap_wr", "mask_write"):
                looks = range(job.looks) if stream in ("cube", "readback", "map_write") else [None]
                for look in looks:
                    channel, bursts, _ = stream_bursts(job, result, stream, look)
                    counts["AW" if channel == "B" else "A" + channel] += len(bursts)
        for kind in step.get("kinds", sorted(counts)):
            self.script.add("AXICOUNT %s %d" % (kind, counts[kind]))

    def step_cfg(self, step):
        """A memory-model setting changed in mid-script."""
        self.script.add("CFG %s %d" % (step["key"], step["value"]))

    # Output

    def write_files(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        image = dict(self.mem.beats)
        image.update(self.prefill)
        with open(os.path.join(outdir, "mem.hex"), "w") as out:
            for addr in sorted(image):
                out.write("%010X %s\n" % (addr, hex_beat(image[addr])))
        with open(os.path.join(outdir, "apb.txt"), "w") as out:
            out.write("\n".join(self.script.lines) + "\n")
        beats = dict(self.expect)
        free = {}
        for addr, (value, known, allowed) in self.clutter.items():
            if any(known):
                beats[addr] = (value, known)
            if allowed != known:
                free[addr] = allowed
        free.update(self.free)
        write_expect(os.path.join(outdir, "expect.txt"), beats, self.records, free)
        for step in self.spec.get("steps", []):
            if step["op"] in ("check_job", "done_or_timeout"):
                writes, records = self.job_expect[step["job"]]
                write_expect(os.path.join(outdir, "expect_job%d.txt" % step["job"]),
                             writes, records, {})

    def summary(self):
        lines = []
        for index, (job, result) in enumerate(zip(self.jobs, self.results)):
            if result is None:
                lines.append("%s job %d: never runs" % (self.name, index))
                continue
            lines.append("%s job %d: status %d cfg_err %05X records %d overflow %d sat %d"
                         " cmode %d imode %d blanked %d"
                         % (self.name, index, result.status, result.cfg_err,
                            result.record_count, result.overflow, result.sat_count,
                            cmode_of(job), getattr(job, "imode", 0),
                            getattr(result, "nblank", 0)))
        return "\n".join(lines)


def write_expect(path, beats, records, free):
    """M lines compare masked bytes, REC lines records, and A lines name bytes
    that may be written but are not compared."""
    with open(path, "w") as out:
        for addr in sorted(beats):
            data, mask = beats[addr]
            out.write("M %010X %s %s\n" % (addr, hex_beat(data), hex_beat(mask)))
        for addr in sorted(free):
            out.write("A %010X %s\n" % (addr, hex_beat(free[addr])))
        for addr in sorted(records):
            out.write("REC %010X %s\n" % (addr, hex_beat(records[addr])))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="case file (CASE.json)")
    parser.add_argument("outdir", help="folder for the three files")
    parser.add_argument("--quiet", action="store_true", help="print no summary")
    args = parser.parse_args()
    with open(args.case) as handle:
        spec = json.load(handle)
    case = Case(spec)
    case.prepare()
    case.run_steps()
    case.write_files(args.outdir)
    if not args.quiet:
        print(case.summary())


if __name__ == "__main__":
    main()
