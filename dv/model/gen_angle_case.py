#!/usr/bin/env python3
"""Build one angle top-level case: mem.hex, apb.txt and expect.txt."""

import argparse
import copy
import json
import math
import os
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_model as cfar  # noqa: E402
import anm_angle_model as am  # noqa: E402
import angle_scene  # noqa: E402

# Registers
REG = {"ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_EN": 0x00C, "IRQ_STATUS": 0x010,
       "WATCHDOG": 0x014, "ERR_INFO": 0x018, "ERR_ADDR_LO": 0x01C, "ERR_ADDR_HI": 0x020,
       "OUTSTANDING": 0x024, "RESULT_TAG": 0x028, "RESULT_STATUS": 0x02C,
       "RESULT_RECORDS": 0x030, "TABLE_ADDR": 0x038, "TABLE_DATA": 0x03C, "CFG_ERR": 0x040,
       "JOB_CTRL": 0x100, "JOB_GRID": 0x104, "JOB_COMP": 0x108, "JOB_SCALE": 0x10C,
       "JOB_THRESH": 0x110, "JOB_TAG": 0x114, "JOB_RHO1": 0x118, "JOB_RHO2": 0x11C,
       "JOB_RHO3": 0x120, "REC_BASE_LO": 0x128, "REC_BASE_HI": 0x12C, "SNAP_BASE_LO": 0x130,
       "SNAP_BASE_HI": 0x134, "ANG_BASE_LO": 0x138, "ANG_BASE_HI": 0x13C}
ID_VALUE = 0x414E4701
CTRL_PUSH, CTRL_ABORT, CTRL_RESUME, CTRL_POP = 1, 2, 4, 8
IRQ_JOB_END, IRQ_ERROR, IRQ_TIMEOUT = 1, 2, 4
CODES = {"DONE": 1, "CONFIG": 2, "BUS": 3, "TIMEOUT": 4, "ABORTED": 5}
RESPS = {"EXOKAY": 1, "SLVERR": 2, "DECERR": 3}
SOURCES = {"record": 0, "snapshot": 1, "write": 3}
STATUS_VALID = 1 << 31
TABLE_KIND_COEF = 1 << 12
TABLE_BANK = 1 << 13

CHANNELS = 192
COEFS = 768
SNAP_BYTES = 768
RECORD_BYTES = 32
PAGE = 4096

# Config check length and the job-end bounds of the specification
T_CHK = am.T_CHK

# The testbench counts from the edge that completes the PUSH write to the
# edge at which it sees irq high. A job that starts in the first cycle after
# that edge and ends in its cycle T then shows T + 2: the result is added at
# the edge that ends cycle T, and the irq flop follows one edge later.
IRQ_OFFSET = 2
CONFIG_SLACK = 8
PUSH_SLACK = 16

# Every job gets a region of its own: CFAR records, snapshots, angle records
JOB_REGION = 1 << 32
REC_OFFSET = 0x0100_0000
SNAP_OFFSET = 0x0200_0000
ANG_OFFSET = 0x0800_0000

ARRAY = angle_scene.VirtualArray()

DEFAULT_AXI = {"rd_lat": 40, "wr_lat": 12, "r_stall": 10, "ar_stall": 5, "aw_stall": 5,
               "w_stall": 5, "b_stall": 5}


def hex_beat(data):
    return bytes(reversed(data)).hex().upper()


def field(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


# Script

class Script:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)

    def write(self, reg, value, error=False):
        addr = REG[reg] if isinstance(reg, str) else reg
        self.add("%s %04X %08X" % ("WE" if error else "W", addr, value & 0xFFFFFFFF))

    def read(self, reg, value, mask=0xFFFFFFFF):
        addr = REG[reg] if isinstance(reg, str) else reg
        self.add("R %04X %08X %08X" % (addr, value & mask, mask))

    def read_error(self, reg):
        addr = REG[reg] if isinstance(reg, str) else reg
        self.add("RE %04X" % addr)

    def poll(self, reg, value, mask, timeout):
        self.add("POLL %04X %08X %08X %d" % (REG[reg], value, mask, timeout))


# Banks

def bank_tables(spec, rng):
    """TableBank from a bank entry of a case: the channel layout on a grid
    and the coefficients of four looks. The scene's phase errors, when the
    entry asks for them, are kept for the snapshots of the bank's jobs."""
    na, ne = spec.get("grid", [16, 1])
    layout = spec.get("layout", "array")
    coef = spec.get("coef", "uniform")
    errors = None
    if spec.get("phase_errors"):
        errors = rng.normal(0.0, spec["phase_errors"], (4, CHANNELS))
    if layout == "array":
        bank = angle_scene.make_bank(ARRAY, na, ne, kind=coef if coef in ("uniform", "hann")
                                     else "uniform", errors=errors,
                                     gain=spec.get("gain", 32767))
    else:
        bank = am.TableBank()
        if layout == "summed":
            apos, epos = spec.get("position", [3, 0])
            bank.chan = [am.chan_word(apos, epos, c % 12, 1) for c in range(CHANNELS)]
        elif layout == "disabled":
            bank.chan = [am.chan_word(c % na, 0, c % 12, 0) for c in range(CHANNELS)]
        elif layout == "random":
            bank.chan = [am.chan_word(int(rng.integers(na)), int(rng.integers(ne)),
                                      int(rng.integers(spec.get("slots", 12))),
                                      int(rng.random() < 0.9)) for c in range(CHANNELS)]
        else:
            raise SystemExit("unknown bank layout %s" % layout)
    if coef == "full":
        bank.coef = [am.coef_word(int(rng.integers(-32768, 32768)),
                                  int(rng.integers(-32768, 32768))) for _ in range(COEFS)]
    elif coef == "random_phase":
        gain = spec.get("gain", 29000)
        bank.coef = [am.coef_word(int(round(gain * math.cos(a))), int(round(gain * math.sin(a))))
                     for a in rng.uniform(-math.pi, math.pi, COEFS)]
    elif coef not in ("uniform", "hann"):
        raise SystemExit("unknown coefficient kind %s" % coef)
    chan = list(bank.chan)
    for poke in spec.get("poke", []):
        old = chan[poke["channel"]]
        chan[poke["channel"]] = am.chan_word(poke.get("apos", field(old, 0, 7)),
                                             poke.get("epos", field(old, 8, 3)),
                                             poke.get("slot", field(old, 16, 4)),
                                             poke.get("en", old >> 31))
    bank.chan = chan
    bank.errors = errors
    return bank


def load_bank(script, index, bank, error=False):
    """TABLE_ADDR, then every channel entry and coefficient of the bank."""
    base = TABLE_BANK if index else 0
    script.write("TABLE_ADDR", base)
    for word in bank.chan:
        script.write("TABLE_DATA", word, error)
    script.write("TABLE_ADDR", base | TABLE_KIND_COEF)
    for word in bank.coef:
        script.write("TABLE_DATA", word, error)


def check_bank(script, index, bank, picks):
    """Read back a few entries of a bank that no job holds."""
    base = TABLE_BANK if index else 0
    for kind, entry in picks:
        words = bank.coef if kind else bank.chan
        script.write("TABLE_ADDR", base | (TABLE_KIND_COEF if kind else 0) | entry)
        script.read("TABLE_DATA", words[entry])
        script.read("TABLE_ADDR", base | (TABLE_KIND_COEF if kind else 0)
                    | ((entry + 1) % (COEFS if kind else CHANNELS)))


# Jobs

JOB_KEYS = ("name", "targets", "records", "noise", "end", "region", "expect", "scene_slots",
            "scene_dsize", "na", "ne", "expect_count")


class Job:
    """One job of a case: its staging fields, memory and expected result."""

    def __init__(self, index, spec, case_rng):
        self.spec = spec
        self.name = spec.get("name", "job%d" % index)
        fields = {k: v for k, v in spec.items() if k not in JOB_KEYS}
        fields.setdefault("comp", 0)
        if "na" in spec:
            fields.setdefault("na_log2", int(math.log2(spec["na"])))
        if "ne" in spec:
            fields.setdefault("ne_log2", int(math.log2(spec["ne"])))
        fields.setdefault("count", 4)
        fields.setdefault("looks", 1)
        fields.setdefault("mask", (1 << fields["looks"]) - 1)
        fields.setdefault("na_log2", 4)
        fields.setdefault("ne_log2", 0)
        fields.setdefault("tag", 0x200 + index)
        fields.setdefault("thr", 0x0800)
        if fields.get("comp"):
            fields.setdefault("slots", 12)
            fields.setdefault("dsize", 256)
            if fields["slots"] and fields["dsize"]:
                fields.setdefault("scale", am.scale_for(fields["slots"], fields["dsize"])
                                  & 0xFFFFFFFF)
            if "rho" not in spec:
                for look in range(1, 4):
                    fields.setdefault("rho%d" % look, 1 << 16)
        rho = spec.get("rho")
        if rho is not None:
            for look, value in enumerate(rho[:3], start=1):
                fields["rho%d" % look] = rho_field(value) if isinstance(value, float) else value
            fields.pop("rho", None)
        region = spec.get("region", index + 1) * JOB_REGION
        fields.setdefault("rbase", region + REC_OFFSET)
        fields.setdefault("sbase", region + SNAP_OFFSET)
        fields.setdefault("abase", region + ANG_OFFSET)
        self.job = am.AngleJob(**fields)
        self.rng = np.random.default_rng(case_rng.integers(1 << 62))
        self.end = spec.get("end", None)
        self.result = None
        self.error = None

    @property
    def count(self):
        return self.job.count

    def ratios(self):
        return [1.0] + [getattr(self.job, "rho%d" % l) / 65536.0 for l in range(1, 4)]

    def fill_memory(self, mem, banks):
        """CFAR records and the snapshots of every look of every record.
        Records beyond the largest legal count are not built."""
        job = self.job
        if (job.rbase | job.sbase | job.abase) % RECORD_BYTES or self.end == "CONFIG":
            return
        records = min(job.count, 4096)
        looks = min(max(job.looks, 1), 4)
        bank = banks[job.bank & 1]
        na = 1 << min(job.na_log2, 7)
        ne = 1 << min(job.ne_log2, 3)
        rows = self.spec.get("records", [])
        for j in range(records):
            row = rows[j % len(rows)] if rows else {}
            targets = row.get("targets", self.spec.get("targets", []))
            first = targets[0] if targets else {}
            d = row.get("d", first.get("d", int(self.rng.integers(0, 256))))
            doff = row.get("doff", first.get("doff", int(self.rng.integers(-2048, 2048))))
            fold = row.get("fold", first.get("fold", 0))
            # Without compensation a target's slot phase would stay in the
            # spectrum, so the scene holds it still whatever the record says
            still = {} if job.comp else {"d": 0, "doff": 0, "fold": 0}
            words = cfar_record_words(d, doff, fold, row, self.rng)
            mem.write(job.rbase + RECORD_BYTES * j, words_bytes(words))
            scene = [angle_scene.Target(
                fa=angle_scene.frequency_of_bin(t.get("az", 0.0), na),
                fe=angle_scene.frequency_of_bin(t.get("el", 0.0), ne),
                amplitude=t.get("amp", 1000.0), d=t.get("d", still.get("d", d)),
                doff=t.get("doff", still.get("doff", doff)),
                fold=t.get("fold", still.get("fold", fold)), phase=t.get("phase"))
                for t in targets]
            noise = row.get("noise", self.spec.get("noise", 8.0))
            errors = getattr(bank, "errors", None)
            for look in range(looks):
                samples = angle_scene.snapshot(
                    ARRAY, scene, look_ratio=self.ratios()[look],
                    slots=self.spec.get("scene_slots", job.slots or 12),
                    dsize=self.spec.get("scene_dsize", job.dsize or 256), noise=noise,
                    rng=self.rng, errors=None if errors is None else errors[look])
                address = job.sbase + SNAP_BYTES * (j * looks + look)
                data = np.asarray(samples, dtype="<i2").tobytes()
                mem.write(address, data)

    def run_model(self, mem, banks):
        self.result = am.run_angle_job(self.job, banks, mem)
        return self.result


def rho_field(ratio):
    return int(math.floor(ratio * 65536 + 0.5))


def words_bytes(words):
    return b"".join((w & 0xFFFFFFFF).to_bytes(4, "little") for w in words)


def cfar_record_words(d, doff, fold, row, rng):
    """The CFAR record beat: the fields the angle block reads, with random
    bits elsewhere so that the copied words are checked whole."""
    words = [int(rng.integers(0, 1 << 32)) for _ in range(8)]
    state = {"UNRESOLVED": 0, "RESOLVED": 1, "AMBIGUOUS": 2}.get(row.get("state", 1),
                                                              row.get("state", 1))
    words[0] = (words[0] & ~0xFFFF_0000) | (d & 0x1FF) << 16 \
        | (row.get("matched", 7) & 7) << 25 | (row.get("blank", 0) & 0xF) << 28
    words[1] = (words[1] & ~0xFC00_0000) | (state & 3) << 26 | (fold & 0xF) << 28
    words[2] = (words[2] & 0xFFFF) | (doff & 0xFFFF) << 16
    return words


# Reads of a job as beats, for checks placed on one burst

def pieces(addr, beats):
    """A run of beats cut at 4 KB, as (address, beats)."""
    out = []
    while beats:
        room = (PAGE - addr % PAGE) // 32
        take = min(room, beats)
        out.append((addr, take))
        addr += take * 32
        beats -= take
    return out


def model_records(job, result):
    """Expected angle records of a job, by index."""
    records = {}
    for address, data in result.records:
        index = (address - job.job.abase) // RECORD_BYTES
        records[index] = bytes(data)
    return records


# The case

class Case:
    def __init__(self, spec, out):
        self.spec = spec
        self.out = Path(out)
        self.rng = np.random.default_rng(spec.get("seed", 1))
        self.mem = cfar.Memory()
        self.script = Script()
        self.expect = []
        self.banks = [am.TableBank(), am.TableBank()]
        self.bank_specs = {}
        for entry in spec.get("banks", [{"bank": 0}]):
            self.bank_specs[entry.get("bank", 0)] = entry
            self.banks[entry.get("bank", 0)] = bank_tables(entry, self.rng)
        # A job's result depends on the bank contents when it runs, which the
        # steps may change; each job takes the bank as its steps last loaded it
        self.loaded = {0: None, 1: None}
        self.jobs = {}
        for index, job_spec in enumerate(spec.get("jobs", [])):
            job = Job(index, job_spec, self.rng)
            if job.name in self.jobs:
                raise SystemExit("two jobs named %s" % job.name)
            self.jobs[job.name] = job
        self.pushed = set()
        self.checked = set()
        self.maybe_cleared = set()

    # Steps

    def run(self):
        s = self.script
        s.add("# generated by dv/model/gen_angle_case.py from %s" % self.spec.get("file", "a draw"))
        axi = dict(DEFAULT_AXI)
        axi.update(self.spec.get("axi", {}))
        for key, value in axi.items():
            s.add("CFG %s %d" % (key, value))
        if "watchdog_cycles" in self.spec:
            s.add("CFG watchdog %d" % self.spec["watchdog_cycles"])
        for job in self.jobs.values():
            if not self.spec.get("memory_given"):
                job.fill_memory(self.mem, self.banks)
            s.add("JOB %s %X %X %X %X %d %d" % (job.name, job.job.tag, job.job.rbase,
                                               job.job.sbase, job.job.abase,
                                               min(job.count, 4096), min(job.job.looks, 4)))
        s.read("ID", ID_VALUE)
        s.write("IRQ_EN", self.spec.get("irq_en", 7))
        steps = self.spec.get("steps")
        if steps is None:
            steps = [{"op": "load", "bank": b} for b in sorted(self.bank_specs)]
            for name in self.jobs:
                steps += [{"op": "push", "job": name}, {"op": "wait", "job": name}]
        for step in steps:
            getattr(self, "step_" + step["op"])(step)
        unchecked = [name for name in self.pushed if name not in self.checked]
        if unchecked:
            raise SystemExit("jobs pushed but never waited for: %s" % ", ".join(unchecked))

    def job(self, step):
        name = step["job"]
        if name not in self.jobs:
            raise SystemExit("step names job %s, which the case does not have" % name)
        return self.jobs[name]

    def step_load(self, step):
        index = step.get("bank", 0)
        load_bank(self.script, index, self.banks[index], step.get("error", False))
        if not step.get("error", False):
            self.loaded[index] = copy.deepcopy(self.banks[index])
        if step.get("check"):
            check_bank(self.script, index, self.banks[index],
                       [(0, 0), (0, 191), (1, 5), (1, 767)])

    def step_reload(self, step):
        """New contents for a bank (a second layout), loaded at once."""
        index = step.get("bank", 0)
        self.banks[index] = bank_tables(step["spec"], self.rng)
        self.bank_specs[index] = step["spec"]
        self.step_load({"bank": index, "error": step.get("error", False)})

    def step_stage(self, step):
        job = self.job(step)
        for offset, value in job.job.regs():
            self.script.write(offset, value)

    def run_job_model(self, job):
        """The model run of a job on the banks as the steps loaded them."""
        if job.result is not None:
            return
        bank = self.loaded[job.job.bank & 1]
        if bank is None:
            bank = am.TableBank()
            bank.chan = [0] * CHANNELS
            bank.coef = [0] * COEFS
        banks = [self.loaded[0] or bank, self.loaded[1] or bank]
        banks[job.job.bank & 1] = bank
        job.run_model(self.mem, banks)

    def step_push(self, step):
        job = self.job(step)
        self.step_stage(step)
        self.run_job_model(job)
        ctrl = step.get("ctrl", CTRL_PUSH)
        if step.get("refused"):
            self.script.write("CTRL", ctrl, error=True)
            return
        self.script.add("JOBSTART %s" % job.name)
        self.script.write("CTRL", ctrl)
        self.pushed.add(job.name)
        if step.get("timer"):
            self.script.add("TIMER")

    def step_push_race(self, step):
        """PUSH repeated on a full queue while the running job ends."""
        job = self.job(step)
        self.step_stage(step)
        self.run_job_model(job)
        self.script.add("JOBSTART %s" % job.name)
        self.script.add("PUSHRACE %d" % step.get("tries", 200000))
        self.pushed.add(job.name)

    def step_race_table(self, step):
        """TABLE_DATA writes to the bank of the running job, repeated while it
        ends. Each writes the entry the bank already holds, so the contents
        stay as loaded."""
        index, entry = step.get("bank", 0), step.get("entry", 0)
        self.script.write("TABLE_ADDR", (TABLE_BANK if index else 0) | entry)
        self.script.add("RACE TDATA %d %08X" % (step.get("tries", 200000),
                                                self.banks[index].chan[entry]))

    def step_raw(self, step):
        for line in step["lines"]:
            self.script.add(line)

    def step_delay(self, step):
        self.script.add("DELAY %d" % step["cycles"])

    def step_wait_record(self, step):
        """Wait until the angle record write of a record has been issued."""
        job = self.job(step)
        addr = job.job.abase + RECORD_BYTES * step["record"]
        self.script.add("WAITADDR AW %010X %010X %d" % (addr, addr, step.get("timeout", 400000)))

    def step_wait_read(self, step):
        job = self.job(step)
        addr = job.job.rbase + RECORD_BYTES * step["record"]
        self.script.add("WAITADDR AR0 %010X %010X %d" % (addr, addr, step.get("timeout", 400000)))

    def step_error(self, step):
        """An error response on one burst of a job: the record read of record
        k, the first snapshot burst of look l of record k, or the angle record
        write of record k."""
        job = self.job(step)
        kind, k = step["kind"], step["record"]
        resp = RESPS[step.get("resp", "SLVERR")]
        if kind == "record":
            addr, channel = job.job.rbase + RECORD_BYTES * k, "R0"
        elif kind == "snapshot":
            look = step.get("look", 0)
            start = job.job.sbase + SNAP_BYTES * (k * job.job.looks + look)
            addr, channel = pieces(start, 24)[step.get("piece", 0)][0], "R1"
        elif kind == "write":
            addr, channel = job.job.abase + RECORD_BYTES * k, "B"
        else:
            raise SystemExit("unknown error kind %s" % kind)
        self.script.add("ERRAT %s %010X %010X %d 0 1" % (channel, addr, addr, resp))
        if not step.get("second"):
            job.error = {"kind": kind, "record": k, "resp": resp, "addr": addr}

    def step_watchdog(self, step):
        self.script.write("WATCHDOG", step["budget"])

    def step_abort(self, step):
        self.script.write("CTRL", step.get("ctrl", CTRL_ABORT), step.get("refused", False))

    def step_resume(self, step):
        self.script.write("CTRL", CTRL_RESUME)

    def step_reset(self, step):
        """Reset in mid-traffic, then an APB access in the first cycle after
        it. Every job in flight is forgotten, and the banks must be loaded
        again."""
        cycles = step.get("cycles", 4)
        self.script.add("RESETAPB %d R %04X %08X FFFFFFFF" % (cycles, REG["ID"], ID_VALUE))
        self.step_reset_checks(step)

    def step_reset_checks(self, step):
        """After a reset: jobs forgotten, registers at their reset values."""
        self.script.add("JOBFORGET")
        for name in list(self.pushed):
            if name not in self.checked:
                self.checked.add(name)
        for reg in ("STATUS", "IRQ_EN", "IRQ_STATUS", "WATCHDOG", "ERR_INFO", "RESULT_STATUS",
                    "RESULT_RECORDS", "RESULT_TAG", "CFG_ERR", "TABLE_ADDR", "JOB_CTRL",
                    "OUTSTANDING"):
            self.script.read(reg, 0)
        self.script.write("IRQ_EN", self.spec.get("irq_en", 7))
        self.loaded = {0: None, 1: None}

    def step_wait(self, step):
        """Wait for the job's result at the head of the result queue, check
        it, its records and its traffic, then pop it."""
        job = self.job(step)
        s = self.script
        result = job.result
        code = CODES[job.end] if job.end else result.code
        timeout = step.get("timeout", 2_000_000)
        if "limit" in step or step.get("bound") or step.get("config_window"):
            # Cycles from the PUSH to the interrupt
            s.add("WAITIRQ 1 %d" % timeout)
            if step.get("bound"):
                s.add("CYCLES %s %d %d" % (job.name, self.done_bound(job), job.count))
            elif step.get("config_window"):
                low = T_CHK + 3 + IRQ_OFFSET
                s.add("CYCLESIN %s %d %d" % (job.name, low, low + CONFIG_SLACK))
            else:
                s.add("CYCLES %s %d %d" % (job.name, step["limit"], job.count))
        low, high = self.count_range(job, code)
        self.check_expectations(job)
        if not step.get("result_taken"):
            s.poll("RESULT_STATUS", STATUS_VALID, STATUS_VALID, timeout)
        else:
            # A POP that met the result's arrival removed it already
            s.add("JOBRECS %s %d %d" % (job.name, code, low))
            self.checked.add(job.name)
            return
        s.add("JOBCHECK %s %d %d %d" % (job.name, code, low, high))
        s.read("CFG_ERR", result.cfg_err if code == CODES["CONFIG"] else 0)
        if code == CODES["BUS"] and job.error:
            error = job.error
            info = 1 | error["resp"] << 1 | SOURCES[error["kind"]] << 4
            s.read("ERR_INFO", info, 0x77)
            s.read("ERR_ADDR_LO", error["addr"] & 0xFFFFFFFF)
            s.read("ERR_ADDR_HI", error["addr"] >> 32)
        elif code in (CODES["DONE"], CODES["CONFIG"]) and not step.get("any_error"):
            s.read("ERR_INFO", 0)
        irq = IRQ_JOB_END
        if code in (CODES["CONFIG"], CODES["BUS"]):
            irq |= IRQ_ERROR
        if code == CODES["TIMEOUT"]:
            irq |= IRQ_TIMEOUT
        # Another job in flight may end at any time, and a W1C of an earlier
        # wait may have cleared this job's JOB_END
        others = self.pushed - self.checked - {job.name}
        alone = not others and not step.get("others_pending")
        if alone and not step.get("irq_cleared") and job.name not in self.maybe_cleared:
            s.read("IRQ_STATUS", irq)
        halted = code in (CODES["CONFIG"], CODES["BUS"], CODES["TIMEOUT"])
        if alone:
            s.read("STATUS", 0x2 if halted else 0, 0x0F)
            s.read("OUTSTANDING", 0)
        self.maybe_cleared = set(others)
        s.write("CTRL", CTRL_POP)
        s.write("IRQ_STATUS", 7)
        if halted and step.get("resume", True):
            s.write("CTRL", CTRL_RESUME)
        if code == CODES["CONFIG"]:
            s.add("NOTRAFFIC %s" % job.name)
        self.checked.add(job.name)

    def step_dropped(self, step):
        """A queued job that an ABORT removed: it never runs."""
        job = self.job(step)
        self.script.add("NOTRAFFIC %s" % job.name)
        self.script.add("JOBDROP %s" % job.name)
        self.checked.add(job.name)

    def done_bound(self, job):
        """T_done of the specification for a job that nothing stops, from the
        PUSH to the interrupt. R and W are the set latencies plus the cycles
        the memory model takes to offer a beat, and PUSH_SLACK covers the
        PUSH write and the interrupt flop."""
        axi = dict(DEFAULT_AXI)
        axi.update(self.spec.get("axi", {}))
        if any(axi[key] for key in ("r_stall", "ar_stall", "aw_stall", "w_stall", "b_stall")):
            raise SystemExit("the T_done bound is only checked without stalls")
        looks = bin(job.job.mask & ((1 << job.job.looks) - 1)).count("1")
        read, write = axi["rd_lat"] + 2, axi["wr_lat"] + 2
        return am.t_done(job.count, looks, job.job.na, job.job.ne, read, write) + PUSH_SLACK

    def check_expectations(self, job):
        """What a case claims to exercise, checked on the model's records, so
        that a scene that misses its point fails at generation."""
        claims = job.spec.get("expect", {})
        if not claims or job.result is None:
            return
        fields = [am.decode_angle_record(data) for _, data in sorted(job.result.records)]
        problems = []
        for j in claims.get("valid2", []):
            if not fields[j]["valid2"]:
                problems.append("record %d has no second peak" % j)
        for j in claims.get("no_valid2", []):
            if fields[j]["valid2"] or not fields[j]["valid1"]:
                problems.append("record %d has a second peak" % j)
        for j in claims.get("empty", []):
            if not fields[j]["empty"]:
                problems.append("record %d is not empty" % j)
        for j, looks in claims.get("looks", {}).items():
            if fields[int(j)]["looks"] != looks:
                problems.append("record %s uses looks %X" % (j, fields[int(j)]["looks"]))
        na, ne = job.job.na, job.job.ne
        for j, (az, el) in claims.get("peak1", {}).items():
            peak = fields[int(j)]["peak1"]
            if min((peak["az"] - az) % na, (az - peak["az"]) % na) > 1 or \
                    min((peak["el"] - el) % ne, (el - peak["el"]) % ne) > 1:
                problems.append("record %s peaks at %d, %d" % (j, peak["az"], peak["el"]))
        if problems:
            raise SystemExit("job %s: %s" % (job.name, "; ".join(problems)))

    def count_range(self, job, code):
        count = min(job.count, 4096)
        if code == CODES["DONE"]:
            if job.result.code != CODES["DONE"]:
                raise SystemExit("job %s: the model ends it %d, not DONE" % (job.name,
                                                                             job.result.code))
            return count, count
        if code == CODES["CONFIG"]:
            if job.result.code != CODES["CONFIG"]:
                raise SystemExit("job %s: the model passes its config check" % job.name)
            return 0, 0
        if "expect_count" in job.spec:
            low, high = job.spec["expect_count"]
            return low, high
        error = job.error
        if code == CODES["BUS"] and error:
            if error["kind"] == "write":
                return error["record"], error["record"]
            return 0, error["record"]
        return 0, count

    # Output

    def write(self):
        self.out.mkdir(parents=True, exist_ok=True)
        with open(self.out / "mem.hex", "w") as f:
            f.write("# generated by dv/model/gen_angle_case.py\n")
            for addr in sorted(self.mem.beats):
                f.write("%010X %s\n" % (addr, hex_beat(self.mem.beats[addr])))
        with open(self.out / "expect.txt", "w") as f:
            f.write("# generated by dv/model/gen_angle_case.py\n")
            for job in self.jobs.values():
                if job.result is None:
                    continue
                records = model_records(job, job.result)
                for index in sorted(records):
                    f.write("REC %s %d %s\n" % (job.name, index, hex_beat(records[index])))
        with open(self.out / "apb.txt", "w") as f:
            f.write("\n".join(self.script.lines) + "\n")


# Random jobs

GRIDS = [(na, ne) for na in (16, 32, 64, 128) for ne in (1, 2, 4, 8)]


def draw_case(seed):
    """A case of two to four random jobs with errors off: grid, looks, mask,
    compensation, stagger records and targets drawn from the seed. Each job
    loads its bank just before it is pushed."""
    rng = np.random.default_rng(1000 + seed)
    case = {"description": "random jobs, seed %d" % seed, "seed": seed, "jobs": [],
            "steps": []}
    for index in range(int(rng.integers(2, 5))):
        na, ne = GRIDS[int(rng.integers(len(GRIDS)))]
        looks = int(rng.integers(1, 5))
        comp = int(rng.random() < 0.5)
        stagger = int(rng.random() < 0.3)
        job = {"name": "r%d" % index, "bank": index % 2, "na": na, "ne": ne, "looks": looks,
               "mask": int(rng.integers(1, 1 << looks)), "comp": comp, "stagger": stagger,
               "thr": int(rng.integers(0, 1 << 16)), "noise": float(rng.uniform(1, 40)),
               "records": [], "end": "DONE"}
        if comp:
            # The array uses transmit slots 0 to 11
            job["slots"] = int(rng.choice([12, 16]))
            job["dsize"] = int(rng.choice([64, 128, 256]))
            job["rho"] = [float(rng.uniform(0.9, 1.2)) for _ in range(3)]
        for _ in range(int(rng.integers(2, 5))):
            targets = [{"az": float(rng.uniform(0, na)), "el": float(rng.uniform(0, ne)),
                        "amp": float(rng.uniform(200, 4000))}
                       for _ in range(int(rng.integers(1, 4)))]
            row = {"targets": targets, "d": int(rng.integers(0, job.get("dsize", 256))),
                   "doff": int(rng.integers(-2048, 2048)),
                   "blank": int(rng.integers(0, 16)) if rng.random() < 0.2 else 0}
            if stagger:
                row["state"] = int(rng.integers(0, 3))
                row["matched"] = int(rng.integers(0, 8))
                row["fold"] = int(rng.integers(-3, 4))
            job["records"].append(row)
        job["count"] = len(job["records"])
        bank = {"bank": job["bank"], "grid": [na, ne], "layout": "array",
                "coef": str(rng.choice(["uniform", "hann", "random_phase"]))}
        if rng.random() < 0.3:
            bank["phase_errors"] = 0.3
        case["jobs"].append(job)
        case["steps"] += [{"op": "reload", "bank": job["bank"], "spec": bank},
                          {"op": "push", "job": job["name"]}, {"op": "wait", "job": job["name"]}]
    return case


# The list of cases run from X

REQUIRED = re.compile(r"(reset|abort|watchdog|err_|meet_|cfg_)")


def sim_list(list_path, cases_dir, names):
    lines = Path(list_path).read_text().splitlines()
    problems = []
    if not lines or lines[0].split("\t")[:2] != ["case", "reason"]:
        problems.append("the first line must be 'case<TAB>reason'")
    rows = []
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split("\t")
        if len(parts) != 2 or not parts[1].strip():
            problems.append("line %d: want a case name and a reason" % number)
            continue
        rows.append(parts[0].strip())
    existing = {p.stem for p in Path(cases_dir).glob("*.json")}
    for name in rows:
        if name not in existing:
            problems.append("%s is listed but has no case file" % name)
    for name in sorted(existing):
        if REQUIRED.search(name) and name not in rows:
            problems.append("%s is a reset, abort, watchdog, error or requests-meet case and "
                            "must be listed" % name)
    for problem in problems:
        print("%s: %s" % (list_path, problem), file=sys.stderr)
    if problems:
        return 1
    if names:
        print("\n".join(rows))
    return 0


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        usage="%(prog)s CASE.json OUTDIR\n"
              "       %(prog)s --random SEED OUTDIR\n"
              "       %(prog)s --sim-list LIST --cases DIR [--names]")
    parser.add_argument("case", nargs="?", help="case file, or OUTDIR with --random")
    parser.add_argument("out", nargs="?", help="folder for the case files")
    parser.add_argument("--random", type=int, metavar="SEED", help="draw the case from a seed")
    parser.add_argument("--sim-list", metavar="LIST",
                        help="check the list of cases that CI runs in the simulator from X")
    parser.add_argument("--cases", metavar="DIR", help="folder of case files, with --sim-list")
    parser.add_argument("--names", action="store_true",
                        help="with --sim-list, print the listed names one a line")
    args = parser.parse_args()
    if args.sim_list:
        return sim_list(args.sim_list, args.cases, args.names)
    if args.random is not None:
        spec = draw_case(args.random)
        out = args.case
        Path(out).mkdir(parents=True, exist_ok=True)
        (Path(out) / "case.json").write_text(json.dumps(spec, indent=1) + "\n")
    else:
        spec = json.loads(Path(args.case).read_text())
        spec["file"] = Path(args.case).name
        out = args.out
    case = Case(spec, out)
    case.run()
    case.write()
    counts = {name: (len(job.result.records) if job.result else 0)
              for name, job in case.jobs.items()}
    print("case written to %s: %d beats, records %s" % (out, len(case.mem.beats), counts))
    return 0


if __name__ == "__main__":
    sys.exit(main())
