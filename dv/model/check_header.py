#!/usr/bin/env python3
"""Check the software register header against the interface specification."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import anm_model as am  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
WORD_BITS = 32
CFLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic"]


WORDS_AS_NUMBERS = {"four": 4, "six": 6, "eight": 8, "sixteen": 16}


class SpecError(Exception):
    pass


class Spec(dict):
    """Items of the specification, each with the section it came from."""

    def __init__(self):
        super().__init__()
        self.title = ""
        self.section = {}

    def __setitem__(self, key, value):
        super().__setitem__(key, value)
        self.section.setdefault(key, self.title)


# Reading the specification

def number(text):
    return int(text.replace(",", ""), 0)


def bit_span(text):
    """'[6:4]' or '8' as (lsb, width)."""
    text = text.strip()
    match = re.fullmatch(r"\[(\d+):(\d+)\]", text)
    if match:
        msb, lsb = int(match.group(1)), int(match.group(2))
        return lsb, msb - lsb + 1
    if re.fullmatch(r"\d+", text):
        return int(text), 1
    raise SpecError("cannot read bits %r" % text)


def split_sections(lines):
    """Section title to its lines. A title is underlined with a single run."""
    sections = {}
    title = ""
    for index, line in enumerate(lines):
        below = lines[index + 1] if index + 1 < len(lines) else ""
        if (line.strip() and re.fullmatch(r"([=\-~^])\1+", below)
                and len(below) >= len(line.strip())
                and not re.fullmatch(r"[=\-~^]+", line.strip())):
            title = line.strip()
            sections.setdefault(title, [])
            continue
        sections.setdefault(title, []).append(line)
    return sections


def simple_tables(lines):
    """Every simple table in lines, each a list of rows (header to text)."""
    border = re.compile(r"^=+( +=+)+\s*$")
    tables = []
    index = 0
    while index < len(lines):
        if not border.match(lines[index]):
            index += 1
            continue
        starts = [m.start() for m in re.finditer(r"=+", lines[index])]

        def cells(line):
            out = []
            for column, start in enumerate(starts):
                end = starts[column + 1] if column + 1 < len(starts) else None
                out.append(line[start:end].strip() if end else line[start:].strip())
            return out

        header = cells(lines[index + 1])
        if not border.match(lines[index + 2]):
            raise SpecError("table header of more than one line near %r" % lines[index + 1])
        rows = []
        index += 3
        while index < len(lines) and not border.match(lines[index]):
            if lines[index].strip():
                values = cells(lines[index])
                if values[0] or not rows:
                    rows.append(values)
                else:
                    rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], values)]
            index += 1
        tables.append([dict(zip(header, row)) for row in rows])
        index += 1
    return tables


def table_with(sections, title, column):
    found = [t for t in simple_tables(sections.get(title, [])) if t and column in t[0]]
    if not found:
        raise SpecError("no table with column %r under %r" % (column, title))
    return found


def search(sections, title, pattern):
    text = " ".join(" ".join(sections.get(title, [])).split())
    match = re.search(pattern, text)
    if not match:
        raise SpecError("%r not found under %r" % (pattern, title))
    return match


def upper_bound(text):
    match = re.search(r"(\d[\d,]*) to (\d[\d,]*)", text)
    if not match:
        raise SpecError("no range in %r" % text)
    return number(match.group(1)), number(match.group(2))


def code_list(text):
    """'0 CA, 1 GO, ...' as name to value."""
    return {name.upper(): int(value)
            for value, name in re.findall(r"\b(\d+) ([A-Za-z][\w ]*?)(?=,|\)|$)", text)}


def read_spec(path):
    """Registers, fields, record layout, codes and sizes from the tables."""
    lines = Path(path).read_text().splitlines()
    sections = split_sections(lines)
    spec = Spec()

    # Register map and the look and clutter blocks
    spec.title = "Register map"
    maps = table_with(sections, "Register map", "Offset")
    main = next(t for t in maps if any(r["Name"] == "ID" for r in t))
    look = next(t for t in maps if any(r["Name"] == "CUBE_LO" for r in t))
    clutter = next(t for t in maps if any(r["Name"] == "CIN_LO" for r in t))
    blocks = {"LOOK": [], "CMAP": []}
    for row in main:
        name, offset = row["Name"], number(row["Offset"])
        ranged = re.fullmatch(r"(\w+?)(\d+)\.\.(\w+?)(\d+)", name)
        block = re.fullmatch(r"(LOOK|CMAP)(\d+) block", name)
        if ranged:
            first, last = int(ranged.group(2)), int(ranged.group(4))
            for word in range(first, last + 1):
                spec[("reg", "%s%d" % (ranged.group(1), word))] = offset + 4 * (word - first)
            spec[("const", ranged.group(1) + "_COUNT")] = last - first + 1
            end = re.search(r"to (0x[0-9A-Fa-f]+)", row["Description"])
            if end and number(end.group(1)) != offset + 4 * (last - first):
                raise SpecError("%s does not end at %s" % (name, end.group(1)))
        elif block:
            blocks[block.group(1)].append((int(block.group(2)), offset))
        else:
            spec[("reg", name)] = offset
        if name == "ID":
            spec[("const", "ID_VALUE")] = number(row["Reset"])
    for kind, table in (("LOOK", look), ("CMAP", clutter)):
        inner = {row["Name"]: number(row["Offset"].lstrip("+")) for row in table}
        for name, offset in inner.items():
            spec[("blockreg", kind, name)] = offset
        bases = sorted(blocks[kind])
        strides = {b[1] - a[1] for a, b in zip(bases, bases[1:])}
        if len(strides) != 1:
            raise SpecError("%s blocks are not evenly spaced" % kind)
        spec[("const", kind + "_STRIDE")] = strides.pop()
        spec[("const", kind + "0")] = bases[0][1]
        for index, base in bases:
            for name, offset in inner.items():
                spec[("reg", "%s%d.%s" % (kind, index, name))] = base + offset

    # Register fields
    def add_fields(title, register, column="Bits", name_column="Field"):
        spec.title = title
        for table in table_with(sections, title, column):
            for row in table:
                if name_column not in row:
                    continue
                reg = row.get("Register", register)
                spec[("field", reg, row[name_column])] = bit_span(row[column])
                yield row

    list(add_fields("CTRL", "CTRL", "Bit"))
    list(add_fields("STATUS", "STATUS"))
    list(add_fields("Interrupts", "IRQ", "Bit"))
    for row in add_fields("ERR_INFO and ERR_ADDR", "ERR_INFO"):
        if row["Field"] == "SOURCE":
            pattern = r"(\d+) ([a-z][a-z \-]*?)(?=, \d|$)"
            for value, name in re.findall(pattern, row["Description"]):
                spec[("code", "SOURCE", name.strip())] = int(value)
        if row["Field"] == "RESP":
            codes = code_list(row["Description"])
            for name, value in codes.items():
                spec[("code", "RESP", name)] = value
            # OKAY is the one RESP value the table leaves out, since every
            # other response is captured as an error
            lsb, width = bit_span(row["Bits"])
            rest = set(range(1 << width)) - set(codes.values())
            if len(rest) != 1:
                raise SpecError("RESP codes do not leave one OKAY value")
            spec[("code", "RESP", "OKAY")] = rest.pop()
    list(add_fields("OUTSTANDING", "OUTSTANDING"))
    list(add_fields("Result queue", None))
    spec.title = "Result queue"
    for table in table_with(sections, "Result queue", "Code"):
        for row in table:
            spec[("code", "RESULT", row["Status"])] = int(row["Code"])
    for row in add_fields("Staging registers", None):
        field = row["Field"]
        text = row["Meaning and legal range"]
        if field == "EST":
            for name, value in code_list(text).items():
                spec[("code", "EST", name)] = value
        if field == "CMODE":
            for name, value in code_list(text.replace("Clutter map mode:", "")).items():
                spec[("code", "CMODE", name)] = value
        if field == "IMODE":
            for name, value in code_list(text.replace("Interference detection:", "")).items():
                spec[("code", "IMODE", name)] = value
        if field in ("LOOKS", "TR", "GR", "TD", "GD", "CAP"):
            spec[("const", "MAX_" + field)] = upper_bound(text)[1]
        if field == "CSHIFT":
            low, high = upper_bound(text)
            spec[("const", "CM_SHIFT_MIN")] = low
            spec[("const", "CM_SHIFT_MAX")] = high
        fixed = re.search(r"UQ(\d+)\.(\d+)", text)
        if fixed and field == "A":
            spec[("const", "WEIGHT_FRAC_BITS")] = int(fixed.group(2))
        if fixed and field == "TC":
            spec[("const", "CM_TC_FRAC_BITS")] = int(fixed.group(2))
        if fixed and field == "TI":
            spec[("const", "IF_TI_FRAC_BITS")] = int(fixed.group(2))
        if fixed and field == "RHO":
            spec[("const", "RHO_FRAC_BITS")] = int(fixed.group(2))
        if fixed and field == "TAU":
            spec[("const", "TAU_FRAC_BITS")] = int(fixed.group(2))
        if field == "FOLDS":
            spec[("const", "MAX_FOLDS")] = upper_bound(text)[1]
    spec.title = "Config checks"
    for table in table_with(sections, "Config checks", "Bit"):
        for row in table:
            spec[("field", "CFG_ERR", row["Name"])] = bit_span(row["Bit"])
    spec.title = "STATUS"
    for row in table_with(sections, "STATUS", "Bits")[0]:
        if row["Field"] == "JOBQ":
            spec[("const", "QUEUE_DEPTH")] = upper_bound(row["Description"])[1]
    spec.title = "Interrupts"
    interrupts = [v for k, v in spec.items() if k[:2] == ("field", "IRQ")]
    spec[("field", "IRQ", "ALL")] = contiguous(interrupts)

    # Fields given in the text
    spec.title = "Threshold table"
    match = search(sections, "Threshold table", r"``TABLE_ADDR`` bits (\[\d+:\d+\])")
    spec[("field", "TABLE_ADDR", "INDEX")] = bit_span(match.group(1))
    match = search(sections, "Threshold table", r"``TABLE_DATA`` bits (\[\d+:\d+\])")
    spec[("field", "TABLE_DATA", "ENTRY")] = bit_span(match.group(1))
    spec.title = "CFG_ERR"
    match = search(sections, "CFG_ERR", r"Bits (\[\d+:\d+\])")
    spec[("field", "CFG_ERR", "ALL")] = bit_span(match.group(1))
    spec.title = "WATCHDOG"
    match = search(sections, "WATCHDOG", r"Bits (\[\d+:\d+\]) hold")
    spec[("field", "WATCHDOG", "BUDGET")] = bit_span(match.group(1))
    spec.title = "Register map"
    match = search(sections, "Register map", r"``\*_HI`` registers .*? use bits (\[\d+:\d+\])")
    spec[("field", "ADDR_HI", "ADDR")] = bit_span(match.group(1))
    spec.title = "Staging registers"
    match = search(sections, "Staging registers", r"channel (\d+)w\+b")
    spec[("const", "CHMASK_BITS")] = int(match.group(1))

    # Record layout
    spec.title = "Record"
    for row in table_with(sections, "Record", "Word")[0]:
        words = [int(w) for w in row["Word"].split("..")]
        lsb, width = bit_span(row["Bits"])
        spec[("record", row["Field"])] = (words[0], lsb, width)
        if len(words) == 2:
            for look, word in enumerate(range(words[0], words[1] + 1)):
                spec[("recword", "%s%d" % (row["Field"], look))] = word
        if row["Field"] == "SNR":
            spec[("const", "SNR_FRAC")] = int(search(
                sections, "Record", r"signed Q(\d+)\.(\d+)").group(2))
        if row["Field"] == "ROFF":
            spec[("const", "REC_OFFSET_FRAC")] = int(re.search(
                r"LSB 2\^-(\d+)", row["Content"]).group(1))
    words = [v[0] for k, v in spec.items() if k[0] == "record"]
    words += [v for k, v in spec.items() if k[0] == "recword"]
    spec[("const", "REC_WORDS")] = max(words) + 1

    # Stagger record fields, apart from NPART and the CUT words that keep
    # their places
    spec.title = "Records in stagger mode"
    for row in table_with(sections, "Records in stagger mode", "Word")[0]:
        if row["Field"] == "NPART" or row["Field"].startswith("CUT"):
            continue
        lsb, width = bit_span(row["Bits"])
        spec[("srecord", row["Field"])] = (int(row["Word"]), lsb, width)
        if row["Field"] == "STATE":
            listed = {name: int(value) for value, name in
                      re.findall(r"(\d+) ([A-Z]+)", row["Content in stagger mode"])}
    spec.title = "Resolve pass"
    for table in table_with(sections, "Resolve pass", "State"):
        for row in table:
            spec[("code", "STATE", row["State"])] = int(row["#"])
    states = {k[2]: v for k, v in spec.items() if k[:2] == ("code", "STATE")}
    if states != listed:
        raise SpecError("the STATE codes of the record and of the resolve pass differ")
    spec.title = "Match tables"
    match = search(sections, "Match tables", r"holds up to (\w+) detections a range")
    spec[("const", "TABLE_SLOTS")] = WORDS_AS_NUMBERS[match.group(1)]

    # Sizes
    spec.title = "Parameters"
    for row in table_with(sections, "Parameters", "Parameter")[0]:
        spec[("const", row["Parameter"])] = number(row["Default"])
    spec.title = "Memory formats"
    texts = [
        ("CHANNELS", "Cube", r"holds (\d+) channels"),
        ("CELL_BYTES", "Cube", r"(\d+) bytes or \d+ beats"),
        ("MAP_PITCH", "Power map", r"map_base\[l\] \+ (\d+)\*d"),
        ("RECORD_BYTES", "Record", r"record_base \+ (\d+)\*j"),
        ("SNAP_BYTES", "Snapshot", r"snapshot_base \+ (\d+)\*\(j\*L \+ l\)"),
        ("CM_PITCH", "Clutter map layout", r"cin\[l\] \+ (\d+)\*d"),
        ("CM_WORD_BYTES", "Clutter map layout", r"word r of the row is at byte (\d+)r"),
        ("CM_FRAC_BITS", "Clutter map layout", r"UQ\d+\.(\d+) format"),
        ("ADDR_ALIGN", "Config checks", r"not a multiple of (\d+)"),
    ]
    for name, title, pattern in texts:
        spec.title = title
        spec[("const", name)] = number(search(sections, title, pattern).group(1))
    spec.title = "Config checks"
    spec[("const", "MASK_ALIGN")] = number(search(
        sections, "Config checks", r"mask base is not a multiple of (\d+)").group(1))
    spec.title = "Blanking mask"
    match = search(sections, "Blanking mask",
                   r"written as (\d+) bytes at\s+``mask_base \+ (\d+)\*l``")
    spec[("const", "MASK_LOOK_BYTES")] = number(match.group(1))
    spec[("const", "MASK_LOOK_PITCH")] = number(match.group(2))
    match = search(sections, "Blanking mask", r"bit \(r mod (\d+)\) of byte r/(\d+)")
    spec[("const", "MASK_BITS_A_BYTE")] = number(match.group(1))
    if number(match.group(2)) != number(match.group(1)):
        raise SpecError("the mask bit and byte of a column use different divisors")
    spec.title = "Threshold table"
    match = search(sections, "Threshold table", r"holds ([\d,]+) entries of (\d+) bits")
    spec[("const", "TABLE_ENTRIES")] = number(match.group(1))
    spec[("const", "TABLE_ENTRY_BITS")] = number(match.group(2))
    match = search(sections, "Threshold table use",
                   r"(\d+) rows of (\d+) entries or (\d+) pooled regions of (\d+) entries")
    names = ("TABLE_ROWS", "TABLE_ROW_ENTRIES", "TABLE_REGIONS", "TABLE_POOL_ENTRIES")
    for index, name in enumerate(names):
        spec[("const", name)] = number(match.group(index + 1))
    match = search(sections, "Threshold table use", r"unsigned UQ\d+\.(\d+) multipliers")
    spec[("const", "TABLE_FRAC_BITS")] = number(match.group(1))
    spec.title = "SNR"
    match = search(sections, "SNR", r"saturated to (-?\d+) to (-?\d+)")
    spec[("const", "SNR_MIN")] = int(match.group(1))
    spec[("const", "SNR_MAX")] = int(match.group(2))
    return spec


def contiguous(spans):
    """One (lsb, width) covering single-bit spans that leave no gap."""
    bits = sorted(lsb for lsb, width in spans for lsb in range(lsb, lsb + width))
    if not bits or bits != list(range(bits[0], bits[-1] + 1)):
        raise SpecError("bits %s are not contiguous" % bits)
    return bits[0], len(bits)


# What the reference model encodes

def probe_writes(**fields):
    """Staging writes of a job with every field 0 except the ones given."""
    job = am.Job()
    for name, value in vars(am.Job()).items():
        if isinstance(value, list):
            setattr(job, name, [0] * len(value))
        else:
            setattr(job, name, 0)
    for name, value in fields.items():
        setattr(job, name, value)
    return dict(job.register_writes())


def span_of(mask):
    lsb = (mask & -mask).bit_length() - 1
    width = (mask >> lsb).bit_length()
    if mask != ((1 << width) - 1) << lsb:
        raise SpecError("model field mask %#x has a gap" % mask)
    return lsb, width


MODEL_STAGING = {
    "looks": ("JOB_CTRL", "LOOKS"), "est": ("JOB_CTRL", "EST"),
    "fuse_k": ("JOB_CTRL", "FUSE_K"), "pooled": ("JOB_CTRL", "POOLED"),
    "filter": ("JOB_CTRL", "FILTER"), "range": ("JOB_SIZE", "RANGE"),
    "doppler": ("JOB_SIZE", "DOPPLER"), "tr": ("JOB_WINDOW", "TR"),
    "gr": ("JOB_WINDOW", "GR"), "td": ("JOB_WINDOW", "TD"),
    "gd": ("JOB_WINDOW", "GD"), "shift": ("JOB_INTEG", "SHIFT"),
    "censor": ("JOB_CENSOR", "CENSOR"), "osk": ("JOB_OSRANK", "K"),
    "wa": ("JOB_WEIGHTS", "A"), "wb": ("JOB_WEIGHTS", "B"),
    "cap": ("JOB_CAP", "CAP"), "trow": ("JOB_TROWS", "ROW"),
    "pregion": ("JOB_TROWS", "PREGION"), "tag": ("JOB_TAG", "TAG"),
    "cmode": ("JOB_CMAP", "CMODE"), "cshift": ("JOB_CMAP", "CSHIFT"),
    "tc": ("JOB_CMAP_TC", "TC"), "imode": ("JOB_INTF", "IMODE"),
    "ti": ("JOB_INTF_TI", "TI"), "pc": ("JOB_INTF_PC", "PC"),
    "smode": ("JOB_STAGGER", "SMODE"), "folds": ("JOB_STAGGER", "FOLDS"),
    "tau": ("JOB_STAGGER", "TAU"),
}
MODEL_BLOCKS = {
    "cube_base": ("LOOK", "CUBE_LO", "CUBE_HI"), "dstride": ("LOOK", "DSTRIDE", None),
    "rstride": ("LOOK", "RSTRIDE", None), "map_base": ("LOOK", "MAP_LO", "MAP_HI"),
    "nf": ("LOOK", "NFLOOR", None),
    "cin": ("CMAP", "CIN_LO", "CIN_HI"), "cout": ("CMAP", "COUT_LO", "COUT_HI"),
}
ONES = (1 << 64) - 1


def read_model():
    model = {}
    for name, value in vars(am).items():
        if name.startswith("REG_") and isinstance(value, int):
            model[("reg", name[4:])] = value
    offsets = {v: k[1] for k, v in model.items() if k[0] == "reg"}

    # Staging fields, found by writing all ones to one field at a time
    for attribute, (register, field) in MODEL_STAGING.items():
        changed = {a: v for a, v in probe_writes(**{attribute: ONES}).items() if v}
        if len(changed) != 1:
            raise SpecError("model field %s lands in %d registers" % (attribute, len(changed)))
        offset, mask = changed.popitem()
        if offsets.get(offset) != register:
            raise SpecError("model writes %s at %#x, not at REG_%s"
                            % (attribute, offset, register))
        model[("field", register, field)] = span_of(mask)
    for attribute, (kind, low, high) in MODEL_BLOCKS.items():
        for look in range(am.MAX_LOOKS):
            values = [0] * am.MAX_LOOKS
            values[look] = ONES
            writes = probe_writes(**{attribute: values})
            changed = sorted((a, v) for a, v in writes.items() if v)
            names = [n for n in (low, high) if n]
            if len(changed) != len(names):
                raise SpecError("model look field %s lands in %d registers"
                                % (attribute, len(changed)))
            base = getattr(am, "REG_%s0" % kind) + getattr(am, "REG_%s_STRIDE" % kind) * look
            for name, (offset, mask) in zip(names, changed):
                model[("reg", "%s%d.%s" % (kind, look, name))] = offset
                model[("blockreg", kind, name)] = offset - base
                if name.endswith("_HI"):
                    model[("field", "ADDR_HI", "ADDR")] = span_of(mask)
    for attribute in ("rec_base", "snap_base", "mask_base"):
        changed = sorted((a, v) for a, v in probe_writes(**{attribute: ONES}).items() if v)
        model[("field", "ADDR_HI", "ADDR")] = span_of(changed[1][1])
    for index in range(am.MAX_LOOKS - 1):
        values = [0] * (am.MAX_LOOKS - 1)
        values[index] = ONES
        changed = [(a, v) for a, v in probe_writes(rho=values).items() if v]
        if len(changed) != 1:
            raise SpecError("model ratio of look %d lands in %d registers"
                            % (index + 1, len(changed)))
        model[("reg", "JOB_RHO%d" % (index + 1))] = changed[0][0]
        model[("field", "JOB_RHOn", "RHO")] = span_of(changed[0][1])
    channel_map = {}
    for channel in range(am.CHANNELS):
        changed = [(a, v) for a, v in probe_writes(chmask=1 << channel).items() if v]
        if len(changed) != 1:
            raise SpecError("model channel %d lands in %d registers" % (channel, len(changed)))
        channel_map[channel] = changed[0]
    words = sorted({offset for offset, _ in channel_map.values()})
    for index, offset in enumerate(words):
        model[("reg", "CHMASK%d" % index)] = offset
    model[("chmask",)] = channel_map
    model[("const", "CHMASK_COUNT")] = len(words)

    # Bits and codes the model names
    for name in ("PUSH", "ABORT", "RESUME", "POP"):
        model[("field", "CTRL", name)] = span_of(getattr(am, "CTRL_" + name))
    for name in ("BUSY", "HALTED", "UNWINDING"):
        model[("field", "STATUS", name)] = span_of(getattr(am, "STATUS_" + name))
    for name in ("JOB_END", "ERROR", "TIMEOUT"):
        model[("field", "IRQ", name)] = span_of(getattr(am, "IRQ_" + name))
    model[("field", "IRQ", "ALL")] = span_of(am.IRQ_JOB_END | am.IRQ_ERROR | am.IRQ_TIMEOUT)
    model[("field", "RESULT_STATUS", "VALID")] = span_of(am.RESULT_VALID)
    model[("field", "RESULT_STATUS", "OVF")] = span_of(am.RESULT_OVF)
    model[("field", "RESULT_STATUS", "BLANK")] = span_of(am.RESULT_BLANK)
    model[("field", "RESULT_STATUS", "NBLANK")] = (am.RESULT_NBLANK_LSB, None)
    model[("field", "RESULT_STATUS", "TOVF")] = span_of(am.RESULT_TOVF)
    for value, name in am.ST_NAMES.items():
        model[("code", "STATE", name)] = value
    model[("field", "ERR_INFO", "SOURCE")] = (am.ERR_SOURCE_LSB, None)
    causes = 0
    for name, value in vars(am).items():
        if name.startswith("CFGERR_"):
            model[("field", "CFG_ERR", name[7:])] = (value, 1)
            causes |= 1 << value
    model[("field", "CFG_ERR", "ALL")] = span_of(causes)
    for name, value in am.EST_NAMES.items():
        model[("code", "EST", name)] = value
    for name, value in am.CMODE_NAMES.items():
        model[("code", "CMODE", name)] = value
    for name, value in am.IMODE_NAMES.items():
        model[("code", "IMODE", name)] = value
    for name in ("NONE", "DONE", "CONFIG", "BUS", "TIMEOUT", "ABORTED"):
        model[("code", "RESULT", name)] = getattr(am, "RES_" + name)
    sources = {"CUBE": "cube or map read-back read", "SNAP": "snapshot read",
               "MAP": "map write", "GATHER": "snapshot or record write",
               "CMAP_READ": "clutter map read", "CMAP_WRITE": "clutter map write",
               "MASK_WRITE": "blanking mask write"}
    for name, text in sources.items():
        model[("code", "SOURCE", text)] = getattr(am, "ERR_SRC_" + name)

    # Sizes and scales
    for name in ("MAX_LOOKS", "MAX_TR", "MAX_GR", "MAX_TD", "MAX_GD", "MAX_CAP",
                 "CHANNELS", "CELL_BYTES", "MAP_PITCH", "RECORD_BYTES",
                 "TABLE_ENTRIES"):
        model[("const", name)] = getattr(am, name)
    model[("const", "MAX_RANGE")] = am.MAX_RANGE
    model[("const", "MAX_DOPPLER")] = am.MAX_DOPPLER
    model[("const", "ID_VALUE")] = am.ID_VALUE
    model[("const", "LOOK0")] = am.REG_LOOK0
    model[("const", "LOOK_STRIDE")] = am.REG_LOOK_STRIDE
    model[("const", "CMAP0")] = am.REG_CMAP0
    model[("const", "CMAP_STRIDE")] = am.REG_CMAP_STRIDE
    model[("const", "ADDR_ALIGN")] = am.BEAT_BYTES
    model[("const", "TABLE_ROW_ENTRIES")] = am.TROW_ENTRIES
    model[("const", "TABLE_POOL_ENTRIES")] = am.POOL_ENTRIES
    model[("const", "TABLE_ROWS")] = am.TABLE_ENTRIES // am.TROW_ENTRIES
    model[("const", "TABLE_REGIONS")] = am.TABLE_ENTRIES // am.POOL_ENTRIES
    model[("const", "TABLE_ENTRY_BITS")] = am.TENTRY_MAX.bit_length()
    model[("const", "TABLE_FRAC_BITS")] = am.cut_scale(am.EST_CA)
    model[("const", "WEIGHT_FRAC_BITS")] = am.cut_scale(am.EST_WCA) - am.cut_scale(am.EST_CA)
    model[("const", "CM_PITCH")] = am.CMAP_PITCH
    model[("const", "CM_WORD_BYTES")] = am.CMAP_WORD_BYTES
    model[("const", "CM_FRAC_BITS")] = am.LEVEL_FRACTION
    model[("const", "CM_TC_FRAC_BITS")] = am.TEST_FRACTION
    model[("const", "CM_SHIFT_MAX")] = am.CMAP_MAX_SHIFT
    model[("const", "SNAP_BYTES")] = am.CELL_BYTES
    model[("const", "REC_WORDS")] = am.RECORD_BYTES // 4
    model[("const", "IF_TI_FRAC_BITS")] = am.TEST_FRACTION
    model[("const", "MASK_ALIGN")] = am.MASK_ALIGN
    model[("const", "MASK_LOOK_BYTES")] = am.MASK_BYTES
    model[("const", "RHO_FRAC_BITS")] = am.RHO_FRACTION
    model[("const", "TAU_FRAC_BITS")] = (am.POSITION_FRACTION - am.TAU_ACCEPT_SHIFT)
    model[("const", "MAX_FOLDS")] = am.MAX_FOLDS
    model[("const", "TABLE_SLOTS")] = am.TABLE_SLOTS

    # A vertex half a bin off and a ratio of 10 dB give the fraction bits
    model[("const", "REC_OFFSET_FRAC")] = (2 * am.parabolic_offset(0, 1, 1)).bit_length() - 1
    code, _, _ = am.snr_code(10, 1, 1, 1)
    model[("const", "SNR_FRAC")] = (code // 10).bit_length() - 1
    model[("const", "SNR_MAX")] = am.snr_code(1, 1, 0, 1)[0]
    model[("const", "SNR_MIN")] = am.snr_code(0, 1, 1, 1)[0] - (1 << 16)

    # Addresses
    job = am.Job(looks=1, range=8, doppler=3, map_base=[0] * am.MAX_LOOKS)
    rows = am.map_writes(job, np.zeros((1, 3, 8), dtype=np.int64))
    model[("map_row",)] = lambda d: rows[d][0] if d < 3 else None
    model[("cm_word",)] = lambda d, r: am.clutter_address(0, d, r)
    model[("mask_bit",)] = mask_bit_of
    return model


def mask_bit_of(look, r):
    """(byte offset from the mask base, bit) of column r of a look, from the
    mask beats the model writes with only that column blanked."""
    looks, length = am.MAX_LOOKS, am.MAX_RANGE
    job = am.Job(looks=looks, range=length, imode=am.IMODE_ABSOLUTE, mask_base=0)
    flags = np.zeros((looks, length), dtype=bool)
    flags[look, r] = True
    found = [(addr + index, value) for addr, data, _ in am.mask_writes(job, flags)
             for index, value in enumerate(data) if value]
    if len(found) != 1 or found[0][1] & (found[0][1] - 1):
        raise SpecError("the model sets %d mask bytes for one blanked column" % len(found))
    return found[0]


def model_records():
    """(fields, image) of every record of a small two-look job. Loud cells
    saturate both maps so that FP_HI is used, a quiet patch around one cell
    gives the NOISE_ZERO and CUT_ZERO flags, and a multiplier of one half lets
    cells below the noise mean through with a negative SNR."""
    rng = np.random.default_rng(11)
    looks, rows, length = 2, 8, 32
    job = am.Job.from_dict(dict(
        looks=looks, est="CA", fuse_k=1, range=length, doppler=rows, tr=4, gr=1,
        td=1, gd=0, shift=0, filter=0, cube_base=[0, 0x100000],
        dstride=[am.CELL_BYTES * length] * looks, map_base=[0x200000, 0x300000],
        rec_base=0x400000, snap_base=0x500000))
    loud = rng.random((rows, length)) < 0.1
    mem = am.Memory()
    for look in range(looks):
        for d in range(rows):
            for r in range(length):
                scale = 32767 if loud[d, r] else 300
                if 1 <= d <= 5 and (d, r) != (3, 15):
                    scale = 0
                cell = rng.integers(-scale, scale + 1, size=(am.CHANNELS, 2))
                mem.write(am.cell_address(job, look, d, r), cell.astype("<i2").tobytes())
    table = [1 << (am.TEST_FRACTION - 1)] * am.TABLE_ENTRIES
    out = []
    # The same frame again in Cross mode with Ti = 1 blanks the louder look of
    # every column, so every record of that job has a BLANK bit set
    blanking = am.Job.from_dict(dict(vars(job), imode=am.IMODE_CROSS,
                                     ti=1 << am.TEST_FRACTION, mask_base=0x600000))
    for each in (job, blanking):
        result = am.run_job(each, mem.copy(), table)
        for fields in result.detections:
            addr = each.rec_base + am.RECORD_BYTES * fields["index"]
            out.append((fields, result.records[addr]))
    return job, out


def record_checks(values, job, records):
    """Header decode of each model record against the fields the model packed."""
    failures, count, wrong = [], 0, {}
    flags = dict.fromkeys(["noise_zero", "cut_zero", "fp_hi", "negative range offset",
                           "negative Doppler offset", "negative SNR", "blank"], 0)
    for fields, image in records:
        words = [int.from_bytes(image[4 * k:4 * k + 4], "little")
                 for k in range(values["ANM_REC_WORDS"])]
        wanted = {
            "ANM_REC_RANGE": fields["r"], "ANM_REC_DOPPLER": fields["d"],
            "ANM_REC_SNR": fields["snr"], "ANM_REC_MASK": fields["mask"],
            "ANM_REC_NPART": fields["npart"], "ANM_REC_NOISE_ZERO": fields["noise_zero"],
            "ANM_REC_CUT_ZERO": fields["cut_zero"], "ANM_REC_FP_HI": fields["power"] >> 32,
            "ANM_REC_ROFF": fields["range_offset"] & 0xFFFF,
            "ANM_REC_DOFF": fields["doppler_offset"] & 0xFFFF,
            "ANM_REC_BLANK": fields["blank"],
        }
        for stem, _, word in RECORD:
            value = words[values[word]]
            if stem + "_MASK" in values:
                got = (value & values[stem + "_MASK"]) >> values[stem + "_SHIFT"]
            else:
                got = int(bool(value & values[stem]))
            count += 1
            if got != wanted[stem]:
                wrong.setdefault(stem, []).append((fields["index"], got, wanted[stem]))
        count += 1
        if words[values["ANM_REC_W_FP_LO"]] != fields["power"] & 0xFFFFFFFF:
            failures.append("ANM_REC_W_FP_LO of record %d does not hold the fused power"
                            % fields["index"])
        for look in range(am.MAX_LOOKS):
            cut = fields["cut"][look] if look < job.looks else 0
            count += 1
            if words[values["ANM_REC_W_CUT(%d)" % look]] != cut:
                failures.append("ANM_REC_W_CUT(%d) of record %d does not hold the CUT word"
                                % (look, fields["index"]))
        flags["noise_zero"] |= fields["noise_zero"]
        flags["cut_zero"] |= fields["cut_zero"]
        flags["fp_hi"] |= int(fields["power"] >> 32 != 0)
        flags["negative range offset"] |= int(fields["range_offset"] < 0)
        flags["negative Doppler offset"] |= int(fields["doppler_offset"] < 0)
        flags["negative SNR"] |= fields["snr"] >> 15
        flags["blank"] |= int(fields["blank"] != 0)
    for stem, cases in wrong.items():
        index, got, packed = cases[0]
        failures.append("%s of %d of %d records is wrong, record %d decodes to %s, "
                        "the model packed %s" % (stem, len(cases), len(records), index,
                                                 fmt(got), fmt(packed)))
    missing = [name for name, seen in flags.items() if not seen]
    if not records or missing:
        failures.append("the model job gives no record with %s"
                        % (", ".join(missing) or "any field"))
    return failures, count


def model_stagger_records():
    """Stagger records of a three-look frame built from maps: resolved at
    negative and positive folds with range steps of -1 and +1, one ambiguous
    pair, one look-0 detection with no partner and one whose other looks are
    blanked."""
    looks, rows, length = 3, 256, 24
    job = am.Job.from_dict(dict(
        looks=looks, est="CA", range=length, doppler=rows, tr=2, gr=1, td=0, gd=0,
        smode=1, folds=3, tau=40, rho=[17 << 12, 9 << 13], filter=1))
    if am.config_errors(job):
        raise SpecError("the stagger record job fails its config checks")
    maps = np.full((looks, rows, length), 10, dtype=np.int64)
    targets = [(200 - 3 * rows, 3, (-1, 0)), (150 + 2 * rows, 8, (1, 1)),
               (30, 13, (0, -1)), (240, 17, None), (70, 20, (0, 0))]
    for u, r, steps in targets:
        maps[0, round(u % rows), r] = 1000
        for look, step in enumerate(steps or (), start=1):
            where = round(u * job.rho[look - 1] / 65536.0 % rows) % rows
            maps[look, where, r + step] = 800
    # a second look-1 cell one fold step (16 bins) from the first makes r = 13
    # ambiguous once look 2 is blanked there
    maps[1, round(30 * 17 / 16 + 16) % rows, 13] = 800
    flags = np.zeros((looks, length), dtype=bool)
    flags[2, 13] = True
    flags[1:, 20] = True
    decisions = am.decide(job, maps, [10 << 16] * am.TABLE_ENTRIES, flags=flags)
    frame = am.stagger_frame(job, decisions)
    records = []
    for index, ((d, r), resolved) in enumerate(zip(frame.entries, frame.resolved)):
        fields, image = am.stagger_record(job, decisions, d, r, resolved)
        fields["index"] = index
        records.append((fields, image))
    return job, records


def stagger_record_checks(values, job, records):
    """Header decode of the stagger fields of each model record."""
    failures, count, wrong = [], 0, {}
    seen = set()
    for fields, image in records:
        words = [int.from_bytes(image[4 * k:4 * k + 4], "little")
                 for k in range(values["ANM_REC_WORDS"])]
        wanted = {"ANM_REC_NACC": fields["nacc"], "ANM_REC_MATCHED": fields["matched"],
                  "ANM_REC_STATE": fields["state"], "ANM_REC_FOLD": fields["fold"] & 0xF,
                  "ANM_REC_NPART": 1, "ANM_REC_RANGE": fields["r"],
                  "ANM_REC_DOPPLER": fields["d"], "ANM_REC_MASK": fields["mask"]}
        for look in range(1, am.MAX_LOOKS):
            d, step = fields["match"].get(look, (0, 0))
            wanted["ANM_REC_D%d" % look] = d
            wanted["ANM_REC_S%d" % look] = step & 3
        for stem, _, word in STAGGER_RECORD + RECORD:
            if stem not in wanted:
                continue
            value = words[values[word]]
            per_look = re.fullmatch(r"ANM_REC_([DS])(\d)", stem)
            if per_look and stem + "_MASK" not in values:
                kind = "D" if per_look.group(1) == "D" else "STEP"
                look = int(per_look.group(2))
                mask = values["ANM_REC_MATCH_%s_MASK(%d)" % (kind, look)]
                shift = values["ANM_REC_MATCH_%s_SHIFT(%d)" % (kind, look)]
                got = (value & mask) >> shift
            elif stem + "_MASK" in values:
                got = (value & values[stem + "_MASK"]) >> values[stem + "_SHIFT"]
            else:
                got = int(bool(value & values[stem]))
            count += 1
            if got != wanted[stem]:
                wrong.setdefault(stem, []).append((fields["index"], got, wanted[stem]))
        for look in range(am.MAX_LOOKS):
            count += 1
            if words[values["ANM_REC_W_CUT(%d)" % look]] != fields["cut"][look]:
                failures.append("ANM_REC_W_CUT(%d) of stagger record %d does not hold the "
                                "matched CUT word" % (look, fields["index"]))
        seen.add(am.ST_NAMES[fields["state"]])
        if fields["fold"] < 0:
            seen.add("negative fold")
        if any(step < 0 for _, step in fields["match"].values()):
            seen.add("negative step")
        if 2 in fields["match"] and fields["match"][2][0] >= 128:
            seen.add("look 2 above bin 127")
        if fields["state"] == am.ST_UNRESOLVED and fields["blank"]:
            seen.add("blanked partners")
    for stem, cases in wrong.items():
        index, got, packed = cases[0]
        failures.append("%s of %d of %d stagger records is wrong, record %d decodes to %s, "
                        "the model packed %s" % (stem, len(cases), len(records), index,
                                                 fmt(got), fmt(packed)))
    wanted = {"RESOLVED", "AMBIGUOUS", "UNRESOLVED", "negative fold", "negative step",
              "look 2 above bin 127", "blanked partners"}
    if wanted - seen:
        failures.append("the model stagger frame gives no record with %s"
                        % ", ".join(sorted(wanted - seen)))
    return failures, count


# Reading the RTL defines

def read_defs(path):
    defs = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*`define\s+(\w+)\s+(.+?)\s*(//.*)?$", line)
        if not match:
            continue
        name, text = match.group(1), match.group(2)
        span = re.fullmatch(r"(\d+):(\d+)", text)
        sized = re.fullmatch(r"(\d+)'(s?)([hdb])([0-9A-Fa-f_]+)", text)
        if span:
            msb, lsb = int(span.group(1)), int(span.group(2))
            defs[name] = ("span", (lsb, msb - lsb + 1))
        elif sized:
            width = int(sized.group(1))
            base = {"h": 16, "d": 10, "b": 2}[sized.group(3)]
            value = int(sized.group(4).replace("_", ""), base)
            if sized.group(2) and value >> (width - 1):
                value -= 1 << width
            defs[name] = ("value", value)
        elif re.fullmatch(r"\d+", text):
            defs[name] = ("value", int(text))
    return defs


# Mapping the header names

FIELDS = [
    ("ANM_CTRL_PUSH", "CTRL", "PUSH"), ("ANM_CTRL_ABORT", "CTRL", "ABORT"),
    ("ANM_CTRL_RESUME", "CTRL", "RESUME"), ("ANM_CTRL_POP", "CTRL", "POP"),
    ("ANM_STATUS_BUSY", "STATUS", "BUSY"), ("ANM_STATUS_HALTED", "STATUS", "HALTED"),
    ("ANM_STATUS_TABLE_BUSY", "STATUS", "TABLE_BUSY"),
    ("ANM_STATUS_UNWINDING", "STATUS", "UNWINDING"),
    ("ANM_STATUS_JOBQ", "STATUS", "JOBQ"), ("ANM_STATUS_RESQ", "STATUS", "RESQ"),
    ("ANM_IRQ_JOB_END", "IRQ", "JOB_END"), ("ANM_IRQ_ERROR", "IRQ", "ERROR"),
    ("ANM_IRQ_TIMEOUT", "IRQ", "TIMEOUT"), ("ANM_IRQ_ALL", "IRQ", "ALL"),
    ("ANM_ERR_VALID", "ERR_INFO", "VALID"), ("ANM_ERR_RESP", "ERR_INFO", "RESP"),
    ("ANM_ERR_SOURCE", "ERR_INFO", "SOURCE"),
    ("ANM_OUTS_RD", "OUTSTANDING", "RD"), ("ANM_OUTS_WR", "OUTSTANDING", "WR"),
    ("ANM_RESULT_TAG", "RESULT_TAG", "TAG"), ("ANM_RESULT_CODE", "RESULT_STATUS", "CODE"),
    ("ANM_RESULT_OVF", "RESULT_STATUS", "OVF"), ("ANM_RESULT_VALID", "RESULT_STATUS", "VALID"),
    ("ANM_RESULT_RECORDS", "RESULT_RECORDS", "RECORDS"), ("ANM_RESULT_SAT", "RESULT_SAT", "SAT"),
    ("ANM_TABLE_ADDR", "TABLE_ADDR", "INDEX"), ("ANM_TABLE_DATA", "TABLE_DATA", "ENTRY"),
    ("ANM_CFGERR_ALL", "CFG_ERR", "ALL"), ("ANM_ADDR_HI", "ADDR_HI", "ADDR"),
    ("ANM_JC_LOOKS", "JOB_CTRL", "LOOKS"), ("ANM_JC_EST", "JOB_CTRL", "EST"),
    ("ANM_JC_FUSE_K", "JOB_CTRL", "FUSE_K"), ("ANM_JC_POOLED", "JOB_CTRL", "POOLED"),
    ("ANM_JC_FILTER", "JOB_CTRL", "FILTER"),
    ("ANM_JS_RANGE", "JOB_SIZE", "RANGE"), ("ANM_JS_DOPPLER", "JOB_SIZE", "DOPPLER"),
    ("ANM_JW_TR", "JOB_WINDOW", "TR"), ("ANM_JW_GR", "JOB_WINDOW", "GR"),
    ("ANM_JW_TD", "JOB_WINDOW", "TD"), ("ANM_JW_GD", "JOB_WINDOW", "GD"),
    ("ANM_JI_SHIFT", "JOB_INTEG", "SHIFT"), ("ANM_JO_K", "JOB_OSRANK", "K"),
    ("ANM_JWT_A", "JOB_WEIGHTS", "A"), ("ANM_JWT_B", "JOB_WEIGHTS", "B"),
    ("ANM_JCAP_CAP", "JOB_CAP", "CAP"),
    ("ANM_JT_ROW", "JOB_TROWS", "ROW"), ("ANM_JT_PREGION", "JOB_TROWS", "PREGION"),
    ("ANM_JTAG_TAG", "JOB_TAG", "TAG"),
    ("ANM_JCM_MODE", "JOB_CMAP", "CMODE"), ("ANM_JCM_SHIFT", "JOB_CMAP", "CSHIFT"),
    ("ANM_JTC_TC", "JOB_CMAP_TC", "TC"),
    ("ANM_RESULT_BLANK", "RESULT_STATUS", "BLANK"),
    ("ANM_RESULT_NBLANK", "RESULT_STATUS", "NBLANK"),
    ("ANM_JIF_MODE", "JOB_INTF", "IMODE"), ("ANM_JIF_TI", "JOB_INTF_TI", "TI"),
    ("ANM_RESULT_TOVF", "RESULT_STATUS", "TOVF"),
    ("ANM_JST_MODE", "JOB_STAGGER", "SMODE"), ("ANM_JST_FOLDS", "JOB_STAGGER", "FOLDS"),
    ("ANM_JST_TAU", "JOB_STAGGER", "TAU"), ("ANM_JRHO_RHO", "JOB_RHOn", "RHO"),
]
CFG_CAUSES = ["LOOKS", "RANGE", "DOPPLER", "WINDOW", "RSPAN", "DSPAN", "EST", "FUSE",
              "OSK", "CAP", "ALIGN", "STRIDE", "CMODE", "CSHIFT", "CALIGN", "IMODE",
              "ICROSS", "IEST", "IALIGN", "SLOOKS", "SPOOL", "SALIAS"]
RECORD = [
    ("ANM_REC_RANGE", "RANGE", "ANM_REC_W_POS"), ("ANM_REC_DOPPLER", "DOPPLER", "ANM_REC_W_POS"),
    ("ANM_REC_SNR", "SNR", "ANM_REC_W_INFO"), ("ANM_REC_MASK", "MASK", "ANM_REC_W_INFO"),
    ("ANM_REC_NPART", "NPART", "ANM_REC_W_INFO"),
    ("ANM_REC_NOISE_ZERO", "NOISE_ZERO", "ANM_REC_W_INFO"),
    ("ANM_REC_CUT_ZERO", "CUT_ZERO", "ANM_REC_W_INFO"),
    ("ANM_REC_FP_HI", "FP_HI", "ANM_REC_W_INFO"),
    ("ANM_REC_ROFF", "ROFF", "ANM_REC_W_OFFSET"), ("ANM_REC_DOFF", "DOFF", "ANM_REC_W_OFFSET"),
    ("ANM_REC_BLANK", "BLANK", "ANM_REC_W_POS"),
]
STAGGER_RECORD = [
    ("ANM_REC_NACC", "NACC", "ANM_REC_W_POS"), ("ANM_REC_MATCHED", "MATCHED", "ANM_REC_W_POS"),
    ("ANM_REC_STATE", "STATE", "ANM_REC_W_INFO"), ("ANM_REC_FOLD", "FOLD", "ANM_REC_W_INFO"),
    ("ANM_REC_D1", "D1", "ANM_REC_W_MATCH"), ("ANM_REC_S1", "S1", "ANM_REC_W_MATCH"),
    ("ANM_REC_D2", "D2", "ANM_REC_W_MATCH"), ("ANM_REC_S2", "S2", "ANM_REC_W_MATCH"),
    ("ANM_REC_D3", "D3", "ANM_REC_W_MATCH"), ("ANM_REC_S3", "S3", "ANM_REC_W_MATCH"),
]
# Per-look match fields as function-like names of the look 1 to 3
MATCH_FUNCTIONS = {"ANM_REC_MATCH_D_SHIFT": ("D", "recshift"),
                   "ANM_REC_MATCH_D_MASK": ("D", "recmask"),
                   "ANM_REC_MATCH_STEP_SHIFT": ("S", "recshift"),
                   "ANM_REC_MATCH_STEP_MASK": ("S", "recmask")}
RECORD_WORDS = {"ANM_REC_W_POS": "RANGE", "ANM_REC_W_INFO": "SNR",
                "ANM_REC_W_OFFSET": "ROFF", "ANM_REC_W_FP_LO": "FP_LO"}
CONSTANTS = {
    "ANM_MAX_LOOKS": "MAX_LOOKS", "ANM_MAX_RANGE": "MAX_RANGE", "ANM_MAX_DOPPLER": "MAX_DOPPLER",
    "ANM_CHANNELS": "CHANNELS", "ANM_CELL_BYTES": "CELL_BYTES", "ANM_MAP_PITCH": "MAP_PITCH",
    "ANM_RECORD_BYTES": "RECORD_BYTES", "ANM_MAX_TR": "MAX_TR", "ANM_MAX_GR": "MAX_GR",
    "ANM_MAX_TD": "MAX_TD", "ANM_MAX_GD": "MAX_GD", "ANM_MAX_CAP": "MAX_CAP",
    "ANM_QUEUE_DEPTH": "QUEUE_DEPTH", "ANM_ADDR_ALIGN": "ADDR_ALIGN",
    "ANM_TABLE_ENTRIES": "TABLE_ENTRIES", "ANM_TABLE_ROWS": "TABLE_ROWS",
    "ANM_TABLE_ROW_ENTRIES": "TABLE_ROW_ENTRIES", "ANM_TABLE_REGIONS": "TABLE_REGIONS",
    "ANM_TABLE_POOL_ENTRIES": "TABLE_POOL_ENTRIES", "ANM_TABLE_FRAC_BITS": "TABLE_FRAC_BITS",
    "ANM_WEIGHT_FRAC_BITS": "WEIGHT_FRAC_BITS", "ANM_CM_PITCH": "CM_PITCH",
    "ANM_CM_WORD_BYTES": "CM_WORD_BYTES", "ANM_CM_FRAC_BITS": "CM_FRAC_BITS",
    "ANM_CM_TC_FRAC_BITS": "CM_TC_FRAC_BITS", "ANM_CM_SHIFT_MIN": "CM_SHIFT_MIN",
    "ANM_CM_SHIFT_MAX": "CM_SHIFT_MAX", "ANM_ID_VALUE": "ID_VALUE",
    "ANM_REG_CHMASK_COUNT": "CHMASK_COUNT", "ANM_REG_LOOK0": "LOOK0",
    "ANM_REG_LOOK_STRIDE": "LOOK_STRIDE", "ANM_REG_CMAP0": "CMAP0",
    "ANM_REG_CMAP_STRIDE": "CMAP_STRIDE", "ANM_REC_WORDS": "REC_WORDS",
    "ANM_REC_OFFSET_FRAC": "REC_OFFSET_FRAC", "ANM_SNR_FRAC": "SNR_FRAC",
    "ANM_SNR_MAX": "SNR_MAX", "ANM_SNR_MIN": "SNR_MIN",
    "ANM_IF_TI_FRAC_BITS": "IF_TI_FRAC_BITS", "ANM_MASK_ALIGN": "MASK_ALIGN",
    "ANM_MASK_LOOK_BYTES": "MASK_LOOK_BYTES",
    "ANM_REG_JOB_RHO_COUNT": "JOB_RHO_COUNT", "ANM_RHO_FRAC_BITS": "RHO_FRAC_BITS",
    "ANM_TAU_FRAC_BITS": "TAU_FRAC_BITS", "ANM_MAX_FOLDS": "MAX_FOLDS",
    "ANM_TABLE_SLOTS": "TABLE_SLOTS",
}
BLOCK_NAMES = {"LOOK": {"CUBE_LO": "CUBE_LO", "CUBE_HI": "CUBE_HI", "DSTRIDE": "DSTRIDE",
                        "RSTRIDE": "RSTRIDE", "MAP_LO": "MAP_LO", "MAP_HI": "MAP_HI",
                        "NFLOOR": "NFLOOR"},
               "CMAP": {"IN_LO": "CIN_LO", "IN_HI": "CIN_HI", "OUT_LO": "COUT_LO",
                        "OUT_HI": "COUT_HI"}}
CODES = {"ANM_EST_": "EST", "ANM_RES_": "RESULT", "ANM_RESP_": "RESP", "ANM_ST_": "STATE"}
CMODES = {"OFF", "INIT", "LEARN", "DETECT", "ALONE"}
IMODES = {"OFF", "ABSOLUTE", "CROSS"}
SOURCES = {"CUBE": "cube or map read-back read", "SNAP": "snapshot read",
           "MAP": "map write", "GATHER": "snapshot or record write",
           "CM_RD": "clutter map read", "CM_WR": "clutter map write",
           "MASK": "blanking mask write"}
# Same thing under another name in the RTL defines
DEFS_ALIASES = {
    ("field", "TABLE_ADDR", "INDEX"): ("ANM_TADDR_W", "width"),
    ("field", "TABLE_DATA", "ENTRY"): ("ANM_TENTRY_W", "width"),
    ("field", "RESULT_RECORDS", "RECORDS"): ("ANM_RECCNT_W", "width"),
    ("field", "RESULT_SAT", "SAT"): ("ANM_SATCNT_W", "width"),
    ("field", "IRQ", "ALL"): ("ANM_IRQ_W", "width"),
    ("field", "CFG_ERR", "ALL"): ("ANM_CFGERR_W", "width"),
    ("field", "RESULT_TAG", "TAG"): ("ANM_JTAG_TAG", "span"),
    ("const", "TABLE_ROW_ENTRIES"): ("ANM_TROW_ENTRIES", "value"),
    ("const", "TABLE_POOL_ENTRIES"): ("ANM_POOL_ENTRIES", "value"),
    ("const", "REC_OFFSET_FRAC"): ("ANM_OFFSET_FRAC", "value"),
    ("const", "TABLE_ENTRY_BITS"): ("ANM_TENTRY_W", "value"),
}


def map_header(objects):
    """Each header name to (key, form). Unmapped names are returned apart."""
    mapping = {}
    for stem, register, field in FIELDS:
        key = ("field", register, field)
        if stem + "_SHIFT" in objects or stem + "_MASK" in objects:
            mapping[stem + "_SHIFT"] = (key, "shift")
            mapping[stem + "_MASK"] = (key, "mask")
        elif stem in objects:
            mapping[stem] = (key, "mask" if field == "ALL" else "bit")
    for cause in CFG_CAUSES:
        mapping["ANM_CFGERR_" + cause] = (("field", "CFG_ERR", cause), "bit")
    for stem, field, word in RECORD:
        key = ("record", field)
        if stem + "_SHIFT" in objects or stem + "_MASK" in objects:
            mapping[stem + "_SHIFT"] = (key, "recshift")
            mapping[stem + "_MASK"] = (key, "recmask")
        else:
            mapping[stem] = (key, "recbit")
    for name, field in RECORD_WORDS.items():
        mapping[name] = (("record", field), "word")
    for stem, field, word in STAGGER_RECORD:
        key = ("srecord", field)
        if stem + "_SHIFT" in objects or stem + "_MASK" in objects:
            mapping[stem + "_SHIFT"] = (key, "recshift")
            mapping[stem + "_MASK"] = (key, "recmask")
        else:
            mapping[stem] = (key, "recbit")
    mapping["ANM_REC_W_MATCH"] = (("srecord", "D1"), "word")
    mapping["ANM_REC_W_CUT0"] = (("recword", "CUT0"), "value")
    for name, const in CONSTANTS.items():
        mapping[name] = (("const", const), "value")
    mapping["ANM_TABLE_ENTRY_MASK"] = (("const", "TABLE_ENTRY_BITS"), "ones")
    for name in objects:
        if name in mapping:
            continue
        if name.startswith("ANM_REG_"):
            rest = name[len("ANM_REG_"):]
            for kind, names in BLOCK_NAMES.items():
                if rest.startswith(kind + "_") and rest[len(kind) + 1:] in names:
                    mapping[name] = (("blockreg", kind, names[rest[len(kind) + 1:]]), "value")
            if name not in mapping:
                mapping[name] = (("reg", rest), "value")
        for prefix, group in CODES.items():
            if name.startswith(prefix):
                mapping[name] = (("code", group, name[len(prefix):]), "value")
        if name.startswith("ANM_CM_") and name[7:] in CMODES:
            mapping[name] = (("code", "CMODE", name[7:]), "value")
        if name.startswith("ANM_IF_") and name[7:] in IMODES:
            mapping[name] = (("code", "IMODE", name[7:]), "value")
        if name.startswith("ANM_ERR_SRC_") and name[12:] in SOURCES:
            mapping[name] = (("code", "SOURCE", SOURCES[name[12:]]), "value")
    return mapping


# The C side

def header_names(path):
    objects, functions, guard = [], [], None
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*#\s*ifndef\s+(\w+)", line)
        if match and guard is None:
            guard = match.group(1)
        match = re.match(r"\s*#\s*define\s+(\w+)(\(?)", line)
        if match and match.group(1) != guard:
            (functions if match.group(2) else objects).append(match.group(1))
    return objects, functions


def c_program(header, objects, probes):
    lines = ["#include <stdio.h>", "#include \"%s\"" % header,
             "#include \"%s\"" % header, "", "int main(void)", "{"]
    line = "    printf(\"%%s %%lld\\n\", \"%s\", (long long)(%s));"
    for name in objects:
        lines.append(line % (name, name))
    for label, expression in probes:
        lines.append(line % (label, expression))
    lines += ["    return 0;", "}", ""]
    return "\n".join(lines)


def run_c(header, objects, probes, work, compiler):
    work.mkdir(parents=True, exist_ok=True)
    source = work / "header_values.c"
    binary = work / "header_values"
    source.write_text(c_program(os.path.abspath(header), objects, probes))
    command = [compiler] + CFLAGS + ["-o", str(binary), str(source)]
    built = subprocess.run(command, capture_output=True, text=True)
    if built.returncode:
        raise SpecError("the header does not compile:\n%s%s" % (built.stdout, built.stderr))
    ran = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in ran.stdout.splitlines():
        label, value = line.rsplit(" ", 1)
        values[label] = int(value)
    return values


# Comparing

def expected(form, item):
    if form == "value":
        return item
    if form == "ones":
        return (1 << item) - 1
    if form in ("shift", "recshift"):
        return item[-2]
    if form in ("mask", "recmask"):
        lsb, width = item[-2:]
        return None if width is None else ((1 << width) - 1) << lsb
    if form in ("bit", "recbit"):
        lsb, width = item[-2:]
        return 1 << lsb if width in (1, None) else ("a %d-bit field" % width)
    if form == "word":
        return item[0]
    raise ValueError(form)


def from_defs(defs, key, stem, form):
    """The defines' view of key, in the spec's terms, or None."""
    name, kind = DEFS_ALIASES.get(key, (stem, None))
    if name not in defs:
        return None
    shape, value = defs[name]
    if kind == "width":
        return (0, value)
    if key[0] == "field":
        return value if shape == "span" else (value, 1)
    if key[0] in ("record", "srecord"):
        lsb, width = value if shape == "span" else (value, 1)
        return (lsb // WORD_BITS, lsb % WORD_BITS, width)
    if key[0] in ("reg", "blockreg", "const", "code") and shape == "value":
        return value
    return None


def defs_stem(name, form):
    for suffix in ("_SHIFT", "_MASK"):
        if name.endswith(suffix) and form in ("shift", "mask", "recshift", "recmask"):
            return name[:-len(suffix)]
    return name


def check(args):
    spec = read_spec(args.spec)
    model = read_model()
    defs = read_defs(args.defs)
    objects, functions = header_names(args.header)
    mapping = map_header(set(objects))
    failures = []
    checked = set()
    comparisons = 0

    # Probes of the function-like macros and of the field macros
    probes = []
    count = spec[("const", "CHMASK_COUNT")]
    for word in range(count):
        probes.append(("ANM_REG_CHMASK(%d)" % word, "ANM_REG_CHMASK(%d)" % word))
    for kind, names in BLOCK_NAMES.items():
        for look in range(spec[("const", "MAX_LOOKS")]):
            for short in names:
                probes.append(("ANM_REG_%s(%d,%s)" % (kind, look, short),
                               "ANM_REG_%s(%d, ANM_REG_%s_%s)" % (kind, look, kind, short)))
    for look in range(spec[("const", "MAX_LOOKS")]):
        probes.append(("ANM_REC_W_CUT(%d)" % look, "ANM_REC_W_CUT(%d)" % look))
    for channel in range(spec[("const", "CHANNELS")]):
        probes.append(("ANM_CHMASK_WORD(%d)" % channel, "ANM_CHMASK_WORD(%d)" % channel))
        probes.append(("ANM_CHMASK_BIT(%d)" % channel, "ANM_CHMASK_BIT(%d)" % channel))
    rows = [0, 1, 2, spec[("const", "MAX_DOPPLER")] - 1]
    for d in rows:
        probes.append(("ANM_MAP_ROW_OFFSET(%d)" % d, "ANM_MAP_ROW_OFFSET(%d)" % d))
    slots = [0, 1, spec[("const", "MAX_CAP")] - 1]
    for j in slots:
        probes.append(("ANM_RECORD_OFFSET(%d)" % j, "ANM_RECORD_OFFSET(%d)" % j))
    snapshots = [(0, 1, 0), (1, 1, 0), (5, 3, 2), (4095, 4, 3)]
    for j, looks, look in snapshots:
        label = "ANM_SNAPSHOT_OFFSET(%d,%d,%d)" % (j, looks, look)
        probes.append((label, "ANM_SNAPSHOT_OFFSET(%d, %d, %d)" % (j, looks, look)))
    cells = [(0, 0), (0, 1), (1, 0), (255, 511)]
    for d, r in cells:
        probes.append(("ANM_CM_WORD_OFFSET(%d,%d)" % (d, r),
                       "ANM_CM_WORD_OFFSET(%d, %d)" % (d, r)))
    mask_columns = [(0, 0), (0, 7), (1, 8), (2, 100), (3, spec[("const", "MAX_RANGE")] - 1)]
    for look, r in mask_columns:
        probes.append(("ANM_MASK_LOOK_OFFSET(%d)" % look, "ANM_MASK_LOOK_OFFSET(%d)" % look))
        probes.append(("ANM_MASK_BYTE(%d)" % r, "ANM_MASK_BYTE(%d)" % r))
        probes.append(("ANM_MASK_BIT(%d)" % r, "ANM_MASK_BIT(%d)" % r))
    if "ANM_REG_JOB_RHO" in functions:
        for look in range(1, 4):
            probes.append(("ANM_REG_JOB_RHO(%d)" % look, "ANM_REG_JOB_RHO(%d)" % look))
    for name in MATCH_FUNCTIONS:
        if name in functions:
            for look in range(1, am.MAX_LOOKS):
                probes.append(("%s(%d)" % (name, look), "%s(%d)" % (name, look)))
    pairs = sorted(n[:-6] for n in objects if n.endswith("_SHIFT") and n[:-6] + "_MASK" in objects)
    for stem in pairs:
        probes.append(("GET:" + stem, "ANM_FIELD_GET(0xFFFFFFFFu, %s)" % stem))
        probes.append(("PREP:" + stem, "ANM_FIELD_PREP(0xFFFFFFFFu, %s)" % stem))
    values = run_c(args.header, objects, probes, Path(args.work), args.cc)

    def compare(name, actual, wanted, source, where):
        nonlocal comparisons
        comparisons += 1
        if actual != wanted:
            failures.append("%s = %s, %s gives %s (%s)" % (name, fmt(actual), source,
                                                           fmt(wanted), where))

    # Object-like names
    for name in objects:
        if name not in mapping:
            failures.append("%s: no specification item to check it against" % name)
            continue
        key, form = mapping[name]
        checked.add(key)
        sources = 0
        for label, table in (("the specification", spec), ("the model", model)):
            if key in table:
                wanted = expected(form, table[key])
                if wanted is None:
                    continue
                compare(name, values[name], wanted, label, describe(key, spec.section))
                sources += 1
        if not sources:
            failures.append("%s: neither the specification nor the model gives %s"
                            % (name, describe(key, spec.section)))
        stem = defs_stem(name, form)
        defined = from_defs(defs, key, stem, form)
        if defined is not None:
            compare(name, values[name], expected(form, defined), "rtl/anm_defs.vh", stem)

    # Record fields sit in the word their group names
    for stem, field, word in RECORD + STAGGER_RECORD:
        key = ("srecord" if (stem, field, word) in STAGGER_RECORD else "record", field)
        if key in spec and word in values:
            compare("%s word (%s)" % (stem, word), values[word], spec[key][0],
                    "the specification", describe(key, spec.section))

    # Function-like names
    known = {"ANM_FIELD_GET", "ANM_FIELD_PREP", "ANM_REG_CHMASK", "ANM_REG_LOOK",
             "ANM_REG_CMAP", "ANM_REC_W_CUT", "ANM_CHMASK_WORD", "ANM_CHMASK_BIT",
             "ANM_MAP_ROW_OFFSET", "ANM_RECORD_OFFSET", "ANM_SNAPSHOT_OFFSET",
             "ANM_CM_WORD_OFFSET", "ANM_MASK_LOOK_OFFSET", "ANM_MASK_BYTE", "ANM_MASK_BIT",
             "ANM_REG_JOB_RHO"} | set(MATCH_FUNCTIONS)
    for name in functions:
        if name not in known:
            failures.append("%s(): no specification item to check it against" % name)
    def against(label, spec_value, model_value, where):
        compare(label, values[label], spec_value, "the specification", where)
        if model_value is not None:
            compare(label, values[label], model_value, "the model", where)

    for word in range(count):
        key = ("reg", "CHMASK%d" % word)
        checked.add(key)
        against("ANM_REG_CHMASK(%d)" % word, spec[key], model[key],
                describe(key, spec.section))
    for kind, names in BLOCK_NAMES.items():
        for look in range(spec[("const", "MAX_LOOKS")]):
            for short, docname in names.items():
                key = ("reg", "%s%d.%s" % (kind, look, docname))
                checked.add(key)
                against("ANM_REG_%s(%d,%s)" % (kind, look, short), spec[key],
                        model[key], describe(key, spec.section))
    if "ANM_REG_JOB_RHO" in functions:
        for look in range(1, spec[("const", "JOB_RHO_COUNT")] + 1):
            key = ("reg", "JOB_RHO%d" % look)
            checked.add(key)
            against("ANM_REG_JOB_RHO(%d)" % look, spec[key], model[key],
                    describe(key, spec.section))
    for name, (field, form) in MATCH_FUNCTIONS.items():
        if name not in functions:
            continue
        for look in range(1, am.MAX_LOOKS):
            key = ("srecord", "%s%d" % (field, look))
            checked.add(key)
            label = "%s(%d)" % (name, look)
            compare(label, values[label], expected(form, spec[key]), "the specification",
                    describe(key, spec.section))
    for look in range(spec[("const", "MAX_LOOKS")]):
        key = ("recword", "CUT%d" % look)
        checked.add(key)
        against("ANM_REC_W_CUT(%d)" % look, spec[key], None, describe(key, spec.section))
    pitch = spec[("const", "CHMASK_BITS")]
    chmask_base = spec[("reg", "CHMASK0")]
    for channel in range(spec[("const", "CHANNELS")]):
        offset, mask = model[("chmask",)][channel]
        word = "ANM_CHMASK_WORD(%d)" % channel
        bit = "ANM_CHMASK_BIT(%d)" % channel
        compare(word, values[word], channel // pitch, "the specification", "CHMASK")
        compare(bit, values[bit], 1 << channel % pitch, "the specification", "CHMASK")
        compare(word, chmask_base + 4 * values[word], offset, "the model", "CHMASK")
        compare(bit, values[bit], mask, "the model", "CHMASK")
    for d in rows:
        against("ANM_MAP_ROW_OFFSET(%d)" % d, spec[("const", "MAP_PITCH")] * d,
                model[("map_row",)](d), "Power map")
    for j in slots:
        against("ANM_RECORD_OFFSET(%d)" % j, spec[("const", "RECORD_BYTES")] * j,
                model[("const", "RECORD_BYTES")] * j, "Record")
    for j, looks, look in snapshots:
        place = j * looks + look
        against("ANM_SNAPSHOT_OFFSET(%d,%d,%d)" % (j, looks, look),
                spec[("const", "SNAP_BYTES")] * place, model[("const", "SNAP_BYTES")] * place,
                "Snapshot")
    for d, r in cells:
        label = "ANM_CM_WORD_OFFSET(%d,%d)" % (d, r)
        wanted = spec[("const", "CM_PITCH")] * d + spec[("const", "CM_WORD_BYTES")] * r
        compare(label, values[label], wanted, "the specification", "Clutter map layout")
        compare(label, values[label], model[("cm_word",)](d, r), "the model", "Clutter map layout")
    per_byte = spec[("const", "MASK_BITS_A_BYTE")]
    for look, r in mask_columns:
        offset = "ANM_MASK_LOOK_OFFSET(%d)" % look
        byte = "ANM_MASK_BYTE(%d)" % r
        bit = "ANM_MASK_BIT(%d)" % r
        compare(offset, values[offset], spec[("const", "MASK_LOOK_PITCH")] * look,
                "the specification", "Blanking mask")
        compare(byte, values[byte], r // per_byte, "the specification", "Blanking mask")
        compare(bit, values[bit], 1 << r % per_byte, "the specification", "Blanking mask")
        where, value = model[("mask_bit",)](look, r)
        compare(offset + " + " + byte, values[offset] + values[byte], where, "the model",
                "Blanking mask")
        compare(bit, values[bit], value, "the model", "Blanking mask")
    for stem in pairs:
        key, form = mapping.get(stem + "_MASK", (None, None))
        if key not in spec:
            continue
        lsb, width = spec[key][-2:]
        compare("ANM_FIELD_GET(~0, %s)" % stem, values["GET:" + stem], (1 << width) - 1,
                "the specification", describe(key, spec.section))
        compare("ANM_FIELD_PREP(~0, %s)" % stem, values["PREP:" + stem],
                ((1 << width) - 1) << lsb, "the specification", describe(key, spec.section))

    # Records the model packs, decoded with the header
    job, records = model_records()
    try:
        found, decoded = record_checks(values, job, records)
    except KeyError as error:
        found, decoded = ["cannot decode a record without %s" % error], 0
    failures += found
    comparisons += decoded
    try:
        found, decoded = stagger_record_checks(values, *model_stagger_records())
    except KeyError as error:
        found, decoded = ["cannot decode a stagger record without %s" % error], 0
    failures += found
    comparisons += decoded

    # Everything the specification names must be in the header
    for key in sorted(spec, key=str):
        if key[0] not in ("reg", "blockreg", "field", "record", "srecord", "recword", "code"):
            continue
        if key in checked:
            continue
        if key[0] == "reg" and re.fullmatch(r"(LOOK|CMAP)\d+\..*", key[1]):
            continue
        whole = key[0] in ("field", "record") and spec[key][-2:] == (0, WORD_BITS)
        if whole and (key[0] == "record" or ("reg", key[1]) in checked
                      or ("blockreg", "LOOK", key[1]) in checked):
            continue
        # A 40-bit base is written as its LO and HI registers
        halves = [("reg", "%s_%s" % (key[1], half)) for half in ("LO", "HI")]
        if key[0] == "field" and all(half in checked for half in halves):
            continue
        if key == ("field", "IRQ", "ALL"):
            continue
        failures.append("the header lacks %s" % describe(key, spec.section))

    print("header: %d object-like and %d function-like names, %d comparisons"
          % (len(objects), len(functions), comparisons))
    for failure in failures:
        print("FAIL " + failure)
    if failures:
        print("%d failures" % len(failures))
        return 1
    print("header matches the specification, the model and the RTL defines")
    return 0


def describe(key, sections):
    if key[0] == "reg":
        text = "register %s offset" % key[1]
    elif key[0] == "blockreg":
        text = "%s block register %s offset" % (key[1], key[2])
    elif key[0] == "field":
        text = "field %s.%s" % (key[1], key[2])
    elif key[0] == "record":
        text = "record field %s" % key[1]
    elif key[0] == "srecord":
        text = "stagger record field %s" % key[1]
    elif key[0] == "recword":
        text = "record word %s" % key[1]
    elif key[0] == "code":
        text = "%s code %s" % (key[1], key[2])
    else:
        text = key[-1]
    if key in sections:
        text += ", section %s" % sections[key]
    return text


def fmt(value):
    if isinstance(value, int) and value > 9:
        return "%d (%#x)" % (value, value)
    return str(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default=str(ROOT / "sw" / "anm_cfar_regs.h"))
    parser.add_argument("--spec", default=str(ROOT / "doc" / "interface.rst"))
    parser.add_argument("--defs", default=str(ROOT / "rtl" / "anm_defs.vh"))
    parser.add_argument("--work", default="build/header")
    parser.add_argument("--cc", default=os.environ.get("CC", "gcc"))
    args = parser.parse_args()
    try:
        return check(args)
    except (SpecError, OSError, subprocess.CalledProcessError) as error:
        print("FAIL %s" % error)
        return 1


if __name__ == "__main__":
    sys.exit(main())
