#!/usr/bin/env python3
# =============================================================================
# enc_vectors.py : encoder unit test jobs and expected bytes from the model
# =============================================================================

import argparse
import os
import sys
from math import gcd

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ptd_model import job, ratematch  # noqa: E402
from ptd_model.qpp import qpp_coefficients, radical  # noqa: E402

BEAT_BYTES  = 32
GUARD_BYTES = 64
BASE_ADDR   = 0x1_0000_0000
K_CHOICES   = [40, 48, 504, 3080, 6144]

FB_CHOICES = {2: [5, 7], 3: [9, 11, 13, 15]}


# =============================================================================
# Memory layout
# =============================================================================

class Allocator:
    """Buffers at random byte offsets, a guard of two beats apart."""

    def __init__(self, rng):
        self.rng = rng
        self.next = BASE_ADDR

    def take(self, size):
        addr = self.next + int(self.rng.integers(0, BEAT_BYTES))
        self.next = addr + size + GUARD_BYTES
        self.next += (-self.next) % BEAT_BYTES
        return addr


# =============================================================================
# Job parameters
# =============================================================================

def random_qpp(rng, k):
    """Valid coefficients, with f2 = 0 (a linear interleaver) now and then."""
    rad = radical(k)
    f2 = rad * int(rng.integers(1, k // rad)) if k > rad and rng.random() > 0.15 else 0
    f1 = int(rng.integers(1, k)) | 1
    while gcd(f1, k) != 1:
        f1 = (f1 + 2) % k
    return f1, f2


def random_mask(rng, sparse=False):
    period = int(rng.integers(1, 33))
    if sparse:
        mask = 1 << int(rng.integers(0, period))
    else:
        mask = int(rng.integers(0, 1 << 32))
        mask |= 1 << int(rng.integers(0, period))
    return mask & 0xFFFFFFFF, period


def descriptor(rng, alloc, k, memory=None, e=None, k0=None, table=False, mask=None, qpp=None):
    memory = memory if memory is not None else int(rng.choice([2, 3]))
    ncb = ratematch.ncb_of(k, memory)
    e_min = -(-20 * k // 19)
    if e is None:
        e = int(rng.integers(e_min, 5 * k + 1))
    if k0 is None:
        k0 = int(rng.integers(0, ncb))
    punct_mask, punct_period = mask if mask is not None else random_mask(rng)
    f1, f2 = qpp if qpp is not None else random_qpp(rng, k)
    d = dict(
        tag=int(rng.integers(0, 1 << 32)), op=job.OP_ENCODE, k=k, memory=memory,
        poly_fb=int(rng.choice(FB_CHOICES[memory])),
        poly_ff=int(rng.integers(1, 1 << (memory + 1))),
        ilv_mode=1 if table else 0, f1=f1, f2=f2, e=e, k0=k0,
        punct_mask=punct_mask, punct_period=punct_period)
    d["in_addr"] = alloc.take(k // 8)
    d["table_addr"] = alloc.take(2 * k) if table else int(rng.integers(0, 1 << 40))
    d["out_addr"] = alloc.take(-(-e // 8))
    return d


def one_bank_table(rng, k):
    """Values grouped by residue mod 8, so most groups aim at one bank."""
    values = np.arange(k)
    order = np.concatenate([rng.permutation(values[values % 8 == r]) for r in range(8)])
    return order


# =============================================================================
# Vector file
# =============================================================================

class Test:
    def __init__(self, name, seed, latency=(1, 40), ready=70, gap=30, write=None):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.alloc = Allocator(self.rng)
        self.mem = job.Memory()
        self.jobs = []
        self.latency = latency
        self.ready = ready
        self.gap = gap
        self.write_port = write

    def load_input(self, d, bits=None):
        k = d["k"]
        if bits is None:
            bits = self.rng.integers(0, 2, k, dtype=np.uint8)
        self.mem.write(d["in_addr"], job.pack_bits(bits))

    def load_table(self, d, pi):
        self.mem.write(d["table_addr"], np.asarray(pi, dtype="<u2").view(np.uint8))

    def add(self, d, token_status=None, token_detail=0):
        """Append a job; its expected outcome comes from the model."""
        index = len(self.jobs)
        if token_status is None:
            result = job.encode_job(d, self.mem, index)
            token_status, token_detail = job.ST_OK, 0
        else:
            result = job.JobResult(ring=job.RING_ENC, index=index, tag=d["tag"])
            result.fail(token_status, token_detail)
        expected = b""
        if result.status == job.ST_OK:
            (addr, data), = result.writes
            assert addr == d["out_addr"]
            expected = bytes(data)
        self.jobs.append((d, token_status, token_detail, result, expected))

    def write(self, path):
        with open(path, "w") as out:
            out.write(f"config {self.latency[0]} {self.latency[1]} {self.ready} {self.gap}\n")
            if self.write_port is not None:
                out.write("write {} {} {}\n".format(*self.write_port))
            for kind, ranges in (("r", self.mem.read_errors), ("w", self.mem.write_errors)):
                for lo, hi, resp in ranges:
                    out.write(f"error {kind} {lo:x} {hi:x} {resp}\n")
            for d, status, detail, result, expected in self.jobs:
                fields = [d["tag"], d["k"], d["memory"], d["poly_fb"], d["poly_ff"], d["ilv_mode"],
                          d["f1"], d["f2"], d["e"], d["k0"], d["punct_mask"], d["punct_period"]]
                out.write("job " + " ".join(f"{v:x}" for v in fields))
                out.write(f" {d['in_addr']:x} {d['table_addr']:x} {d['out_addr']:x}")
                out.write(f" {status:x} {detail:x} {result.status:x} {result.detail:x}"
                          f" {len(expected):x}\n")
                for label, addr, size in (("in", d["in_addr"], d["k"] // 8),
                                          ("tbl", d["table_addr"], 2 * d["k"] if d["ilv_mode"] else 0)):
                    data = self.mem.read(addr, size)
                    out.write(f"{label} {size:x} " + " ".join(f"{b:02x}" for b in data) + "\n")
                out.write(f"out {len(expected):x} " + " ".join(f"{b:02x}" for b in expected) + "\n")
            out.write("end\n")


# =============================================================================
# Tests
# =============================================================================

def test_basic(t):
    for _ in range(3):
        d = descriptor(t.rng, t.alloc, 40, memory=3)
        t.load_input(d)
        t.add(d)


def test_sizes(t):
    for k in K_CHOICES:
        for memory in (2, 3):
            d = descriptor(t.rng, t.alloc, k, memory=memory)
            t.load_input(d)
            t.add(d)


def test_rates(t):
    for k in K_CHOICES:
        memory = int(t.rng.choice([2, 3]))
        ncb = ratematch.ncb_of(k, memory)
        e_min = -(-20 * k // 19)
        cases = [
            dict(e=e_min, mask=random_mask(t.rng, sparse=True), k0=k + 2 * memory),
            dict(e=5 * k, mask=random_mask(t.rng, sparse=True), k0=ncb - 1),
            dict(e=5 * k, mask=(0xFFFFFFFF, 32), k0=k),
            dict(e=e_min, mask=(1, 1), k0=0),
            dict(e=int(t.rng.integers(e_min, 5 * k + 1)), mask=random_mask(t.rng),
                 k0=int(t.rng.integers(k, k + 2 * memory))),
        ]
        for case in cases:
            d = descriptor(t.rng, t.alloc, k, memory=memory, **case)
            t.load_input(d)
            t.add(d)


def test_table(t):
    for k in (40, 504, 3080, 6144):
        d = descriptor(t.rng, t.alloc, k, table=True)
        t.load_input(d)
        t.load_table(d, t.rng.permutation(k))
        t.add(d)
        d = descriptor(t.rng, t.alloc, k, table=True)
        t.load_input(d)
        t.load_table(d, one_bank_table(t.rng, k))
        t.add(d)
    # a QPP job between table jobs
    d = descriptor(t.rng, t.alloc, 504)
    t.load_input(d)
    t.add(d)
    # repeated entry, entry out of range, failed table read
    for fault in ("repeat", "range", "read"):
        k = int(t.rng.choice([48, 504, 3080]))
        d = descriptor(t.rng, t.alloc, k, table=True)
        t.load_input(d)
        pi = t.rng.permutation(k)
        if fault == "repeat":
            pi[int(t.rng.integers(0, k))] = pi[int(t.rng.integers(0, k))]
        elif fault == "range":
            pi[int(t.rng.integers(0, k))] = int(t.rng.integers(k, 1 << 16))
        t.load_table(d, pi)
        if fault == "read":
            lo = d["table_addr"] + int(t.rng.integers(0, 2 * k))
            lo -= lo % BEAT_BYTES
            t.mem.read_errors.append((lo, lo + BEAT_BYTES, job.RESP_SLVERR))
        t.add(d)
        d = descriptor(t.rng, t.alloc, k)
        t.load_input(d)
        t.add(d)


def test_errors(t):
    plan = [("input", job.RESP_SLVERR), ("good", 0), ("input", job.RESP_DECERR), ("good", 0),
            ("output", job.RESP_SLVERR), ("good", 0), ("token", job.FLD_K), ("good", 0),
            ("output", job.RESP_DECERR), ("token", job.FLD_QPP), ("input", job.RESP_SLVERR),
            ("good", 0)]
    for kind, code in plan:
        k = int(t.rng.choice(K_CHOICES))
        d = descriptor(t.rng, t.alloc, k)
        t.load_input(d)
        if kind == "input":
            lo = d["in_addr"] + int(t.rng.integers(0, k // 8))
            lo -= lo % BEAT_BYTES
            t.mem.read_errors.append((lo, lo + BEAT_BYTES, code))
        elif kind == "output":
            size = -(-d["e"] // 8)
            lo = d["out_addr"] + int(t.rng.integers(0, size))
            lo -= lo % BEAT_BYTES
            t.mem.write_errors.append((lo, lo + BEAT_BYTES, code))
        if kind == "token":
            # A job that failed its checks reaches the encoder with its status
            bad = dict(d)
            if code == job.FLD_K:
                bad["k"] = k + 4
            else:
                bad["f1"] = 2
            status, detail = job.check_descriptor(bad, job.RING_ENC)
            assert status == job.ST_BAD_FIELD and detail == code
            t.add(bad, token_status=status, token_detail=detail)
        else:
            t.add(d)


def read_error(t, d, code):
    k = d["k"]
    lo = d["in_addr"] + int(t.rng.integers(0, k // 8))
    lo -= lo % BEAT_BYTES
    t.mem.read_errors.append((lo, lo + BEAT_BYTES, code))


def test_rows(t):
    """Failed input reads between full-size jobs, whose rows fill the ring."""
    for failing in (False, True, False, False, True, True, False, False):
        d = descriptor(t.rng, t.alloc, 6144)
        t.load_input(d)
        if failing:
            read_error(t, d, job.RESP_SLVERR)
        t.add(d)


def test_tblerr(t):
    """Table reads failing early and late, each with QPP jobs queued behind."""
    for k, beat in ((504, 5), (504, 0), (3080, 300), (48, 5)):
        d = descriptor(t.rng, t.alloc, k, table=True)
        t.load_input(d)
        t.load_table(d, t.rng.permutation(k))
        lo = d["table_addr"] + min(beat * BEAT_BYTES, 2 * k - 1)
        lo -= lo % BEAT_BYTES
        t.mem.read_errors.append((lo, lo + BEAT_BYTES, job.RESP_SLVERR))
        t.add(d)
        for _ in range(2):
            d = descriptor(t.rng, t.alloc, int(t.rng.choice([504, 1024, 40])))
            t.load_input(d)
            t.add(d)


def test_mixed(t):
    for _ in range(24):
        k = int(t.rng.choice(K_CHOICES + [56, 112, 1024, 2048, 6136]))
        table = t.rng.random() < 0.25
        d = descriptor(t.rng, t.alloc, k, table=table,
                       mask=random_mask(t.rng, sparse=t.rng.random() < 0.3))
        t.load_input(d)
        if table:
            t.load_table(d, t.rng.permutation(k))
        t.add(d)


def failed_token(t, k):
    """A job that failed its K check reaches the encoder with its status."""
    d = descriptor(t.rng, t.alloc, k)
    t.load_input(d)
    bad = dict(d)
    bad["k"] = k + 4
    status, detail = job.check_descriptor(bad, job.RING_ENC)
    assert status == job.ST_BAD_FIELD and detail == job.FLD_K
    t.add(bad, token_status=status, token_detail=detail)


def beat_end_k0(t, k, memory, e, mask, period):
    """K0 at which the last of E bits closes a beat and a 64-position word.

    The E-th visited position is followed in the buffer by no transmitted
    position of the same word, so the scan has no bit left in that word.
    """
    positions = ratematch.transmitted_positions(k, memory, mask, period)
    count = len(positions)
    starts = []
    for start in range(count):
        end = (start + e) % count
        last = positions[(end - 1) % count]
        if end == 0 or positions[end] // 64 != last // 64:
            starts.append(int(positions[start]))
    return int(t.rng.choice(starts))


def test_edges(t):
    """Table-mode jobs whose input read fails, and outputs that end on a beat."""
    for table_fails in (False, True, False):
        k = int(t.rng.choice([48, 504, 3080]))
        d = descriptor(t.rng, t.alloc, k, table=True)
        t.load_input(d)
        t.load_table(d, t.rng.permutation(k))
        read_error(t, d, job.RESP_SLVERR if table_fails else job.RESP_DECERR)
        if table_fails:
            lo = d["table_addr"] + int(t.rng.integers(0, 2 * k))
            lo -= lo % BEAT_BYTES
            t.mem.read_errors.append((lo, lo + BEAT_BYTES, job.RESP_SLVERR))
        t.add(d)
        d = descriptor(t.rng, t.alloc, k, table=True)
        t.load_input(d)
        t.load_table(d, t.rng.permutation(k))
        t.add(d)
        d = descriptor(t.rng, t.alloc, int(t.rng.choice([40, 504])))
        t.load_input(d)
        t.add(d)

    # E a multiple of 256 bits
    for k, memory, mask, e in ((56, 2, (1, 1), 256), (504, 3, (1, 1), 768),
                               (504, 2, (0x5, 3), 1280), (3080, 3, None, 4096),
                               (6144, 3, (0xFFFFFFFF, 32), 30720), (6144, 2, None, 7168)):
        mask = mask if mask is not None else random_mask(t.rng)
        k0 = beat_end_k0(t, k, memory, e, *mask)
        d = descriptor(t.rng, t.alloc, k, memory=memory, e=e, k0=k0, mask=mask)
        t.load_input(d)
        t.add(d)


def test_backlog(t):
    """Write responses late enough to fill the completion queue, failed jobs among them."""
    for _ in range(3):
        for _ in range(9):
            d = descriptor(t.rng, t.alloc, int(t.rng.choice([40, 48, 56])))
            t.load_input(d)
            t.add(d)
        failed_token(t, 40)
        d = descriptor(t.rng, t.alloc, 6144, e=5 * 6144, k0=0, mask=(0xFFFFFFFF, 32))
        t.load_input(d)
        t.add(d)
        failed_token(t, 504)
        failed_token(t, 40)
        for _ in range(3):
            d = descriptor(t.rng, t.alloc, 40)
            t.load_input(d)
            t.add(d)


def test_tokerr(t):
    """Failed jobs between a long input read and an input read that fails at once.

    The error beat of the next read is on the port while the failed job leaves
    the load stage, and must not be taken as its outcome.
    """
    for k in (6144, 3080, 6144, 504):
        d = descriptor(t.rng, t.alloc, k)
        t.load_input(d)
        t.add(d)
        failed_token(t, int(t.rng.choice([40, 504])))
        d = descriptor(t.rng, t.alloc, 40)
        t.load_input(d)
        read_error(t, d, job.RESP_SLVERR)
        t.add(d)
        d = descriptor(t.rng, t.alloc, 504)
        t.load_input(d)
        t.add(d)


def test_slowout(t):
    """An output port slower than the rate matcher."""
    for _ in range(6):
        k = int(t.rng.choice([3080, 6144]))
        d = descriptor(t.rng, t.alloc, k, e=5 * k, mask=(0xFFFFFFFF, 32))
        t.load_input(d)
        t.add(d)
        d = descriptor(t.rng, t.alloc, int(t.rng.choice([40, 504])))
        t.load_input(d)
        t.add(d)


def setup_free_jobs(t, count):
    """Jobs that need no QPP set-up: K = 41 failing its check, every eighth a table job."""
    for index in range(count):
        if index % 8 == 7:
            d = descriptor(t.rng, t.alloc, 40, table=True)
            t.load_input(d)
            t.load_table(d, t.rng.permutation(40))
            t.add(d)
            continue
        d = descriptor(t.rng, t.alloc, 40)
        t.load_input(d)
        bad = dict(d, k=41)
        status, detail = job.check_descriptor(bad, job.RING_ENC)
        assert status == job.ST_BAD_FIELD and detail == job.FLD_K
        t.add(bad, token_status=status, token_detail=detail)


def test_stale(t):
    """QPP jobs 32 and 64 ring positions apart, with only set-up-free jobs between.

    The first job's input read fails while its set-up runs, so that set-up
    finishes after the job has left the encode stage.
    """
    d = descriptor(t.rng, t.alloc, 40, memory=3, qpp=(17, 30))
    t.load_input(d)
    read_error(t, d, job.RESP_SLVERR)
    t.add(d)
    setup_free_jobs(t, 31)
    for f2, gap in ((10, 0), (30, 31), (10, 63), (20, 0)):
        d = descriptor(t.rng, t.alloc, 40, memory=3, qpp=(17, f2))
        t.load_input(d)
        t.add(d)
        setup_free_jobs(t, gap)


def test_perf(t, k, e, count):
    f1, f2 = qpp_coefficients(k) if k == 6144 else random_qpp(t.rng, k)
    for _ in range(count):
        d = descriptor(t.rng, t.alloc, k, memory=3, e=e, k0=0, mask=(0xFFFFFFFF, 32),
                       qpp=(f1, f2))
        t.load_input(d)
        t.add(d)


TESTS = {
    "basic":   (11, dict(), test_basic),
    "sizes":   (12, dict(), test_sizes),
    "rates":   (13, dict(), test_rates),
    "table":   (14, dict(), test_table),
    "errors":  (15, dict(), test_errors),
    "mixed":   (16, dict(latency=(1, 120), ready=50, gap=50), test_mixed),
    "stream":  (17, dict(latency=(0, 4), ready=100, gap=0), test_mixed),
    "reset":   (22, dict(latency=(1, 60), ready=60, gap=30), test_mixed),
    "perf":    (18, dict(latency=(200, 200), ready=100, gap=0),
                lambda t: test_perf(t, 6144, 18444, 8)),
    "perf504": (19, dict(latency=(200, 200), ready=100, gap=0),
                lambda t: test_perf(t, 504, 531, 32)),
    "fast504": (20, dict(latency=(1, 1), ready=100, gap=0),
                lambda t: test_perf(t, 504, 531, 8)),
    "perf096": (30, dict(latency=(200, 200), ready=100, gap=0),
                lambda t: test_perf(t, 96, 480, 64)),
    "perf128": (31, dict(latency=(200, 200), ready=100, gap=0),
                lambda t: test_perf(t, 128, 480, 64)),
    "perf095": (21, dict(latency=(200, 200), ready=100, gap=0),
                lambda t: test_perf(t, 6144, 6468, 8)),
    "stale":   (29, dict(latency=(12, 16), ready=100, gap=0), test_stale),
    "rows":    (23, dict(latency=(150, 250), ready=100, gap=0), test_rows),
    "tblerr":  (24, dict(latency=(1, 60), ready=70, gap=30), test_tblerr),
    "edges":   (25, dict(), test_edges),
    "backlog": (26, dict(latency=(1, 4), ready=100, gap=0, write=(300, 300, 100)), test_backlog),
    "tokerr":  (28, dict(latency=(100, 100), ready=100, gap=0), test_tokerr),
    "slowout": (27, dict(latency=(1, 20), ready=100, gap=0, write=(1, 40, 8)), test_slowout),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("tests", nargs="*", default=list(TESTS))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.tests:
        seed, options, build = TESTS[name]
        t = Test(name, seed, **options)
        build(t)
        t.write(os.path.join(args.out, f"{name}.vec"))
        print(f"{name}: {len(t.jobs)} jobs")


if __name__ == "__main__":
    main()
