"""Virtual array, targets, CFAR records and snapshots for the angle block."""

import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import anm_angle_model as ang  # noqa: E402
from anm_model import Memory  # noqa: E402

TX_COUNT = 12
RX_COUNT = 16

# Element positions in half wavelengths (azimuth, elevation). Transmitters
# 0 to 8 step by half the receiver span, so neighbouring ones overlap on
# eight virtual positions; 9 to 11 are raised for elevation.
RX_POSITIONS = [(r, 0) for r in range(RX_COUNT)]
TX_POSITIONS = [(8 * t, 0) for t in range(9)] + [(0, 1), (4, 2), (8, 4)]


@dataclass
class VirtualArray:
    tx: list = field(default_factory=lambda: list(TX_POSITIONS))
    rx: list = field(default_factory=lambda: list(RX_POSITIONS))
    tx_slot: list = field(default_factory=lambda: list(range(TX_COUNT)))

    def channels(self):
        """Arrays az, el, slot of the 192 virtual channels, c = 16*tx + rx."""
        az = np.array([t[0] + r[0] for t in self.tx for r in self.rx], dtype=np.int64)
        el = np.array([t[1] + r[1] for t in self.tx for r in self.rx], dtype=np.int64)
        slot = np.array([s for s in self.tx_slot for _ in self.rx], dtype=np.int64)
        return az, el, slot

    def enabled(self, na, ne):
        az, el, _ = self.channels()
        return (az < na) & (el < ne)


def taper(kind, position, size):
    if kind == "uniform":
        return np.ones(len(position))
    if kind == "hann":
        return np.sin(math.pi * (position + 0.5) / size) ** 2
    raise ValueError("unknown taper %r" % kind)


def make_bank(array, na, ne, kind="uniform", errors=None, gain=32767):
    """Table bank for a grid: channels off the grid are disabled, overlapping
    channels share their position's weight, and the coefficient of look l
    and channel c undoes the phase errors[l][c] (radians) of the scene."""
    az, el, slot = array.channels()
    en = array.enabled(na, ne)
    bank = ang.TableBank()
    bank.chan = [ang.chan_word(int(az[c]) % 128, int(el[c]) % 8, int(slot[c]), int(en[c]))
                 for c in range(ang.CHANNELS)]
    share = np.zeros((8, 128))
    for c in np.nonzero(en)[0]:
        share[el[c], az[c]] += 1
    # Taper over the occupied aperture, not the whole grid
    span_az = int(az[en].max()) + 1 if en.any() else na
    span_el = int(el[en].max()) + 1 if en.any() else ne
    weight = taper(kind, az, span_az) * taper(kind, el, span_el)
    coef = []
    for look in range(ang.MAX_LOOKS):
        for c in range(ang.CHANNELS):
            value = gain * weight[c] / max(share[el[c] % 8, az[c] % 128], 1)
            if errors is not None:
                value = value * np.exp(-1j * errors[look][c])
            value = complex(value)
            cr = int(max(-32768, min(32767, round(value.real))))
            ci = int(max(-32768, min(32767, round(value.imag))))
            coef.append(ang.coef_word(cr, ci))
    bank.coef = coef
    return bank


@dataclass
class Target:
    """A point target: azimuth and elevation as spatial frequencies in cycles
    per element, amplitude per channel in LSBs, look-0 Doppler bin d with
    offset DOFF (2^-12 bin) and fold m."""
    fa: float = 0.0
    fe: float = 0.0
    amplitude: float = 1000.0
    d: int = 0
    doff: int = 0
    fold: int = 0
    phase: float = None


def frequency_of_bin(position, size):
    """Spatial frequency in [-0.5, 0.5) of a (fractional) bin on an axis of `size`."""
    value = position / size
    return value - math.floor(value + 0.5)


def bin_of_frequency(frequency, size):
    return int(math.floor(frequency * size + 0.5)) % size


def slot_step(target, look_ratio, slots, dsize):
    """Phase step between transmit slots in turns."""
    position = target.d + target.doff / 4096.0 + target.fold * dsize
    return position * look_ratio / (slots * dsize)


def snapshot(array, targets, look_ratio=1.0, slots=12, dsize=256, noise=0.0,
             rng=None, errors=None):
    """(192, 2) int16 samples I, Q of one look. look_ratio is rho of the look
    as a real number, errors the per-channel phase errors of the look."""
    rng = rng or np.random.default_rng()
    az, el, slot = array.channels()
    x = np.zeros(ang.CHANNELS, dtype=np.complex128)
    for target in targets:
        step = slot_step(target, look_ratio, slots, dsize)
        start = target.phase if target.phase is not None else rng.uniform(0, 2 * math.pi)
        turns = target.fa * az + target.fe * el + step * slot
        x += target.amplitude * np.exp(1j * (2 * math.pi * turns + start))
    if errors is not None:
        x *= np.exp(1j * np.asarray(errors))
    if noise:
        x += rng.normal(0, noise, ang.CHANNELS) + 1j * rng.normal(0, noise, ang.CHANNELS)
    samples = np.empty((ang.CHANNELS, 2), dtype=np.int16)
    samples[:, 0] = np.clip(np.floor(x.real + 0.5), -32768, 32767)
    samples[:, 1] = np.clip(np.floor(x.imag + 0.5), -32768, 32767)
    return samples


def cfar_words(d=0, doff=0, fold=0, matched=0, blank=0, state=0, range_index=0):
    """The eight words of a CFAR record with the fields the angle block reads."""
    words = [0] * 8
    words[0] = (range_index & 0x3FF) | (d & 0x1FF) << 16 | (matched & 7) << 25 \
        | (blank & 0xF) << 28
    words[1] = (state & 3) << 26 | (fold & 0xF) << 28
    words[2] = (doff & 0xFFFF) << 16
    return words


def write_record(mem, rbase, j, words):
    mem.write((rbase + ang.RECORD_BYTES * j) & ang.ADDR_MASK, ang.record_bytes(words))


def write_snapshot(mem, sbase, j, looks, look, samples):
    address = (sbase + ang.SNAP_BYTES * (j * looks + look)) & ang.ADDR_MASK
    data = np.asarray(samples, dtype="<i2").reshape(ang.CHANNELS, 2).tobytes()
    for offset in range(0, ang.SNAP_BYTES, ang.BEAT_BYTES):
        mem.write((address + offset) & ang.ADDR_MASK, data[offset:offset + ang.BEAT_BYTES])


def look_ratio(job, look):
    return job.rho(look) / 65536.0


def write_scene(mem, job, array, records, rng=None, errors=None):
    """Write the CFAR records and every look's snapshot of a job. Each entry
    of records is a dict with targets, noise and optionally the record fields
    blank, matched, state and range_index; d, DOFF and fold are taken from
    the first target unless given."""
    rng = rng or np.random.default_rng()
    for j, entry in enumerate(records):
        targets = entry.get("targets", [])
        first = targets[0] if targets else Target()
        words = cfar_words(d=entry.get("d", first.d), doff=entry.get("doff", first.doff),
                           fold=entry.get("fold", first.fold),
                           matched=entry.get("matched", 0), blank=entry.get("blank", 0),
                           state=entry.get("state", 0),
                           range_index=entry.get("range_index", j))
        write_record(mem, job.rbase, j, words)
        for look in range(job.looks):
            samples = snapshot(array, targets, look_ratio(job, look), job.slots or 1,
                               job.dsize or 1, entry.get("noise", 0.0), rng,
                               None if errors is None else errors[look])
            write_snapshot(mem, job.sbase, j, job.looks, look, samples)
    return mem


def new_memory():
    return Memory()
