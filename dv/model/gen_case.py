#!/usr/bin/env python3
# =============================================================================
# gen_case.py : testbench case files from a case definition
# =============================================================================

import argparse
import hashlib
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ptd_model import crc, encoder, job, ratematch  # noqa: E402
from ptd_model.decoder import resolve_windows  # noqa: E402
from ptd_model.qpp import qpp_coefficients, qpp_permutation  # noqa: E402

# =============================================================================
# Registers
# =============================================================================

REG_DEC_BASE_LO  = 0x020
REG_DEC_BASE_HI  = 0x024
REG_DEC_SIZE     = 0x028
REG_DEC_CTRL     = 0x02C
REG_DEC_PROD     = 0x030
REG_ENC_BASE_LO  = 0x040
REG_ENC_BASE_HI  = 0x044
REG_ENC_SIZE     = 0x048
REG_ENC_CTRL     = 0x04C
REG_ENC_PROD     = 0x050
REG_CPL_BASE_LO  = 0x060
REG_CPL_BASE_HI  = 0x064
REG_CPL_SIZE     = 0x068
REG_CPL_CONS     = 0x074
REG_IRQ_MASK     = 0x084
REG_COAL_COUNT   = 0x088
REG_COAL_TIMEOUT = 0x08C

RING_REGS = {
    job.RING_DEC: (REG_DEC_BASE_LO, REG_DEC_BASE_HI, REG_DEC_SIZE, REG_DEC_CTRL, REG_DEC_PROD),
    job.RING_ENC: (REG_ENC_BASE_LO, REG_ENC_BASE_HI, REG_ENC_SIZE, REG_ENC_CTRL, REG_ENC_PROD),
}

RESP_CODES = {"SLVERR": job.RESP_SLVERR, "DECERR": job.RESP_DECERR}
RESP_NAMES = {code: name for name, code in RESP_CODES.items()}

CRC24_POLY  = 0x864CFB
GUARD_BYTES = 64
SLOT_BITS   = 20
ADDR_LIMIT  = 1 << 40
LINE_BYTES  = 64

# =============================================================================
# Defaults
# =============================================================================

DECODE_DEFAULTS = dict(
    op=job.OP_DECODE, k=40, windows=0, memory=3, ilv_mode=0, poly_fb=0xD, poly_ff=0xB,
    harq_mode=0, soft_out=1, in_shift=0, dec_shift=0, k0=0, punct_mask=1, punct_period=1,
    half_limit=16, min_half=0, stab_en=0, crc_len=0, crc_poly=0, scale=12,
)

ENCODE_DEFAULTS = dict(
    op=job.OP_ENCODE, k=40, memory=3, ilv_mode=0, poly_fb=0xD, poly_ff=0xB,
    k0=0, punct_mask=1, punct_period=1,
)

CASE_DEFAULTS = dict(
    ebn0_db=1.5, llr_gain=4.0, dec_ring=4, enc_ring=2, cpl_ring=0,
    coal_count=1, coal_timeout=0, irq_mask=0xF,
    build=dict(job.FULL_BUILD),
)


def seed_of(text):
    return int.from_bytes(hashlib.sha256(str(text).encode()).digest()[:8], "little")


# =============================================================================
# Address allocation
# =============================================================================

class Allocator:
    """Random buffer placement, one slot per buffer below 2^40."""

    def __init__(self, rng, slot_bits=SLOT_BITS):
        self.rng = rng
        self.slot_bits = slot_bits
        self.slots = {0}

    def take(self, size, align=1):
        while True:
            slot = int(self.rng.integers(1, ADDR_LIMIT >> self.slot_bits))
            if slot not in self.slots:
                self.slots.add(slot)
                break
        room = (1 << self.slot_bits) - size - 4 * GUARD_BYTES
        if room <= 0:
            raise ValueError(f"a buffer of {size} bytes does not fit a 2^{self.slot_bits} region")
        offset = GUARD_BYTES + int(self.rng.integers(0, room))
        offset -= offset % align
        return (slot << self.slot_bits) + offset


# =============================================================================
# Case state
# =============================================================================

class Case:
    def __init__(self, definition):
        self.defn = {**CASE_DEFAULTS, **definition}
        self.name = self.defn["name"]
        self.seed = seed_of(self.defn.get("seed", self.name))
        self.rng = np.random.default_rng(self.seed)
        self.alloc = Allocator(self.rng, self.defn.get("region_log2", SLOT_BITS))
        self.build = {**job.FULL_BUILD, **{k: bool(v) for k, v in self.defn["build"].items()}}
        self.mem = job.Memory()
        self.undefined = job.Memory()
        self.preload = []
        self.checked = []
        self.harq_buffers = {}
        self.out_buffers = {}
        self.info_bits = {}
        self.packed = None

    # memory images
    def load(self, addr, data, checked=False):
        if isinstance(data, bytes):
            data = np.frombuffer(data, dtype=np.uint8)
        data = np.asarray(data, dtype=np.uint8)
        self.mem.write(addr, data)
        self.preload.append((addr, data))
        if checked:
            self.checked.append((addr, len(data)))

    def output_buffer(self, size, align=1):
        """Output buffer with guard bytes, all preloaded with noise."""
        addr = self.alloc.take(size, align)
        noise = self.rng.integers(0, 256, size + 2 * GUARD_BYTES, dtype=np.uint8)
        self.load(addr - GUARD_BYTES, noise, checked=True)
        return addr


# =============================================================================
# Stimulus
# =============================================================================

def channel_llrs(rng, tx, k, e, ebn0_db, gain):
    """8-bit LLRs of BPSK over AWGN: round(gain * 2 y / sigma^2)."""
    rate = k / e
    sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
    y = 1.0 - 2.0 * np.asarray(tx, dtype=np.float64) + sigma * rng.standard_normal(len(tx))
    return np.clip(np.round(gain * 2.0 * y / sigma ** 2), -128, 127).astype(np.int64)


def one_bank_table(k, windows):
    """Table that sends every window to the same bank, and sub-bank, at each step."""
    steps = k // windows
    group = steps // windows
    pi = np.empty(k, dtype=np.int64)
    for bank in range(windows):
        local = np.arange(bank * steps, (bank + 1) * steps)
        targets = np.concatenate([local[local % 2 == 0], local[local % 2 == 1]])
        for t in range(group):
            for w in range(windows):
                pi[w * steps + bank * group + t] = targets[t * windows + w]
    return pi


def bank_pools(k):
    """Even and odd addresses of each of eight banks of K/8 addresses, pairs kept whole."""
    edges = [2 * (b * k // 16) for b in range(9)]
    pools = []
    for lo, hi in zip(edges[:-1], edges[1:]):
        local = np.arange(lo, hi)
        pools.append((local[local % 2 == 0], local[local % 2 == 1]))
    return pools


def spread_table(k, windows, targets):
    """Step t of window w takes targets[t M + w], so all windows share each target run."""
    steps = k // windows
    pi = np.empty(k, dtype=np.int64)
    for w in range(windows):
        pi[w * steps:(w + 1) * steps] = targets[np.arange(steps) * windows + w]
    return pi


def bank_sweep_table(k, windows):
    """Every window on one bank and parity for as long as the bank lasts, then the next."""
    targets = np.concatenate([half for pool in bank_pools(k) for half in pool])
    return spread_table(k, windows, targets)


def bank_alternate_table(k, windows):
    """Steps alternate between two banks of opposite parity, bank b and bank b + 4."""
    pools = bank_pools(k)
    runs = []
    for b in range(4):
        for first, second in ((pools[b][0], pools[b + 4][1]), (pools[b + 4][0], pools[b][1])):
            count = min(len(first), len(second)) // windows * windows
            for start in range(0, count, windows):
                runs += [first[start:start + windows], second[start:start + windows]]
            runs += [first[count:], second[count:]]
    return spread_table(k, windows, np.concatenate(runs))


def swapped_identity_table(rng, k, windows):
    """Identity with a few swaps, at window edges and at random steps."""
    steps = k // windows
    pi = np.arange(k)
    picks = [0, k - 1, steps - 1, steps % k, k - steps] + [int(x) for x in rng.integers(0, k, 7)]
    for a, b in zip(picks[0::2], picks[1::2]):
        pi[[a, b]] = pi[[b, a]]
    return pi


def make_table(kind, rng, k, d):
    if kind == "qpp":
        return qpp_permutation(k, *qpp_coefficients(k))
    if kind == "random":
        return rng.permutation(k)
    if kind == "one_bank":
        return one_bank_table(k, resolve_windows(k, d.get("windows", 0)))
    if kind == "bank_sweep":
        return bank_sweep_table(k, resolve_windows(k, d.get("windows", 0)))
    if kind == "bank_alternate":
        return bank_alternate_table(k, resolve_windows(k, d.get("windows", 0)))
    if kind == "swapped_identity":
        return swapped_identity_table(rng, k, resolve_windows(k, d.get("windows", 0)))
    if kind == "reverse":
        return np.arange(k)[::-1].copy()
    pi = rng.permutation(k)
    if kind == "duplicate":
        pi[int(rng.integers(1, k))] = pi[0]
    elif kind == "range":
        pi[int(rng.integers(0, k))] = k
    elif kind == "high_bit":
        pi[int(rng.integers(0, k))] |= 0x8000
    else:
        raise ValueError(f"unknown table kind {kind}")
    return pi


def descriptor_fields(spec, ring):
    d = dict(DECODE_DEFAULTS if ring == job.RING_DEC else ENCODE_DEFAULTS)
    names = job_field_names()
    d.update({key: as_int(spec[key]) for key in spec if key in names})
    k, m = d["k"], d["memory"]
    if "f1" not in d or "f2" not in d:
        f1, f2 = qpp_coefficients(k) if k % 8 == 0 and 40 <= k <= 6144 else (3, 10)
        d.setdefault("f1", f1)
        d.setdefault("f2", f2)
    d.setdefault("e", ratematch.ncb_of(k, m))
    scale = d.get("scale", 12)
    d["scale"] = list(scale) + [scale[-1]] * (32 - len(scale)) if isinstance(scale, list) else [scale] * 32
    if spec.get("crc") and "crc_len" not in spec:
        d["crc_len"], d["crc_poly"] = 24, CRC24_POLY
    return d


def as_int(value):
    if isinstance(value, str):
        return int(value, 0)
    if isinstance(value, list):
        return [as_int(v) for v in value]
    return value


def job_field_names():
    return {name for name, *_ in job.DESC_FIELDS} | {"scale"}


def build_job(case, spec, number):
    rng = case.rng
    ring = job.RING_ENC if spec.get("ring", "dec") == "enc" else job.RING_DEC
    d = descriptor_fields(spec, ring)
    d.setdefault("tag", int(rng.integers(0, 1 << 32)))
    k, m, e = d["k"], d["memory"], d["e"]
    ncb = ratematch.ncb_of(k, m)
    info = dict(number=number, ring=ring, spec=spec, faults=[])

    # information bits, shared by jobs on one HARQ buffer
    share = spec.get("harq_buffer")
    if share is not None and share in case.info_bits:
        bits = case.info_bits[share]
    elif d.get("crc_len") and spec.get("crc", True):
        payload = rng.integers(0, 2, k - d["crc_len"])
        bits = np.array(crc.crc_attach(payload, d["crc_len"], d["crc_poly"]), dtype=np.uint8)
    else:
        bits = rng.integers(0, 2, k).astype(np.uint8)
    if share is not None:
        case.info_bits.setdefault(share, bits)

    # interleaver
    pi = qpp_permutation(k, d["f1"], d["f2"])
    if "table" in spec:
        d["ilv_mode"] = spec.get("ilv_mode", 1)
        table = make_table(spec["table"], rng, k, d)
        d["table_addr"] = case.alloc.take(2 * k)
        case.load(d["table_addr"], table.astype("<u2").view(np.uint8))
        if spec["table"] in ("qpp", "random", "one_bank"):
            pi = table
    elif d["ilv_mode"]:
        d["table_addr"] = case.alloc.take(2 * k)

    if ring == job.RING_ENC and case.packed is not None:
        d["in_addr"] = case.packed["in"]
        d["out_addr"] = case.packed["out"]
        case.packed["in"] += k // 8
        case.packed["out"] += -(-e // 8)
        case.load(d["in_addr"], job.pack_bits(bits))
    elif ring == job.RING_ENC:
        d["in_addr"] = case.alloc.take(k // 8)
        case.load(d["in_addr"], job.pack_bits(bits))
        d["out_addr"] = case.output_buffer(-(-e // 8))
    else:
        w = encoder.circular_buffer(bits, k, m, d["poly_fb"], d["poly_ff"], pi)
        tx = ratematch.rate_match(w, k, m, d["k0"], d["punct_mask"], d["punct_period"], e)
        kind = spec.get("llrs", "awgn")
        if kind == "zero":
            llrs = np.zeros(e, dtype=np.int64)
        elif kind == "extreme":
            llrs = rng.choice([-128, -127, 127, -100, 100], e)
        else:
            llrs = channel_llrs(rng, tx, k, e, spec.get("ebn0_db", case.defn["ebn0_db"]),
                                spec.get("llr_gain", case.defn["llr_gain"]))
        d["in_addr"] = case.alloc.take(e)
        case.load(d["in_addr"], llrs.astype(np.int8).view(np.uint8))
        d["out_addr"] = case.output_buffer(k // 8)
        d["soft_addr"] = case.output_buffer(k) if d["soft_out"] else case.alloc.take(k)

        # HARQ buffer, preloaded with an earlier transmission when combined first
        if share is None and d["harq_mode"]:
            share = f"job{number}"
        if share is not None:
            if share not in case.harq_buffers:
                addr = case.output_buffer(ncb)
                if spec.get("harq_init", "previous") == "previous":
                    prev_tx = ratematch.rate_match(w, k, m, 0, 1, 1, ncb)
                    prev = channel_llrs(rng, prev_tx, k, ncb, case.defn["ebn0_db"], case.defn["llr_gain"])
                    case.mem.write(addr, prev.astype(np.int8).view(np.uint8))
                    case.preload.append((addr, prev.astype(np.int8).view(np.uint8)))
                case.harq_buffers[share] = addr
            d["harq_addr"] = case.harq_buffers[share]
        else:
            d["harq_addr"] = case.alloc.take(ncb)

    # jobs of one ring can share their output buffers
    share_out = spec.get("out_buffer")
    if share_out is not None:
        names = ("out_addr", "soft_addr") if d.get("soft_out") and ring == job.RING_DEC else ("out_addr",)
        sizes = {"out_addr": k // 8 if ring == job.RING_DEC else -(-e // 8), "soft_addr": k}
        shared = case.out_buffers.setdefault((ring, share_out), {})
        for name in names:
            shared.setdefault(name, (d[name], sizes[name]))
        for name in names:
            target, shift = spec.get("out_at", {}).get(name, (name, 0))
            shift = as_int(shift)
            base, size = shared[target]
            d[name] = base + shift

            # A shifted buffer must stay inside the checked bytes of its target
            if shift and (shift < -GUARD_BYTES or shift + sizes[name] > size + GUARD_BYTES):
                raise ValueError(f"{name} of job {number} leaves the checked bytes of {share_out}")

    # unused addresses still point somewhere harmless
    for name in ("in_addr", "harq_addr", "table_addr", "out_addr", "soft_addr"):
        if name not in d:
            d[name] = case.alloc.take(4096)

    # field overrides for the parameter checks
    for name, value in spec.get("override", {}).items():
        d[name] = as_int(value)
        if name == "scale":
            d[name] = d[name] + [d[name][-1]] * (32 - len(d[name]))
    for name, bit in spec.get("addr_high", {}).items():
        d[name] |= 1 << bit

    info["faults"] = list(spec.get("faults", []))
    info["fields"] = d
    info["bits"] = bits
    return info


def fault_range(info, fault):
    d = info["fields"]
    k, m, e = d["k"], d["memory"], d["e"]
    buffers = {
        "in":      (d["in_addr"], e if info["ring"] == job.RING_DEC else k // 8),
        "harq_rd": (d.get("harq_addr", 0), ratematch.ncb_of(k, m)),
        "harq_wr": (d.get("harq_addr", 0), ratematch.ncb_of(k, m)),
        "table":   (d.get("table_addr", 0), 2 * k),
        "out":     (d["out_addr"], k // 8 if info["ring"] == job.RING_DEC else -(-e // 8)),
        "soft":    (d.get("soft_addr", 0), k),
    }
    addr, length = buffers[fault["on"]]
    middle = addr + int(fault.get("at", 0.5) * (length - 1))
    lo = middle - middle % job.BEAT_BYTES
    return lo, lo + job.BEAT_BYTES


# =============================================================================
# Descriptor noise
# =============================================================================

# Reserved bits of a descriptor word, by byte offset
RESERVED_BITS = {
    0x04: 0x40E0_00F0, 0x08: 0xFFC8_EC00, 0x0C: 0xE000_E000, 0x10: 0x8000_0000,
    0x18: 0xE040_C0C0, 0x1C: 0xFF00_0000,
}
RESERVED_BYTES = (0x48, 0x60)

# Bits of every field outside the reserved ones, by field name
FIELD_BITS = {name: (offset, ((1 << width) - 1) << lsb, 8 if width > 32 else 4)
              for name, offset, lsb, width in job.DESC_FIELDS}

# Fields that an encode job ignores, the scale bytes aside
ENCODE_IGNORED = ("windows", "harq_mode", "soft_out", "in_shift", "dec_shift", "half_limit",
                  "min_half", "stab_en", "crc_len", "crc_poly", "harq_addr", "soft_addr")


def noise_mask(fields, ring, kinds):
    """Byte mask of the descriptor bits that may carry noise, and the fields it takes in."""
    mask = np.zeros(job.DESC_BYTES, dtype=np.uint8)
    unused = []

    def set_bits(offset, bits, size):
        mask[offset:offset + size] |= np.frombuffer(bits.to_bytes(size, "little"), dtype=np.uint8)

    if "reserved" in kinds:
        for offset, bits in RESERVED_BITS.items():
            set_bits(offset, bits, 4)
        mask[RESERVED_BYTES[0]:RESERVED_BYTES[1]] = 0xFF
    if "unused" in kinds:
        if ring == job.RING_ENC:
            unused += ENCODE_IGNORED
            mask[job.SCALE_OFFSET:job.DESC_BYTES] = 0xFF
        else:
            if not fields["harq_mode"]:
                unused.append("harq_addr")
            if not fields["soft_out"]:
                unused.append("soft_addr")
        unused += ["f1", "f2"] if fields["ilv_mode"] else ["table_addr"]
        for name in unused:
            set_bits(*FIELD_BITS[name])
    return mask, unused


def check_noise_layout():
    """The reserved bits and the model's field layout must not meet and must cover the descriptor."""
    used = np.zeros(job.DESC_BYTES, dtype=np.uint8)
    for offset, bits, size in FIELD_BITS.values():
        used[offset:offset + size] |= np.frombuffer(bits.to_bytes(size, "little"), dtype=np.uint8)
    used[job.SCALE_OFFSET:job.SCALE_OFFSET + job.HALF_MAX] = 0xFF
    reserved, _ = noise_mask(None, job.RING_DEC, ("reserved",))
    if np.any(used & reserved) or np.any((used | reserved) != 0xFF):
        raise ValueError("reserved descriptor bits do not match the field layout")


def add_noise(case, info, raw, kinds):
    """Descriptor bytes with random values in the bits that must not matter."""
    mask, unused = noise_mask(info["fields"], info["ring"], kinds)
    rng = np.random.default_rng(seed_of(f"{case.defn.get('seed', case.name)}/noise/{info['number']}"))
    noise = rng.integers(0, 256, job.DESC_BYTES, dtype=np.uint8)
    clean = np.frombuffer(raw, dtype=np.uint8)
    noisy = (clean & ~mask) | (noise & mask)
    before, after = job.unpack_descriptor(clean), job.unpack_descriptor(noisy)
    if info["ring"] == job.RING_ENC:
        unused = list(unused) + ["scale"]
    changed = [name for name in before if name not in unused and before[name] != after[name]]
    if changed:
        raise ValueError(f"noise reached fields {changed} of job {info['number']}")
    return noisy, int(np.count_nonzero(np.unpackbits(noisy ^ clean)))


# =============================================================================
# Random job streams
# =============================================================================

CODES = {2: [(0x7, 0x5), (0x5, 0x7), (0x7, 0x3), (0x5, 0x3)],
         3: [(0xD, 0xB), (0xB, 0xD), (0xF, 0xB), (0x9, 0xF), (0xD, 0xF)]}

# Field overrides that fail one check each, by field code
BAD_DECODE = [
    (2, {"k": 44}), (3, {"windows": 3}), (4, {"memory": 1}), (5, {"poly_fb": 0x6}),
    (6, {"poly_ff": 0}), (8, {"f1": 2}), (9, {"e": 40}), (10, {"k0": 0x7FFF}),
    (11, {"punct_mask": 0, "punct_period": 3}), (12, {"harq_mode": 3}), (14, {"in_shift": 4}),
    (15, {"half_limit": 33}), (16, {"min_half": 40}), (17, {"crc_len": 25}), (18, {"scale": [17]}),
]
BAD_ENCODE = [(1, {"op": 1}), (2, {"k": 36}), (4, {"memory": 0}), (8, {"f2": 1}),
              (9, {"e": 6000}), (11, {"punct_period": 0})]


TABLE_KINDS = ["qpp", "random", "random", "random", "duplicate", "range"]


def random_stream(defn, seed):
    """Job specs drawn from the case seed, legal and illegal, both rings."""
    params = defn["random"]
    rng = np.random.default_rng(seed_of(f"{seed}/random"))
    draw = lambda lo, hi: int(rng.integers(lo, hi + 1))
    chance = lambda p: bool(rng.random() < p)
    k_max = params.get("k_max", 512)
    enc_k_max = params.get("enc_k_max", 2048)
    half_max = params.get("half_max", 6)
    fault_kinds = params.get("fault_kinds", [])
    specs = []
    for n in range(params["jobs"]):
        encode = chance(params.get("enc_share", 0.4))
        k = 8 * draw(5, (enc_k_max if encode else k_max) // 8)
        m = draw(2, 3)
        fb, ff = CODES[m][draw(0, len(CODES[m]) - 1)]
        ncb = 3 * k + 4 * m
        spec = dict(k=k, memory=m, poly_fb=fb, poly_ff=ff, e=draw(-(-20 * k // 19), min(5 * k, ncb + k)),
                    k0=draw(0, ncb - 1), ebn0_db=round(float(rng.uniform(0.5, 4.0)), 2))
        period = draw(1, 32)
        spec["punct_period"] = period
        spec["punct_mask"] = draw(1, (1 << period) - 1) if chance(0.7) else (1 << period) - 1
        if chance(params.get("table_share", 0.2)):
            kinds = params.get("table_kinds", TABLE_KINDS)
            spec["table"] = kinds[draw(0, len(kinds) - 1)]
        if encode:
            spec["ring"] = "enc"
        else:
            windows = [w for w in (0, 1, 2, 4, 8) if (k // (w or (8 if k % 16 == 0 else 4))) % 2 == 0]
            spec["windows"] = windows[draw(0, len(windows) - 1)]
            spec["harq_mode"] = draw(0, 2)
            spec["soft_out"] = draw(0, 1)
            spec["in_shift"] = draw(-3, 3)
            spec["dec_shift"] = draw(0, 3)
            spec["llr_gain"] = float(2 ** (-spec["in_shift"])) * 4.0
            spec["half_limit"] = draw(1, half_max)
            spec["min_half"] = draw(0, spec["half_limit"])
            spec["stab_en"] = draw(0, 1)
            if chance(0.4):
                spec["crc"] = True
                spec["crc_len"], spec["crc_poly"] = [(8, 0x9B), (16, 0x1021), (24, CRC24_POLY)][draw(0, 2)]
            spec["scale"] = [draw(0, 16) for _ in range(draw(1, 4))]

            # A retransmission combines onto the buffer of an earlier job
            earlier = [s for s in specs if s.get("ring") != "enc" and "table" not in s
                       and s.get("harq_mode") and "override" not in s and "faults" not in s]
            if earlier and chance(params.get("retx_share", 0.15)):
                first = earlier[draw(0, len(earlier) - 1)]
                first.setdefault("harq_buffer", f"buffer{len(specs)}")
                for key in ("k", "memory", "poly_fb", "poly_ff", "windows"):
                    spec[key] = first[key]
                spec.pop("table", None)
                spec["harq_mode"] = 2
                spec["harq_buffer"] = first["harq_buffer"]
                ncb = 3 * spec["k"] + 4 * spec["memory"]
                spec["k0"] = draw(0, ncb - 1)
                spec["e"] = draw(-(-20 * spec["k"] // 19), 5 * spec["k"])

        # Builds without options run mostly jobs that need none
        if "option_share" in params and not chance(params["option_share"]):
            spec.pop("table", None)
            if not encode:
                spec["soft_out"] = 0
                spec["harq_mode"] = 0

        if "harq_buffer" not in spec and chance(params.get("bad_share", 0.15)):
            code, fields = (BAD_ENCODE if encode else BAD_DECODE)[draw(0, len(BAD_ENCODE if encode else BAD_DECODE) - 1)]
            spec["override"] = dict(fields)
        elif "harq_buffer" not in spec and fault_kinds and chance(params.get("fault_share", 0.2)):
            usable = [kind for kind in fault_kinds if kind in ("desc", "in", "out")
                      or (kind == "table" and "table" in spec)
                      or (not encode and kind == "harq_rd" and spec.get("harq_mode") == 2)
                      or (not encode and kind == "harq_wr" and spec.get("harq_mode"))
                      or (not encode and kind == "soft" and spec.get("soft_out"))]
            if usable:
                kind = usable[draw(0, len(usable) - 1)]
                fault = {"on": kind, "resp": "DECERR" if chance(0.5) else "SLVERR",
                         "at": round(float(rng.random()), 3)}
                if kind == "desc":
                    fault["beat"] = draw(0, 3)
                spec["faults"] = [fault]
        same_ring = [s for s in specs if s.get("ring", "dec") == spec.get("ring", "dec")]
        if same_ring and chance(params.get("out_share", 0.0)):
            first = same_ring[draw(0, len(same_ring) - 1)]
            first.setdefault("out_buffer", f"out{len(specs)}")
            spec["out_buffer"] = first["out_buffer"]
        specs.append(spec)
    return specs


# =============================================================================
# Soak streams
# =============================================================================

# Block sizes of the common LTE QPP table
QPP_SIZES = (list(range(40, 513, 8)) + list(range(528, 1025, 16)) + list(range(1056, 2049, 32))
             + list(range(2112, 6145, 64)))

RECOMMENDED_SCALE = [8, 9, 10, 11, 12, 13, 14]
CRC_CODES         = [(8, 0x9B), (16, 0x1021), (24, CRC24_POLY)]
SOAK_TABLE_KINDS  = ["qpp", "random", "random", "swapped_identity", "reverse", "bank_sweep",
                     "duplicate", "range", "high_bit"]
BAD_ADDRESS       = [{"in_addr": 48}, {"out_addr": 63}, {"table_addr": 50}]

# Wide soak draws: field errors, tables and register events that the first
# soak draws left out
WIDE_TABLE_KINDS  = SOAK_TABLE_KINDS + ["one_bank", "bank_alternate", "bank_sweep"]
WIDE_BAD_DECODE   = [
    {"op": 2}, {"op": 0}, {"op": 15}, {"windows": 5}, {"windows": 15},
    {"memory": 2, "poly_fb": 0xD}, {"memory": 3, "poly_fb": 0x5},
    {"memory": 2, "poly_fb": 0x7, "poly_ff": 0xB}, {"f1": 0}, {"f2": 3},
    {"punct_period": 33}, {"punct_period": 4, "punct_mask": 0xF0}, {"half_limit": 0},
    {"crc_len": 8, "crc_poly": 0x19B}, {"crc_len": 0, "crc_poly": 1},
    {"scale": [12] * 31 + [17]}, {"in_shift": -4},
]
WIDE_BAD_ENCODE   = [
    {"op": 0}, {"op": 2}, {"k": 6152}, {"k": 32}, {"poly_fb": 0x6}, {"poly_ff": 0},
    {"memory": 2, "poly_fb": 0xD}, {"f1": 0}, {"punct_period": 33},
]
WIDE_BAD_ADDRESS  = BAD_ADDRESS + [{"harq_addr": 55}, {"soft_addr": 48}, {"in_addr": 63}]
CSR_EVENTS        = ["doorbell_again", "bad_doorbell", "ignored_setup", "bad_cpl_cons", "pause"]
IGNORED_SETUP     = ["size", "base_lo", "base_hi", "cpl_size", "cpl_base_lo", "cpl_base_hi"]


def window_edge_sizes():
    """(K, M) pairs whose window lies a few steps either side of a sub-window edge."""
    pairs = []
    for windows in (1, 2, 4, 8):
        for n in range(0, 193):
            for delta in (-8, -4, -2, 2, 4, 8):
                steps = 32 * n + delta
                k = windows * steps
                if steps > 0 and steps % 2 == 0 and k % 8 == 0 and 40 <= k <= 6144:
                    pairs.append((k, windows))
    return pairs


WINDOW_EDGES = window_edge_sizes()


def rv_start(k, m, rv):
    """K0 of redundancy version rv, placed as in LTE on the circular buffer of this block."""
    ncb = ratematch.ncb_of(k, m)
    rows = -(-(k + 4) // 32)
    return rows * (2 * -(-ncb // (8 * rows)) * rv + 2) % ncb


def soak_settings(defn):
    """Ring sizes and coalescing drawn from the seed where the case leaves them open."""
    rng = np.random.default_rng(seed_of(f"{defn.get('seed', defn['name'])}/soak/rings"))
    draw = lambda lo, hi: int(rng.integers(lo, hi + 1))
    drawn = dict(dec_ring_log2=draw(2, 4), enc_ring_log2=draw(2, 4), cpl_ring_log2=draw(2, 5),
                 coal_count=draw(0, 6), coal_timeout=[0, 0, 50, 400][draw(0, 3)], irq_mask=0xF)

    # Wide settings take the smallest rings, completion rings past 4 KiB and
    # thresholds the ring can never reach, from a stream of their own
    if defn["soak"].get("wide_settings"):
        wide = np.random.default_rng(seed_of(f"{defn.get('seed', defn['name'])}/soak/wide_rings"))
        pick = lambda items: items[int(wide.integers(0, len(items)))]
        drawn.update(dec_ring_log2=pick([1, 2, 3, 4, 5, 6]), enc_ring_log2=pick([1, 2, 3, 4, 5, 6]),
                     cpl_ring_log2=pick([1, 2, 3, 5, 7, 8]),
                     coal_count=pick([0, 1, 2, 5, 13, 40, 300]),
                     coal_timeout=pick([0, 1, 7, 50, 400, 3000, 0xFFFFFF]),
                     irq_mask=int(wide.integers(0, 16)))
    return {**drawn, **defn}


def soak_stream(defn, seed):
    """Decode and encode jobs of every kind, in bursts that fit the rings between drains."""
    params = defn["soak"]
    build = {**job.FULL_BUILD, **{k: bool(v) for k, v in defn["build"].items()}}
    rng = np.random.default_rng(seed_of(f"{seed}/soak"))
    draw = lambda lo, hi: int(rng.integers(lo, hi + 1))
    chance = lambda p: bool(rng.random() < p)
    pick = lambda items: items[draw(0, len(items) - 1)]
    k_max = params.get("k_max", 6144)
    big_k = params.get("big_k", 0.1)
    room = {"dec": (1 << defn["dec_ring_log2"]) - 1, "enc": (1 << defn["enc_ring_log2"]) - 1}
    drain = params.get("drain", True)
    option_share = params.get("option_share", 1.0)
    sizes = [k for k in QPP_SIZES if k <= k_max]
    edges = [pair for pair in WINDOW_EDGES if pair[0] <= k_max]
    table_kinds = params.get("table_kinds", SOAK_TABLE_KINDS)
    wide_bad = params.get("bad_fields") == "wide"
    llr_share = params.get("llr_share", 0.0)
    harq_random_share = params.get("harq_random_share", 0.0)
    csr_share = params.get("csr_share", 0.0)
    drain_csr = params.get("drain_csr", 0.0)
    move_share = params.get("move_share", 0.0)
    cpl_size = 1 << defn["cpl_ring_log2"]

    # Half of the streams with moves keep descriptor reads clean until their
    # first completion ring move, which may not follow a failed one
    cpl_move_due = bool(move_share) and chance(0.5)

    def block_size():
        roll = rng.random()
        if roll < 0.12:
            return 40, 0
        if roll < 0.12 + big_k and k_max >= 6144:
            return 6144, 0
        if roll < 0.45:
            return pick(edges)
        return pick(sizes), 0

    def code(spec):
        m = draw(2, 3)
        spec["memory"] = m
        spec["poly_fb"], spec["poly_ff"] = pick(CODES[m])

    def rate(spec, rv):
        k, m = spec["k"], spec["memory"]
        ncb = ratematch.ncb_of(k, m)
        e_min, e_max = -(-20 * k // 19), 5 * k
        spec["e"] = pick([e_min, e_max, ncb, draw(e_min, min(e_max, ncb)), draw(e_min, e_max)])
        roll = rng.random()
        if roll < 0.6:
            spec["k0"] = rv_start(k, m, rv)
        elif roll < 0.8:
            spec["k0"] = pick([0, k - 1, k, k + 2 * m - 1, k + 2 * m, 3 * k + 2 * m - 1,
                               3 * k + 2 * m, ncb - 1])
        else:
            spec["k0"] = draw(0, ncb - 1)
        if chance(0.3):
            period = draw(1, 32)
            spec["punct_period"] = period
            spec["punct_mask"] = draw(1, (1 << period) - 1)

    def decoder_settings(spec):
        k = spec["k"]
        spec["soft_out"] = int(chance(0.5))
        spec["in_shift"] = draw(-3, 3) if chance(0.3) else 0
        spec["dec_shift"] = draw(0, 3) if chance(0.3) else 0
        spec["llr_gain"] = 6.0 * 2.0 ** (spec["dec_shift"] - spec["in_shift"])
        spec["ebn0_db"] = round(float(rng.uniform(-0.5, 3.5)), 2)
        longest = 32 if k <= 512 and chance(0.3) else (8 if k <= 2048 else 6)
        spec["half_limit"] = draw(1, longest)
        spec["min_half"] = draw(0, spec["half_limit"])
        spec["stab_en"] = int(chance(0.5))
        if chance(0.5):
            spec["crc"] = True
            spec["crc_len"], spec["crc_poly"] = pick(CRC_CODES)
        else:
            spec["crc_len"], spec["crc_poly"] = 0, 0
        spec["scale"] = RECOMMENDED_SCALE if chance(0.6) else [draw(0, 16) for _ in range(draw(1, 6))]

    def fault(spec, kinds):
        kind = pick(kinds)
        if kind == "desc" and cpl_move_due:
            kind = "in"
        entry = {"on": kind, "resp": pick(["SLVERR", "DECERR"]), "at": round(float(rng.random()), 3)}
        if kind == "desc":
            entry["beat"] = draw(0, 3)
        spec["faults"] = [entry]

    specs = []
    processes = []
    queued = {"dec": 0, "enc": 0}
    cpl_fault = params.get("cpl_fault", 0.0)
    cpl_faults = params.get("cpl_faults", 1)
    cpl_resp = None
    while len(specs) < params["jobs"]:
        number = len(specs)
        ring = "enc" if chance(params.get("enc_share", 0.35 if build["encoder"] else 0.15)) else "dec"
        spec = {"ring": ring}
        process = None

        # Retransmission on an open HARQ process
        if ring == "dec" and processes and chance(params.get("retx_share", 0.3)):
            process = pick(processes)
            first = process["first"]
            for key in ("k", "memory", "poly_fb", "poly_ff", "crc", "crc_len", "crc_poly"):
                if key in first:
                    spec[key] = first[key]
            decoder_settings(spec)
            for key in ("crc", "crc_len", "crc_poly"):
                if key in first:
                    spec[key] = first[key]
            spec["harq_mode"] = 2
            spec["harq_buffer"] = process["buffer"]
            process["rv"] = (process["rv"] + pick([1, 2, 3])) % 4
            rate(spec, process["rv"])
            k = spec["k"]
            windows = [w for w in (0, 1, 2, 4, 8) if (k // (w or (8 if k % 16 == 0 else 4))) % 2 == 0]
            spec["windows"] = pick(windows)
            process["left"] -= 1
            if process["left"] == 0:
                processes.remove(process)
        else:
            spec["k"], windows = block_size()
            code(spec)
            rate(spec, draw(0, 3))
            if ring == "dec":
                k = spec["k"]
                choices = [w for w in (0, 1, 2, 4, 8) if (k // (w or (8 if k % 16 == 0 else 4))) % 2 == 0]
                spec["windows"] = windows or pick(choices)
                decoder_settings(spec)
                spec["harq_mode"] = pick([0, 0, 1, 2])
            if chance(params.get("table_share", 0.25)):
                spec["table"] = pick(table_kinds)
                if spec["table"] == "one_bank" and not one_bank_fits(spec):
                    spec["table"] = "bank_sweep"
            if ring == "dec" and spec["harq_mode"] and "table" not in spec and chance(0.5):
                spec["harq_buffer"] = f"process{number}"
                processes.append({"first": spec, "buffer": spec["harq_buffer"], "rv": 0,
                                  "left": draw(1, 4)})
                if spec["harq_mode"] == 1:
                    spec["k0"] = rv_start(spec["k"], spec["memory"], 0)
            if harq_random_share and ring == "dec" and spec["harq_mode"] == 2 and chance(harq_random_share):
                spec["harq_init"] = "random"
        if llr_share and ring == "dec" and chance(llr_share):
            spec["llrs"] = pick(["zero", "extreme"])

        # Builds without options run mostly jobs that need none
        if not chance(option_share) and process is None and "harq_buffer" not in spec:
            spec.pop("table", None)
            if ring == "dec":
                spec["soft_out"] = 0
                spec["harq_mode"] = 0

        # Parameter errors and DMA errors, one kind per job
        if chance(params.get("bad_share", 0.1)):
            if chance(0.15):
                spec["addr_high"] = dict(pick(WIDE_BAD_ADDRESS if wide_bad else BAD_ADDRESS))
            elif wide_bad and chance(0.5):
                spec["override"] = wide_override(spec, ring, pick)
            else:
                spec["override"] = dict(pick(BAD_ENCODE if ring == "enc" else BAD_DECODE)[1])
        elif chance(params.get("fault_share", 0.15)):
            kinds = ["desc", "in", "out"]
            if "table" in spec:
                kinds.append("table")
            # An error range on a shared HARQ buffer would meet every job of
            # its process, and a failed input read beside it leaves DETAIL free
            if ring == "dec" and spec.get("harq_mode") == 2 and "harq_buffer" not in spec:
                kinds.append("harq_rd")
            if ring == "dec" and spec.get("harq_mode") and "harq_buffer" not in spec:
                kinds.append("harq_wr")
            if ring == "dec" and spec.get("soft_out"):
                kinds.append("soft")
            fault(spec, kinds)
        if cpl_fault and chance(cpl_fault):
            record = draw(0, cpl_size - 1)
            resp = pick(["SLVERR", "DECERR"])

            # One failed record write can cover two of these records, and the
            # testbench takes the response of either, so all share the first
            cpl_resp = cpl_resp or resp
            spec.setdefault("faults", []).append({"on": "cpl", "record": record, "resp": cpl_resp})
            cpl_faults -= 1
            if cpl_faults == 0:
                cpl_fault = 0.0

        if chance(params.get("noise_share", 0.1)):
            spec["noise"] = pick([["reserved"], ["unused"], ["reserved", "unused"]])
        same_ring = [earlier for earlier in specs if earlier["ring"] == ring and "faults" not in earlier]
        if same_ring and chance(params.get("out_share", 0.05)) and "faults" not in spec:
            first = pick(same_ring)
            first.setdefault("out_buffer", f"out{number}")
            spec["out_buffer"] = first["out_buffer"]

        # Register writes while the jobs run
        if csr_share and chance(csr_share):
            spec["csr"] = csr_event(pick, draw, ring, room, cpl_size)

        # A drain before the ring would hold more than it may
        if drain and specs and (queued[ring] == room[ring] or chance(params.get("drain_share", 0.05))):
            specs[-1]["wait_after"] = True
            if drain_csr and chance(drain_csr):
                specs[-1]["drain_writes"] = drain_writes(rng, pick)

            # A move needs STATUS.BUSY known to the testbench, which a failed
            # descriptor read takes away for the completion ring
            if move_share and chance(move_share):
                target = "cpl" if cpl_move_due else pick(["dec", "enc", "cpl"])
                cpl_move_due = False
                if target == "cpl" and any(entry["on"] == "desc" for earlier in specs
                                           for entry in earlier.get("faults", [])):
                    target = pick(["dec", "enc"])
                log2 = pick([1, 2, 3, 5, 7, 8] if target == "cpl" else [1, 2, 3, 4, 5, 6])
                specs[-1]["move"] = {"ring": target, "log2": log2}
                if target == "cpl":
                    cpl_size = 1 << log2
                else:
                    room[target] = (1 << log2) - 1
            queued = {"dec": 0, "enc": 0}
        queued[ring] += 1
        specs.append(spec)

    # An error range stays on its slot, so a failed descriptor read is only
    # placed on the last job that a slot holds, to keep the later jobs useful
    keys = slot_keys(specs, defn)
    last_in_slot = {key: number for number, key in enumerate(keys)}
    for number, spec in enumerate(specs):
        for entry in spec.get("faults", []):
            if entry["on"] == "desc" and last_in_slot[keys[number]] != number:
                entry["on"] = "in"
                entry.pop("beat")
    return specs


def slot_keys(specs, defn):
    """Ring, ring layout and slot of each job, the layout changing at each move."""
    log2 = {"dec": defn["dec_ring_log2"], "enc": defn["enc_ring_log2"]}
    layout = {"dec": 0, "enc": 0}
    position = {"dec": 0, "enc": 0}
    keys = []
    for spec in specs:
        ring = spec.get("ring", "dec")
        keys.append((ring, layout[ring], position[ring] % (1 << log2[ring])))
        position[ring] += 1
        move = spec.get("move")
        if move and move["ring"] in log2:
            log2[move["ring"]] = move["log2"]
            layout[move["ring"]] += 1
            position[move["ring"]] = 0
    return keys


def one_bank_fits(spec):
    """The one-bank table fills every step only where M divides K/M."""
    windows = resolve_windows(spec["k"], spec.get("windows", 0))
    return (spec["k"] // windows) % windows == 0


def wide_override(spec, ring, pick):
    """A field error of the wide draw, fixed or sized to the job."""
    k, m = spec["k"], spec["memory"]
    ncb = ratematch.ncb_of(k, m)
    sized = [{"k0": ncb}, {"k0": 0x7FFF}, {"e": 5 * k + 1}, {"e": -(-20 * k // 19) - 1}]
    if ring == "enc":
        listed = WIDE_BAD_ENCODE + sized
    else:
        listed = WIDE_BAD_DECODE + sized + [{"min_half": spec["half_limit"] + 1}]
        if k % 16 == 8:
            listed.append({"windows": 8})
    return dict(pick(listed))


def csr_event(pick, draw, ring, room, cpl_size):
    """One register write during traffic that the block must ignore or take without effect."""
    kind = pick(CSR_EVENTS)
    size = room[ring] + 1
    if kind == "bad_doorbell":
        return {"kind": kind, "ring": ring, "value": pick([size, size + 1, 0xFFFF, draw(size, 0xFFFF)])}
    if kind == "ignored_setup":
        reg = pick(IGNORED_SETUP)
        if reg in ("size", "cpl_size"):
            current = (size if reg == "size" else cpl_size).bit_length() - 1
            value = pick([v for v in range(16) if v != current])
        elif reg in ("base_lo", "cpl_base_lo"):
            value = draw(0, 0xFFFFFFFF)
        else:
            value = draw(1, 0xFFFF)
        return {"kind": kind, "ring": ring, "reg": reg, "value": value}
    if kind == "bad_cpl_cons":
        return {"kind": kind, "value": draw(cpl_size, 0xFFFF)}
    if kind == "pause":
        return {"kind": kind, "ring": pick(["dec", "enc"]), "jobs": draw(1, 4)}
    return {"kind": kind, "ring": ring}


def drain_writes(rng, pick):
    """New coalescing settings and a consumer index past CPL_PROD, written on an empty ring."""
    writes = {}
    if rng.random() < 0.6:
        writes["coal_count"] = pick([0, 1, 2, 3, 7, 40])
    if rng.random() < 0.6:
        writes["coal_timeout"] = pick([0, 1, 20, 150, 1000, 0xFFFFFF])
    if rng.random() < 0.4:
        writes["irq_mask"] = int(rng.integers(0, 16))
    if rng.random() < 0.5:
        writes["cons_ahead"] = 1
    return writes


def soak_plusargs(name, abandoned=None, interleave=True, input_point=False, wide=False, free=False):
    """Memory timing, polling and interrupt settings of a soak run, drawn from its name."""
    rng = np.random.default_rng(seed_of(f"{name}/soak/bus"))
    draw = lambda lo, hi: int(rng.integers(lo, hi + 1))
    pick = lambda items: items[draw(0, len(items) - 1)]
    args = ["+check_irq", f"+poll_gap={pick([10, 40, 150, 400])}"]
    for channel in ("rd", "wr"):
        low = pick([1, 5, 20, 100, 200])
        high = low + pick([0, 40, 300, 1000])

        # Wide runs also take slow memories and slow register accesses, from
        # a stream of their own so the other draws stay as they were
        if wide:
            slow = np.random.default_rng(seed_of(f"{name}/soak/slow/{channel}"))
            low = [1, 5, 20, 200, 600, 1500][int(slow.integers(0, 6))]
            high = low + [0, 40, 300, 1000, 3000][int(slow.integers(0, 5))]

        # Free runs spread every latency from one cycle up
        if free:
            low, high = 1, max(high, 300)
        args += [f"+axi_{channel}_lat={low}", f"+axi_{channel}_lat_max={high}"]
    args += [f"+axi_ready_pct={pick([100, 90, 70, 50, 30, 15])}", f"+axi_gap_pct={pick([0, 10, 30, 50])}"]
    in_order = draw(0, 3) == 0
    interleaved = not in_order and draw(0, 2) == 0 and interleave
    stalled = draw(0, 2) == 0
    stall = [f"+axi_stall_permille={pick([2, 10, 20])}", f"+axi_stall_max={pick([50, 300])}"] if stalled else []

    # Free runs always reorder, interleave where the build overlaps enough
    # reads, and stall every channel. A third of them also hold AWREADY low
    # until a W beat of the burst, from a stream of their own.
    if free:
        in_order, interleaved = False, interleave
        stall = ["+axi_stall_permille=20", "+axi_stall_max=200"]
        if np.random.default_rng(seed_of(f"{name}/soak/free")).random() < 1 / 3:
            stall.append("+axi_aw_wait_w")
    if in_order:
        args.append("+axi_reorder=0")
    elif interleaved:
        args.append("+axi_interleave")
    args += stall
    if not abandoned and draw(0, 1) == 0:
        args.append("+irq_ref")
    if abandoned:
        args.append(f"+reset_case={abandoned}")
        point = pick(["desc", "desc", "record"] + (["input"] if input_point else []))
        if point == "desc":
            args += ["+reset_at=rd", "+reset_id=0", f"+reset_beat={draw(0, 3)}",
                     f"+reset_nth={draw(1, 2)}"]
        elif point == "record":
            args += ["+reset_at=wr_bursts", "+reset_id=3", "+reset_nth=1"]
        else:
            args += ["+reset_at=rd_beats", "+reset_id=1", f"+reset_nth={draw(1, 2)}"]
        args.append(f"+reset_delay={pick([0, 30, 400, 2000])}")
    if wide:
        slow = np.random.default_rng(seed_of(f"{name}/soak/slow/axil"))
        args.append(f"+axil_gap={[0, 3, 12, 60][int(slow.integers(0, 4))]}")
    return args


def soak_definition(name, build="default", wide=False):
    """Case definition of a soak seed, with a reset in about one seed of six."""
    rng = np.random.default_rng(seed_of(f"{name}/soak/shape"))
    options = build == "default"
    defn = {"name": name, "seed": name,
            "build": dict(job.FULL_BUILD) if options else {key: False for key in job.FULL_BUILD},
            "notes": ["Soak stream drawn from the seed name."],
            "soak": {"jobs": int(rng.integers(30, 91)), "cpl_fault": 0.02,
                     "option_share": 1.0 if options else 0.2}}
    if rng.random() < 0.3:
        defn["doorbell"] = "once"

    # The wide draw adds register events, wider settings and the rarer job
    # kinds. It has a stream of its own, so the draws above stay as they were.
    if wide:
        extra = np.random.default_rng(seed_of(f"{name}/soak/wide"))
        defn["soak"].update(wide_settings=True, bad_fields="wide", table_kinds=WIDE_TABLE_KINDS,
                            llr_share=0.08, harq_random_share=0.3, cpl_fault=0.03,
                            cpl_faults=int(extra.integers(1, 4)), csr_share=0.12, drain_csr=0.5,
                            move_share=0.15)
        defn["notes"].append("Wide draw: register events during traffic and wider settings.")
        if extra.random() < 0.25:
            defn["layout"] = "packed"
    abandoned = None
    if rng.random() < 1 / 6:
        abandoned = {"name": f"{name}_abandoned", "seed": f"{name}/abandoned", "build": defn["build"],
                     "dec_ring_log2": 6, "enc_ring_log2": 6, "cpl_ring_log2": 2,
                     "soak": {"jobs": 24, "drain": False, "k_max": 2048,
                              "option_share": defn["soak"]["option_share"]}}
    return defn, abandoned


# =============================================================================
# Case assembly
# =============================================================================

def ring_log2(count, minimum):
    size = minimum
    while (1 << size) <= count:
        size += 1
    return size


def generate(definition, outdir):
    if "soak" in definition:
        definition = soak_settings(definition)
    case = Case(definition)
    defn = case.defn
    listed = defn.get("jobs", [])
    if "random" in defn:
        listed = listed + random_stream(defn, defn.get("seed", case.name))
    if "soak" in defn:
        listed = listed + soak_stream(defn, defn.get("seed", case.name))
    specs = [{**defn.get("defaults", {}), **spec} for spec in listed]
    ring_of = [job.RING_ENC if spec.get("ring", "dec") == "enc" else job.RING_DEC for spec in specs]

    # rings sized to hold every distinct descriptor unless the case fixes them
    sizes = {}
    for ring, key in ((job.RING_DEC, "dec"), (job.RING_ENC, "enc")):
        distinct = sum(1 for n, spec in enumerate(specs) if ring_of[n] == ring and not spec.get("again"))
        sizes[ring] = defn.get(f"{key}_ring_log2") or ring_log2(distinct, defn[f"{key}_ring"])
    cpl_log2 = defn.get("cpl_ring_log2") or ring_log2(len(specs), max(1, defn["cpl_ring"]))

    # A packed layout puts the encode inputs, and the outputs, back to back
    if defn.get("layout") == "packed":
        enc = [descriptor_fields(spec, job.RING_ENC) for n, spec in enumerate(specs)
               if ring_of[n] == job.RING_ENC]
        case.packed = {"in": case.alloc.take(sum(d["k"] // 8 for d in enc)),
                       "out": case.output_buffer(sum(-(-d["e"] // 8) for d in enc))}

    # A new descriptor in a reused slot is loaded by the set-up, which is safe
    # only once a WAIT has drained the job that held the slot before
    # A move after a drain gives a ring a new layout (base and size) whose
    # slots start again at index 0
    jobs = []
    per_ring = {job.RING_DEC: [], job.RING_ENC: []}
    in_layout = {job.RING_DEC: [], job.RING_ENC: []}
    layouts = {job.RING_DEC: [sizes[job.RING_DEC]], job.RING_ENC: [sizes[job.RING_ENC]], "cpl": [cpl_log2]}
    drained = -1
    for n, spec in enumerate(specs):
        ring = ring_of[n]
        size = 1 << layouts[ring][-1]
        position = len(in_layout[ring])
        if spec.get("again"):
            earlier = in_layout[ring][position - size]
            info = dict(earlier, number=n, spec=spec, faults=[], again=True)
        else:
            refill = position >= size
            if refill and in_layout[ring][position - size]["number"] > drained:
                raise ValueError(f"job {n} needs a new descriptor in a slot still in use")
            info = build_job(case, spec, n)
            info["refill"] = refill
        if spec.get("wait_after"):
            drained = n
        info["index"] = position % size
        info["layout"] = len(layouts[ring]) - 1
        info["cpl_layout"] = len(layouts["cpl"]) - 1
        jobs.append(info)
        per_ring[ring].append(info)
        in_layout[ring].append(info)
        move = spec.get("move")
        if move:
            if not spec.get("wait_after"):
                raise ValueError(f"job {n} moves a ring without a drain")
            target = "cpl" if move["ring"] == "cpl" else ring_code(move["ring"])
            layouts[target].append(move["log2"])
            if target != "cpl":
                in_layout[target] = []

    bases = {ring: case.alloc.take(job.DESC_BYTES << sizes[ring], 128) for ring in sizes}
    cpl_base = case.alloc.take(job.CPL_BYTES << cpl_log2, 32)
    layout_bases = {(ring, 0): bases[ring] for ring in sizes}
    layout_bases[("cpl", 0)] = cpl_base
    for target, listed in layouts.items():
        for number, log2 in enumerate(listed[1:], start=1):
            size, align = (job.CPL_BYTES, 32) if target == "cpl" else (job.DESC_BYTES, 128)
            layout_bases[(target, number)] = case.alloc.take(size << log2, align)
    for info in jobs:
        info["slot"] = layout_bases[(info["ring"], info["layout"])] + job.DESC_BYTES * info["index"]
        if not info.get("again") and not info.get("refill"):
            case.load(info["slot"], job.pack_descriptor(info["fields"]))

    # The set-up writes each move with the base and size of the next layout
    count = {job.RING_DEC: 0, job.RING_ENC: 0, "cpl": 0}
    for info in jobs:
        move = info["spec"].get("move")
        if move:
            target = "cpl" if move["ring"] == "cpl" else ring_code(move["ring"])
            count[target] += 1
            info["move_to"] = (target, layout_bases[(target, count[target])], move["log2"])

    # injected errors
    errors = []
    for info in jobs:
        for fault in info["faults"]:
            resp = RESP_CODES[fault.get("resp", "SLVERR")]
            if fault["on"] == "desc" and "beat" in fault:
                lo = info["slot"] + job.BEAT_BYTES * fault["beat"]
                hi, kind = lo + job.BEAT_BYTES, "ERR_RD"
            elif fault["on"] == "desc":
                lo, hi, kind = info["slot"], info["slot"] + job.DESC_BYTES, "ERR_RD"
            elif fault["on"] == "cpl":
                # A record drawn before a move lands in the ring it fails
                record = fault["record"] % (1 << layouts["cpl"][info["cpl_layout"]])
                slot = layout_bases[("cpl", info["cpl_layout"])] + job.CPL_BYTES * record
                lo, hi, kind = slot, slot + job.CPL_BYTES, "ERR_WR"
            else:
                lo, hi = fault_range(info, fault)
                kind = "ERR_WR" if fault["on"] in ("harq_wr", "out", "soft") else "ERR_RD"
            # A failed read of a reloaded slot is injected with the reload,
            # so the jobs that held the slot before read it cleanly
            if fault["on"] == "desc" and info.get("refill"):
                info.setdefault("late_errors", []).append((kind, lo, hi, resp))
                continue
            errors.append((kind, lo, hi, resp))
            if kind == "ERR_RD":
                case.mem.read_errors.append((lo, hi, resp))
            elif fault["on"] != "cpl":
                case.mem.write_errors.append((lo, hi, resp))

    # run the jobs ring by ring, each ring in order
    results = {job.RING_DEC: [], job.RING_ENC: []}
    for ring, infos in per_ring.items():
        for info in infos:
            if not info.get("again"):
                case.mem.write(info["slot"], np.frombuffer(job.pack_descriptor(info["fields"]), np.uint8))
            for _, lo, hi, resp in info.get("late_errors", []):
                case.mem.read_errors.append((lo, hi, resp))
            resp = case.mem.read_response(info["slot"], job.DESC_BYTES)
            if resp:
                result = job.fetch_error(ring, info["index"], resp)
            else:
                fields = job.unpack_descriptor(case.mem.read(info["slot"], job.DESC_BYTES))
                run = job.decode_job if ring == job.RING_DEC else job.encode_job
                result = run(fields, case.mem, info["index"], case.build)
            for addr, data in result.writes:
                case.mem.write(addr, data)
                case.undefined.write(addr, np.zeros(len(data), dtype=np.uint8))
            for addr, length in result.undefined:
                case.undefined.write(addr, np.ones(length, dtype=np.uint8))
            info["result"] = result
            results[ring].append(result)

    # The model ran on the clean descriptors, the block reads them with noise
    noisy_bits = 0
    for info in jobs:
        kinds = info["spec"].get("noise", [])
        if kinds and not info.get("again"):
            check_noise_layout()
            noisy, flipped = add_noise(case, info, job.pack_descriptor(info["fields"]), kinds)
            if info.get("refill"):
                info["noisy"] = noisy
            else:
                case.preload.append((info["slot"], noisy))
            noisy_bits += flipped
    if noisy_bits:
        defn.setdefault("notes", []).append(f"{noisy_bits} descriptor bits differ from the clean descriptors.")

    os.makedirs(outdir, exist_ok=True)
    for info in jobs:
        if info.get("refill"):
            raw = info.get("noisy", np.frombuffer(job.pack_descriptor(info["fields"]), np.uint8))
            write_hex(os.path.join(outdir, f"desc_{info['number']}.hex"), [(info["slot"], raw)])
    write_hex(os.path.join(outdir, "mem.hex"), merge(case.preload))
    write_expect(os.path.join(outdir, "expect.hex"), case)
    write_cpl(os.path.join(outdir, "cpl.txt"), results)
    write_setup(os.path.join(outdir, "setup.txt"), case, jobs, sizes, bases, cpl_log2, cpl_base, errors)
    write_info(os.path.join(outdir, "info.txt"), case, jobs, sizes, cpl_log2)
    return case, jobs


# =============================================================================
# Output files
# =============================================================================

def merge(regions):
    """Later regions win where they overlap."""
    image = job.Memory()
    spans = []
    for addr, data in regions:
        image.write(addr, data)
        spans.append((addr, addr + len(data)))
    spans.sort()
    merged = []
    for lo, hi in spans:
        if merged and lo <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], hi)
        else:
            merged.append([lo, hi])
    return [(lo, image.read(lo, hi - lo)) for lo, hi in merged]


def hex_lines(addr, data):
    for pos in range(0, len(data), LINE_BYTES):
        chunk = bytes(data[pos:pos + LINE_BYTES])
        yield f"{addr + pos:012x} {chunk.hex()}"


def write_hex(path, regions):
    with open(path, "w") as out:
        for addr, data in regions:
            for line in hex_lines(addr, data):
                out.write(line + "\n")


def write_expect(path, case):
    regions = []
    for addr, data in merge([(a, np.zeros(n, np.uint8)) for a, n in case.checked]):
        length = len(data)
        content = case.mem.read(addr, length)
        undefined = case.undefined.read(addr, length)
        pos = 0
        while pos < length:
            if undefined[pos]:
                pos += 1
                continue
            end = pos
            while end < length and not undefined[end]:
                end += 1
            regions.append((addr + pos, content[pos:end]))
            pos = end
    write_hex(path, regions)


def write_cpl(path, results):
    with open(path, "w") as out:
        for ring in (job.RING_DEC, job.RING_ENC):
            for result in results[ring]:
                out.write(f"{ring} {result.record(phase=0).hex()}\n")


def write_setup(path, case, jobs, sizes, bases, cpl_log2, cpl_base, errors):
    defn = case.defn
    build = " ".join(f"{name.upper()}_EN={int(on)}" for name, on in case.build.items())
    lines = [f"# case {case.name}, build {build}", "# completion ring"]
    lines += [f"W {REG_CPL_BASE_LO:03x} {cpl_base & 0xFFFFFFFF:08x}",
              f"W {REG_CPL_BASE_HI:03x} {cpl_base >> 32:08x}",
              f"W {REG_CPL_SIZE:03x} {cpl_log2:08x}"]
    for ring, label in ((job.RING_DEC, "decode ring"), (job.RING_ENC, "encode ring")):
        base_lo, base_hi, size, _, _ = RING_REGS[ring]
        lines += [f"# {label}",
                  f"W {base_lo:03x} {bases[ring] & 0xFFFFFFFF:08x}",
                  f"W {base_hi:03x} {bases[ring] >> 32:08x}",
                  f"W {size:03x} {sizes[ring]:08x}"]
    lines += ["# interrupts",
              f"W {REG_COAL_COUNT:03x} {defn['coal_count']:08x}",
              f"W {REG_COAL_TIMEOUT:03x} {defn['coal_timeout']:08x}",
              f"W {REG_IRQ_MASK:03x} {defn['irq_mask']:08x}"]
    if errors:
        lines.append("# injected errors")
        for kind, lo, hi, resp in errors:
            lines.append(f"{kind} {lo:012x} {hi:012x} {RESP_NAMES[resp]}")

    # enables, then doorbells in the order the case asks for
    lines += ["# enables",
              f"W {RING_REGS[job.RING_DEC][3]:03x} 00000001",
              f"W {RING_REGS[job.RING_ENC][3]:03x} 00000001",
              "# doorbells"]
    produced = {job.RING_DEC: 0, job.RING_ENC: 0}
    written = dict(produced)
    sizes = dict(sizes)
    cpl_start = 0

    def doorbells():
        for ring in (job.RING_DEC, job.RING_ENC):
            if produced[ring] != written[ring]:
                lines.append(f"W {RING_REGS[ring][4]:03x} {produced[ring] % (1 << sizes[ring]):08x}")
                written[ring] = produced[ring]

    # A paused ring is enabled again before any other register event, after
    # the jobs its pause covers and before every WAIT
    paused = {}

    def resume(force=False):
        for ring in list(paused):
            paused[ring] -= 1
            if force or paused[ring] <= 0:
                lines.append(f"W {RING_REGS[ring][3]:03x} 00000001")
                del paused[ring]

    for submitted, info in enumerate(jobs, start=1):
        spec = info["spec"]
        event = spec.get("csr")
        resume(force=bool(event))
        if info.get("refill"):
            lines.append(f"LOAD desc_{info['number']}.hex")
        for kind, lo, hi, resp in info.get("late_errors", []):
            lines.append(f"{kind} {lo:012x} {hi:012x} {RESP_NAMES[resp]}")
        produced[info["ring"]] += 1
        if defn.get("doorbell", "each") == "each":
            doorbells()
        if event:
            lines += csr_lines(event, written, sizes, cpl_log2)
            if event["kind"] == "pause":
                paused[ring_code(event["ring"])] = event.get("jobs", 1)
        if spec.get("wait_after"):
            resume(force=True)
            doorbells()
            records = submitted - cpl_start
            lines += [f"WAIT {submitted}", f"W {REG_CPL_CONS:03x} {records % (1 << cpl_log2):08x}"]
            lines += drain_lines(spec.get("drain_writes", {}), records, cpl_log2)
        if "move_to" in info:
            target, base, log2 = info["move_to"]
            lines += move_lines(target, base, log2)
            if target == "cpl":
                cpl_log2, cpl_start = log2, submitted
            else:
                sizes[target] = log2
                produced[target] = written[target] = 0
    resume(force=True)
    doorbells()
    if not jobs[-1]["spec"].get("wait_after"):
        lines += ["# drain", f"WAIT {len(jobs)}",
                  f"W {REG_CPL_CONS:03x} {(len(jobs) - cpl_start) % (1 << cpl_log2):08x}"]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def ring_code(name):
    return job.RING_ENC if name == "enc" else job.RING_DEC


def csr_lines(event, written, sizes, cpl_log2):
    """Set-up lines of one register event during traffic."""
    kind = event["kind"]
    ring = ring_code(event.get("ring", "dec"))
    base_lo, base_hi, size, ctrl, prod = RING_REGS[ring]
    lines = [f"# register event {kind}"]
    if kind == "doorbell_again":
        lines.append(f"W {prod:03x} {written[ring] % (1 << sizes[ring]):08x}")
    elif kind == "bad_doorbell":
        # BAD_DB is cleared with ENABLE kept set
        lines += [f"W {prod:03x} {event['value']:08x}", f"W {ctrl:03x} 00000101"]
    elif kind == "ignored_setup":
        offsets = {"size": size, "base_lo": base_lo, "base_hi": base_hi, "cpl_size": REG_CPL_SIZE,
                   "cpl_base_lo": REG_CPL_BASE_LO, "cpl_base_hi": REG_CPL_BASE_HI}
        lines.append(f"W {offsets[event['reg']]:03x} {event['value']:08x}")
    elif kind == "bad_cpl_cons":
        lines.append(f"W {REG_CPL_CONS:03x} {event['value']:08x}")
    elif kind == "pause":
        lines.append(f"W {ctrl:03x} 00000000")
    else:
        raise ValueError(f"unknown register event {kind}")
    return lines


def move_lines(target, base, log2):
    """A ring moved on a drained block, with its rings disabled while the new layout is written."""
    if target == "cpl":
        offsets = (REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE)
        controls = [RING_REGS[job.RING_DEC][3], RING_REGS[job.RING_ENC][3]]
    else:
        offsets = RING_REGS[target][:3]
        controls = [RING_REGS[target][3]]
    lines = [f"# move of the {'completion' if target == 'cpl' else 'descriptor'} ring"]
    lines += [f"W {ctrl:03x} 00000000" for ctrl in controls]
    lines += [f"W {offsets[0]:03x} {base & 0xFFFFFFFF:08x}", f"W {offsets[1]:03x} {base >> 32:08x}",
              f"W {offsets[2]:03x} {log2:08x}"]
    lines += [f"W {ctrl:03x} 00000001" for ctrl in controls]
    return lines


def drain_lines(writes, submitted, cpl_log2):
    """Coalescing writes and an ignored consumer index on the empty completion ring."""
    lines = []
    for name, offset in (("coal_count", REG_COAL_COUNT), ("coal_timeout", REG_COAL_TIMEOUT),
                         ("irq_mask", REG_IRQ_MASK)):
        if name in writes:
            lines.append(f"W {offset:03x} {writes[name]:08x}")
    if writes.get("cons_ahead"):
        ahead = (submitted + writes["cons_ahead"]) % (1 << cpl_log2)
        lines.append(f"W {REG_CPL_CONS:03x} {ahead:08x}")
    return lines


STATUS_NAMES = ["OK", "BAD_FIELD", "UNSUPPORTED", "BAD_TABLE", "DMA_ERR", "FETCH_ERR"]


def write_info(path, case, jobs, sizes, cpl_log2):
    defn = case.defn
    build = " ".join(f"{name.upper()}_EN={int(on)}" for name, on in case.build.items())
    lines = [
        f"case {case.name}",
        f"seed {defn.get('seed', case.name)} = {case.seed}",
        f"build {build}",
        f"rings decode 2^{sizes[job.RING_DEC]} encode 2^{sizes[job.RING_ENC]} completion 2^{cpl_log2}",
        f"llr quantisation: LLR = clip(round(gain * 2 y / sigma^2), -128, 127), BPSK 0 -> +1, "
        f"sigma^2 = 1 / (2 (K/E) Eb/N0), default Eb/N0 {defn['ebn0_db']} dB, gain {defn['llr_gain']}",
        "",
        "job ring index tag       K     M  m fb ff ilv E     k0    harq soft half crc  "
        "status      detail used stop flips",
    ]
    for info in jobs:
        d = info["fields"]
        r = info["result"]
        windows = resolve_windows(d["k"], d.get("windows", 0)) if info["ring"] == job.RING_DEC else 0
        lines.append(
            f"{info['number']:<3} {info['ring']:<4} {info['index']:<5} {d['tag']:08x}  "
            f"{d['k']:<5} {windows:<2} {d['memory']:<2} {d['poly_fb']:x}  {d['poly_ff']:x}  "
            f"{d['ilv_mode']:<3} {d['e']:<5} {d['k0']:<5} {d.get('harq_mode', 0):<4} "
            f"{d.get('soft_out', 0):<4} {d.get('half_limit', 0):<4} {d.get('crc_len', 0):<4} "
            f"{STATUS_NAMES[r.status]:<11} {r.detail:02x}     {r.half_used:<4} {r.stop_reason:<4} {r.flips}")
    notes = list(defn.get("notes", []))
    for info in jobs:
        if "move_to" in info:
            target, base, log2 = info["move_to"]
            name = "completion" if target == "cpl" else ("decode" if target == job.RING_DEC else "encode")
            notes.append(f"After job {info['number']} the {name} ring moves to {base:012x}, 2^{log2} entries.")
    if notes:
        lines += [""] + notes
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Write one testbench case directory.")
    parser.add_argument("definition", help="case definition (JSON), or the seed name with --soak")
    parser.add_argument("outdir", help="case directory to write")
    parser.add_argument("--soak", action="store_true",
                        help="draw a soak case and its plusargs (plusargs.txt) from the seed name")
    parser.add_argument("--build", choices=("default", "minimal"), default="default")
    parser.add_argument("--wide", action="store_true",
                        help="with --soak, also draw register events and wider settings")
    parser.add_argument("--free", action="store_true",
                        help="with --soak, give the memory every freedom of the testbench")
    parser.add_argument("--seed", help="seed string in place of the one of the definition")
    args = parser.parse_args()
    if args.soak:
        definition, abandoned = soak_definition(args.definition, args.build, args.wide)
        reset_dir = None
        input_point = False
        if abandoned:
            reset_dir = os.path.join(args.outdir, "abandoned")
            _, dropped = generate(abandoned, reset_dir)

            # A reset on input beats needs a first decode job that reads them
            decodes = [info for info in dropped if info["ring"] == job.RING_DEC]
            input_point = bool(decodes) and decodes[0]["result"].status == job.ST_OK
        case, jobs = generate(definition, args.outdir)

        # The job list as a plain definition, for cutting a failing seed down
        listed = {key: value for key, value in case.defn.items() if key != "soak"}
        listed["jobs"] = [info["spec"] for info in jobs]
        with open(os.path.join(args.outdir, "definition.json"), "w") as out:
            json.dump(listed, out, indent=1)
        with open(os.path.join(args.outdir, "plusargs.txt"), "w") as out:
            # The build without options overlaps too few reads to interleave
            plusargs = soak_plusargs(args.definition, reset_dir, interleave=args.build == "default",
                                     input_point=input_point, wide=args.wide, free=args.free)
            out.write(" ".join(plusargs) + "\n")
        return
    with open(args.definition) as src:
        definition = json.load(src)
    definition.setdefault("name", os.path.splitext(os.path.basename(args.definition))[0])
    if args.seed:
        definition["seed"] = args.seed
    generate(definition, args.outdir)


if __name__ == "__main__":
    main()
