#!/usr/bin/env python3
# =============================================================================
# gen_seq_cases.py : job sequence cases for the top-level runs
# =============================================================================

import argparse
import json
import os
import random
from math import gcd

from ptd_model.qpp import radical

WRITTEN_BY = "Written by dv/model/gen_seq_cases.py; edit the generator, not this file."
CASE_DIR   = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

# anchor coefficients and rates, taken in turn
QPP      = [(3, 10), (17, 30), (13, 20), (7, 10), (11, 30), (19, 20)]
RATES    = [{"e": 132},
            {"e": 120, "k0": 13},
            {"e": 150, "k0": 70, "punct_period": 5, "punct_mask": "0x1b"},
            {"e": 100, "k0": 131},
            {"e": 200, "k0": 64, "memory": 2, "poly_fb": "0x7", "poly_ff": "0x5"}]

# gap jobs, none of them with anchor coefficients
GAP      = [(21, 10), (23, 20), (27, 30), (29, 10), (31, 20), (33, 30)]
GAP_RATE = {"e": 180, "k0": 99, "punct_period": 3, "punct_mask": "0x5"}

MINIMAL_BUILD = {"encoder": False, "harq": False, "table": False, "soft_out": False}


def write_case(folder, head, jobs, written_by=WRITTEN_BY):
    # one job per line, like the hand-written cases
    head = dict(head, notes=[written_by] + head["notes"])
    text = "{\n"
    for key, value in head.items():
        text += f'  "{key}": {json.dumps(value)},\n'
    text += '  "jobs": [\n'
    text += ",\n".join("    " + json.dumps(job) for job in jobs)
    text += "\n  ]\n}\n"
    with open(os.path.join(folder, f"{head['name']}.json"), "w") as file:
        file.write(text)


def qpp_pick(rng, k, f1_below=400, f2_multiples=60):
    f1 = rng.choice([f for f in range(1, min(k, f1_below), 2) if gcd(f, k) == 1])
    base = radical(k)
    f2 = base * rng.randrange(1, max(2, min(k // base, f2_multiples))) % k
    return f1, f2 or base


def e_pick(rng, k, memory=3):
    low = -(-20 * k // 19)
    return rng.choice([low, 3 * k + 4 * memory, min(5 * k, 65535), rng.randrange(low, 5 * k + 1)])


# =============================================================================
# Set-up after gaps and runs
# =============================================================================

# decode QPP set-up behind gaps of 2^n - 1, 2^n and 2^n + 1 jobs
def qpp_gaps(minimal):
    jobs, turn = [], 0

    def anchor():
        nonlocal turn
        f1, f2 = QPP[turn % len(QPP)]
        jobs.append({"f1": f1, "f2": f2, **RATES[turn % len(RATES)]})
        turn += 1

    if minimal:
        fill = {
            "bad_k":   lambda i: {"k": 41} if i % 2 else {"f1": 2},
            "unsup":   lambda i: [{"table": "random"}, {"harq_mode": 1}, {"ring": "enc"}, {"soft_out": 1}][i % 4],
            "in_err":  lambda i: {**GAP_RATE, "f1": GAP[i % 6][0], "f2": GAP[i % 6][1], "faults": [{"on": "in", "resp": "SLVERR" if i % 2 else "DECERR", "at": 0.5}]},
            "mixed":   lambda i: [{"k": 41}, {"table": "random"}, {"ring": "enc"}, {"faults": [{"on": "in", "at": 0}], "f1": 9, "f2": 30}, {"f1": 2}][i % 5],
        }
        plan = [("bad_k", 31), ("bad_k", 32), ("unsup", 63), ("unsup", 64), ("in_err", 31), ("in_err", 32),
                ("mixed", 127), ("bad_k", 128), ("in_err", 15), ("unsup", 16)]
    else:
        fill = {
            "table":   lambda i: {"table": "random"},
            "bad_k":   lambda i: {"k": 41} if i % 2 else {"f1": 2},
            "in_err":  lambda i: {**GAP_RATE, "f1": GAP[i % 6][0], "f2": GAP[i % 6][1], "faults": [{"on": "in", "resp": "SLVERR" if i % 2 else "DECERR", "at": 0.5}]},
            "bad_tab": lambda i: {"table": "duplicate"},
            "wb_err":  lambda i: {**GAP_RATE, "f1": GAP[(i + 1) % 6][0], "f2": GAP[(i + 1) % 6][1], "harq_mode": 1, "faults": [{"on": "harq_wr", "at": 0.9}]},
            "enc":     lambda i: {"ring": "enc", "f1": GAP[(i + 2) % 6][0], "f2": GAP[(i + 2) % 6][1]},
            "mixed":   lambda i: [{"k": 41}, {"table": "random"}, {"ring": "enc", "f1": 9, "f2": 30}, {"faults": [{"on": "in", "at": 0}], "f1": 9, "f2": 30}, {"table": "duplicate"}, {"f1": 2}][i % 6],
        }
        plan = [("table", 31), ("table", 32), ("bad_k", 63), ("bad_k", 64), ("in_err", 31), ("in_err", 32),
                ("bad_tab", 15), ("bad_tab", 16), ("wb_err", 31), ("wb_err", 32), ("enc", 63), ("enc", 64),
                ("mixed", 127), ("bad_k", 128), ("table", 65), ("in_err", 33)]
    for kind, count in plan:
        anchor()
        jobs += [fill[kind](i) for i in range(count)]
    anchor()
    head = {"name": "seq_qpp_gaps_min" if minimal else "seq_qpp_gaps",
            "notes": ["Decode QPP jobs at K = 40, each with coefficients other than the QPP job before it, behind gaps of 15 to 129 jobs that need no QPP set-up of their own or drop the one they took.",
                      "The gaps hold field errors, UNSUPPORTED jobs (table mode, HARQ, soft output, encode) and failed input reads of QPP jobs." if minimal else
                      "The gaps hold table-mode jobs, field errors, bad tables, failed input reads and failed HARQ write-backs of QPP jobs, and encode jobs."],
            "defaults": {"k": 40, "half_limit": 4, **({"soft_out": 0} if minimal else {})}}
    if minimal:
        head["build"] = MINIMAL_BUILD
    return head, jobs


# decode parameters changed after 2^n jobs of one kind
def dec_params(minimal):
    jobs = []

    def block(count, spec, change):
        jobs.extend(dict(spec) for _ in range(count))
        jobs.append(dict(change))

    soft = {"soft_out": 0} if minimal else {}
    base = {"e": 120, **soft}
    block(16, base, {"e": 132, "k0": 13, **soft})
    block(32, {"e": 132, "k0": 13, **soft}, {"e": 150, "k0": 70, "punct_period": 5, "punct_mask": "0x1b", **soft})
    block(32, base, {"k": 48, "e": 144, **soft})
    block(64, {"k": 48, "e": 144, **soft}, {"k": 40, "e": 120, "windows": 2, **soft})
    block(32, {"windows": 2, **base}, {"windows": 4, **base})
    block(32, {"windows": 4, **base}, {"windows": 1, **base})
    block(32, {"memory": 3, **base}, {"memory": 2, "poly_fb": "0x7", "poly_ff": "0x5", "e": 100, **soft})
    block(32, {"memory": 2, "poly_fb": "0x7", "poly_ff": "0x5", "e": 100, **soft}, {"poly_fb": "0xB", "poly_ff": "0xF", **base})
    block(64, {"half_limit": 2, **base}, {"half_limit": 6, "min_half": 3, **base})
    block(32, {"crc": True, "half_limit": 8, "ebn0_db": 4, **base}, {"half_limit": 8, "ebn0_db": 4, **base})
    block(32, {"half_limit": 8, "stab_en": 1, "ebn0_db": 4, **base}, {"half_limit": 8, "ebn0_db": 4, **base})
    block(16, {"in_shift": 2, "dec_shift": 1, **base}, {"in_shift": -1, **base})
    block(32, {"scale": 16, **base}, {"scale": 8, **base})
    if not minimal:
        block(64, base, {"e": 120, "soft_out": 0})
        block(32, {"e": 120, "soft_out": 0}, base)
        block(32, {"table": "random", **base}, base)
        block(32, base, {"table": "qpp", **base})
        block(16, {"table": "random", **base}, {"table": "reverse", **base})
        # store on its own buffer for 32 jobs, then combine chains of 2^n
        block(32, {"harq_mode": 1, **base}, {"harq_mode": 2, "harq_buffer": "p", "harq_init": "random", **base})
        block(31, {"harq_mode": 2, "harq_buffer": "p", "k0": 40, **base}, {"harq_mode": 1, "harq_buffer": "q", **base})
        block(16, {"harq_mode": 2, "harq_buffer": "q", "e": 200, "k0": 90, **soft}, {"harq_mode": 0, **base})
        block(32, {"harq_mode": 2, "harq_init": "random", **base}, {"harq_mode": 1, **base})
    block(64, base, {"e": 190, "k0": 100, **soft})
    head = {"name": "seq_dec_params_min" if minimal else "seq_dec_params",
            "notes": ["Runs of 16 to 64 decode jobs at K = 40 and 48 with the same parameters, each followed by a job that changes one of them: E and K0, the puncture mask, K, WINDOWS, the code, the iteration limits, the CRC and stability stops, the shifts and SCALE" +
                      ("." if minimal else ", soft output, table against QPP mode and HARQ store against combine.")],
            "defaults": {"k": 40, "half_limit": 4}}
    if minimal:
        head["build"] = MINIMAL_BUILD
    return head, jobs


# encode parameters changed after 2^n jobs, decode ring active beside it
def enc_params():
    jobs = []
    made = 0

    def add(spec):
        nonlocal made
        jobs.append({"ring": "enc", **spec})
        made += 1
        # a decode job beside every eighth encode job
        if made % 8 == 0:
            f1, f2 = QPP[(made // 8) % 6]
            jobs.append({"ring": "dec", "k": 40, "half_limit": 2, "f1": f1, "f2": f2})

    def block(count, spec, change):
        for _ in range(count):
            add(dict(spec))
        add(dict(change))

    block(32, {"e": 120}, {"e": 132, "k0": 13})
    block(64, {"e": 132, "k0": 13}, {"e": 150, "k0": 70, "punct_period": 5, "punct_mask": "0x1b"})
    block(32, {"e": 120}, {"k": 48, "e": 144})
    block(32, {"k": 48, "e": 144}, {"k": 48, "e": 144, "f1": 5, "f2": 36})
    block(64, {"e": 120}, {"memory": 2, "poly_fb": "0x7", "poly_ff": "0x5", "e": 100})
    block(32, {"memory": 2, "poly_fb": "0x7", "poly_ff": "0x5", "e": 100}, {"poly_fb": "0xB", "poly_ff": "0xF", "e": 120})
    block(32, {"table": "random", "e": 120}, {"e": 120, "f1": 17, "f2": 30})
    block(16, {"table": "random", "e": 120}, {"table": "reverse", "e": 120})

    # failed reads and writes of other coefficients
    block(31, {"f1": 13, "f2": 20, "e": 120, "faults": [{"on": "in", "at": 0}]}, {"f1": 7, "f2": 10, "e": 120})
    block(32, {"f1": 11, "f2": 30, "e": 120, "faults": [{"on": "out", "at": 0.5}]}, {"f1": 19, "f2": 20, "e": 120})
    block(63, {"f1": 13, "f2": 20, "e": 120, "faults": [{"on": "in", "at": 0}]}, {"f1": 3, "f2": 10, "e": 120})

    # K = 6,144 between small jobs, so the 64-row input ring wraps inside a job
    block(16, {"e": 120}, {"k": 6144, "e": 18444})
    block(5, {"k": 6144, "e": 18444, "k0": 1000}, {"k": 504, "e": 1600})
    block(32, {"k": 504, "e": 1600}, {"k": 6144, "e": 30720, "k0": 18000})
    block(64, {"e": 120}, {"e": 200, "k0": 30})
    head = {"name": "seq_enc_params",
            "notes": ["Runs of 16 to 64 encode jobs with the same parameters, each followed by a job that changes one of them: E and K0, the puncture mask, K, the QPP coefficients at one K, the code and table against QPP mode.",
                      "Failed input reads and output writes of QPP jobs with other coefficients, and K = 6,144 jobs between small ones. A decode job of new QPP coefficients follows every eighth encode job."]}
    return head, jobs


# table jobs with a new random table behind gaps of fillers
def table_gap_jobs(fillers):
    jobs = []
    for make in fillers:
        for gap in (0, 1, 2, 3, 4, 7, 8, 15, 16):
            jobs.append({"table": "random", **RATES[len(jobs) % 5]})
            jobs += [{**GAP_RATE, **make(i)} for i in range(gap)]
    for gap in (31, 32, 63, 64):
        jobs.append({"table": "random", **RATES[len(jobs) % 5]})
        jobs += [{**GAP_RATE, **fillers[i % len(fillers)](i)} for i in range(gap)]
    jobs.append({"table": "random", **RATES[len(jobs) % 5]})
    return jobs


# decoder table slots behind failed and bad table jobs
def table_slots():
    jobs = table_gap_jobs([
        lambda i: {"table": "duplicate"},
        lambda i: {"table": "range"},
        lambda i: {"table": "random", "faults": [{"on": "table", "at": 0.5 if i % 2 else 0}]},
        lambda i: {"table": "random", "faults": [{"on": "in", "at": 0.3}]},
        lambda i: {"table": "random", "harq_mode": 1, "faults": [{"on": "harq_wr", "at": 0.6}]},
        lambda i: {"f1": GAP[i % 6][0], "f2": GAP[i % 6][1]},
        lambda i: {"table": "random", "k": 41},
    ])
    head = {"name": "seq_table_slots",
            "notes": ["Table-mode decode jobs at K = 40, each with a random table of its own, behind gaps of 0 to 64 jobs.",
                      "The gaps hold bad tables, failed table reads, table jobs whose input read or HARQ write-back fails, QPP jobs and table jobs with a field error."],
            "cpl_ring_log2": 3,
            "defaults": {"k": 40, "half_limit": 4}}
    return head, jobs


# encode table jobs behind failed reads
def enc_tables():
    jobs = table_gap_jobs([
        lambda i: {"table": "random", "faults": [{"on": "in", "at": 0}]},
        lambda i: {"table": "random", "faults": [{"on": "table", "at": 0.9 if i % 2 else 0}]},
        lambda i: {"table": "duplicate"},
        lambda i: {"f1": GAP[i % 6][0], "f2": GAP[i % 6][1], "faults": [{"on": "in", "at": 0}]},
        lambda i: {"table": "random", "faults": [{"on": "out", "at": 0}]},
        lambda i: {"f1": GAP[i % 6][0], "f2": GAP[i % 6][1]},
    ])
    head = {"name": "seq_enc_tables",
            "notes": ["Table-mode encode jobs at K = 40, each with a random table of its own, behind gaps of 0 to 64 jobs.",
                      "The gaps hold table jobs whose input, table read or output write fails, bad tables and QPP jobs, some of them failing their input read."],
            "cpl_ring_log2": 5,
            "defaults": {"ring": "enc", "k": 40, "e": 120}}
    return head, jobs


# HARQ store and combine behind gaps of other jobs
def harq_gaps():
    jobs = []
    kinds = [
        ("plain",  lambda i, b: {**GAP_RATE, "f1": GAP[i % 6][0], "f2": GAP[i % 6][1]}),
        ("other",  lambda i, b: {"harq_mode": 1 + i % 2, "harq_buffer": f"{b}_o{i % 3}", "k0": 17 * (i % 5)}),
        ("rd_err", lambda i, b: {"harq_mode": 2, "harq_buffer": f"{b}_e{i}", "harq_init": "random", "k0": 60, "faults": [{"on": "harq_rd", "at": 0.5}]}),
        ("wb_err", lambda i, b: {"harq_mode": 1 + i % 2, "harq_buffer": f"{b}_w{i}", "harq_init": "random", "faults": [{"on": "harq_wr", "at": 0.2}]}),
        ("in_err", lambda i, b: {"harq_mode": 2, "harq_buffer": f"{b}_i{i}", "harq_init": "random", "faults": [{"on": "in", "at": 0.1}]}),
        ("field",  lambda i, b: {"harq_mode": 2, "harq_buffer": f"{b}_f{i}", "k": 41}),
    ]
    for kind, make in kinds:
        for gap in (0, 1, 2, 3, 7, 8, 15, 16):
            buffer = f"{kind}{gap}"
            jobs.append({"harq_mode": 1, "harq_buffer": buffer, "k0": 0, "e": 90})
            jobs += [make(i, buffer) for i in range(gap)]
            jobs.append({"harq_mode": 2, "harq_buffer": buffer, "k0": 66, "e": 110})
    for gap in (31, 32, 63, 64):
        buffer = f"long{gap}"
        jobs.append({"harq_mode": 1, "harq_buffer": buffer, "k0": 0, "e": 90})
        jobs += [kinds[i % len(kinds)][1](i, buffer) for i in range(gap)]
        jobs.append({"harq_mode": 2, "harq_buffer": buffer, "k0": 100, "e": 120})
    head = {"name": "seq_harq_gaps",
            "notes": ["HARQ store at K = 40 followed by a combine on the same buffer after gaps of 0 to 64 jobs.",
                      "The gaps hold QPP jobs without HARQ, jobs on other buffers, failed HARQ reads, failed write-backs, failed input reads and field errors."],
            "cpl_ring_log2": 4,
            "defaults": {"k": 40, "half_limit": 4}}
    return head, jobs


# runs of 127 to 256 equal jobs
def long_runs():
    jobs = []
    dec_a = {"half_limit": 2, "e": 120, "k0": 13}
    dec_b = {"half_limit": 3, "f1": 17, "f2": 30, "e": 150, "k0": 70, "punct_period": 5, "punct_mask": "0x1b"}
    enc_a = {"ring": "enc", "e": 120, "k0": 13}
    enc_b = {"ring": "enc", "f1": 17, "f2": 30, "e": 150, "k0": 70, "punct_period": 5, "punct_mask": "0x1b"}
    for count, first, second in ((127, dec_a, dec_b), (128, dec_b, dec_a), (129, dec_a, dec_b), (256, dec_b, dec_a),
                                 (127, enc_a, enc_b), (128, enc_b, enc_a), (256, enc_a, enc_b), (255, enc_b, enc_a)):
        jobs += [dict(first) for _ in range(count)]
        jobs.append(dict(second))

    # both rings, decode changing after 128 and encode after 64
    for n in range(256):
        jobs.append(dict(dec_a if (n // 128) % 2 == 0 else dec_b))
        jobs.append(dict(enc_a if (n // 64) % 2 == 0 else enc_b))
    head = {"name": "seq_long_runs",
            "notes": ["Runs of 127 to 256 equal decode or encode jobs at K = 40, each followed by a job with other QPP coefficients, E, K0 and puncture mask, then both rings at once, the decode ring changing every 128 jobs and the encode ring every 64."],
            "cpl_ring_log2": 6,
            "defaults": {"k": 40}}
    return head, jobs


# jobs behind failed descriptor reads
def fetch_gaps(minimal, once):
    jobs, turn = [], 0

    def anchor(ring):
        nonlocal turn
        f1, f2 = QPP[turn % len(QPP)]
        jobs.append({"ring": ring, "f1": f1, "f2": f2, **RATES[turn % len(RATES)]})
        turn += 1

    rings = ["dec"] if minimal else ["dec", "enc"]
    for gap in (1, 2, 3, 7, 8, 9, 15, 16, 17, 31, 32, 63, 64):
        for ring in rings:
            anchor(ring)
            for i in range(gap):
                fault = {"on": "desc", "resp": "SLVERR" if i % 2 else "DECERR"}
                if i % 3:
                    fault["beat"] = i % 4
                jobs.append({"ring": ring, **GAP_RATE, "f1": GAP[i % 6][0], "f2": GAP[i % 6][1], "faults": [fault]})
    for ring in rings:
        anchor(ring)
    head = {"name": "seq_fetch_gaps" + ("_once" if once else "") + ("_min" if minimal else ""),
            "notes": ["QPP jobs at K = 40, each with coefficients and a rate other than the one before, behind 1 to 64 descriptors whose read fails on one beat or on all four"
                      + (", on the decode ring." if minimal else ", on both rings in turn.")
                      + (" Each ring gets one producer write." if once else "")],
            "cpl_ring_log2": 4,
            "defaults": {"k": 40, "half_limit": 3, **({"soft_out": 0} if minimal else {})}}
    if once:
        head["doorbell"] = "once"
    if minimal:
        head["build"] = MINIMAL_BUILD
    return head, jobs


# =============================================================================
# Geometry changing at every job
# =============================================================================

# decode K, WINDOWS, code, rate and stops
def dec_geometry(minimal):
    rng = random.Random("seq_dec_geometry" + ("_min" if minimal else ""))
    sizes = [40, 48, 64, 104, 256, 512, 1000, 1024, 3080, 6144]
    jobs = []
    for n in range(300):
        if n < 100:
            k = [40, 512, 48, 1024][n % 4]
        elif n < 200:
            k = [6144, 40, 40, 256, 104][n % 5]
        else:
            k = rng.choice(sizes)
        windows = [w for w in (1, 2, 4, 8) if (k // w) % 2 == 0]
        spec = {"k": k, "windows": rng.choice(windows + [0]), "half_limit": rng.choice([1, 2, 3, 4, 6]) if k > 1100 else rng.choice([2, 4, 6, 8])}
        if rng.random() < 0.5:
            spec["f1"], spec["f2"] = qpp_pick(rng, k)
        spec["e"] = e_pick(rng, k)
        if rng.random() < 0.3:
            spec["memory"], spec["poly_fb"], spec["poly_ff"] = 2, "0x7", "0x5"
        spec["k0"] = rng.choice([0, rng.randrange(3 * k + 4 * spec.get("memory", 3))])
        if rng.random() < 0.25:
            spec["crc"] = True
            spec["ebn0_db"] = 3.0
        if rng.random() < 0.2:
            spec["stab_en"] = 1
        spec["soft_out"] = 0 if minimal else rng.choice([0, 1])
        if not minimal and rng.random() < 0.25:
            spec["table"] = rng.choice(["random", "random", "qpp", "reverse"])
        jobs.append(spec)
    head = {"name": "seq_dec_geometry_min" if minimal else "seq_dec_geometry",
            "notes": ["300 decode jobs whose K, WINDOWS, code, QPP coefficients, E, K0 and stop settings change at every job, first in patterns of period 4 and 5 between K = 40 and 6,144, then at random."
                      + ("" if minimal else " Soft output and table mode change as well.")],
            "cpl_ring_log2": 4}
    if minimal:
        head["build"] = MINIMAL_BUILD
    return head, jobs


# encode K, code, rate and puncture mask
def enc_geometry():
    rng = random.Random("seq_enc_geometry")
    sizes = [40, 48, 64, 104, 128, 504, 1000, 2048, 3080, 6144]
    jobs = []
    for n in range(400):
        if n < 100:
            k = [40, 6144, 48, 504][n % 4]
        elif n < 200:
            k = [3080, 40, 40, 128, 104][n % 5]
        else:
            k = rng.choice(sizes)
        spec = {"ring": "enc", "k": k}
        memory = rng.choice([2, 3])
        if memory == 2:
            spec["memory"], spec["poly_fb"], spec["poly_ff"] = 2, rng.choice(["0x7", "0x5"]), rng.choice(["0x5", "0x7", "0x3", "0x6"])
        else:
            spec["poly_fb"], spec["poly_ff"] = rng.choice(["0xD", "0xB", "0x9", "0xF"]), rng.choice(["0xB", "0xD", "0xF", "0x1", "0x8"])
        if rng.random() < 0.5:
            spec["f1"], spec["f2"] = qpp_pick(rng, k)
        spec["e"] = e_pick(rng, k)
        spec["k0"] = rng.choice([0, rng.randrange(3 * k + 4 * memory)])
        if rng.random() < 0.3:
            period = rng.randrange(1, 33)
            spec["punct_period"] = period
            spec["punct_mask"] = hex(rng.randrange(1, 1 << period))
        if rng.random() < 0.2:
            spec["table"] = rng.choice(["random", "qpp", "reverse", "duplicate"])
        if rng.random() < 0.1:
            spec["faults"] = [{"on": rng.choice(["in", "out"]), "at": rng.random()}]
        jobs.append(spec)
        if n % 6 == 5:
            jobs.append({"k": 40, "half_limit": 2, "e": 120})
    head = {"name": "seq_enc_geometry",
            "notes": ["400 encode jobs whose K, code, QPP coefficients, E, K0 and puncture mask change at every job, first in patterns of period 4 and 5 between K = 40 and 6,144, then at random, with table jobs and failed reads and writes among them.",
                      "A short decode job follows every sixth encode job."],
            "cpl_ring_log2": 5}
    return head, jobs


# table jobs, K changing at every job of a ring
def table_sizes():
    rng = random.Random("seq_table_sizes")
    sizes = [6144, 40, 6128, 48, 3080, 1024, 512, 104]
    kinds = ["random", "random", "duplicate", "range", "high_bit", "reverse", "qpp", "swapped_identity"]
    jobs = []
    for n in range(128):
        k = sizes[n % len(sizes)] if n < 64 else rng.choice(sizes)
        kind = kinds[(n * 3) % len(kinds)] if n < 64 else rng.choice(kinds)
        ring = "enc" if (n // 2) % 2 else "dec"
        spec = {"ring": ring, "k": k, "table": kind, "e": e_pick(rng, k)}
        if ring == "dec":
            spec["half_limit"] = 2 if k > 1100 else 4
            spec["soft_out"] = rng.choice([0, 1])
        if rng.random() < 0.15:
            spec["faults"] = [{"on": "table", "at": rng.choice([0.0, 0.5, 0.99])}]
        jobs.append(spec)
    head = {"name": "seq_table_sizes",
            "notes": ["128 table-mode jobs, two decode and two encode jobs in turn, whose K changes at every job of a ring between 40 and 6,144, with good tables, repeated entries, entries of K or more, entries with bit 15 set and failed table reads on the first, a middle or the last beat."],
            "cpl_ring_log2": 4}
    return head, jobs


# =============================================================================
# Rings and drains
# =============================================================================

# rings of different sizes that wrap at different times
def ring_wraps(minimal):
    if minimal:
        dec_slots = [{"f1": 3, "f2": 10}, {"f1": 17, "f2": 30, "k0": 50, "e": 110},
                     {"k": 48, "f1": 5, "f2": 36}, {"f1": 13, "f2": 20, "faults": [{"on": "in", "at": 0.5}]},
                     {"f1": 7, "f2": 10, "windows": 2}, {"f1": 2}, {"f1": 21, "f2": 10, "memory": 2, "poly_fb": "0x7", "poly_ff": "0x5"},
                     {"table": "random"}]
        enc_slots = [{"ring": "enc"}] * 8
        dec_log2, enc_log2, cpl_log2, per = 3, 2, 2, (5, 3)
    else:
        dec_slots = [{"f1": 3, "f2": 10}, {"table": "random"}, {"f1": 17, "f2": 30, "harq_mode": 1},
                     {"f1": 13, "f2": 20, "faults": [{"on": "in", "at": 0.5}]}]
        enc_slots = [{"ring": "enc", "f1": 3, "f2": 10}, {"ring": "enc", "table": "random"},
                     {"ring": "enc", "f1": 17, "f2": 30, "e": 100, "k0": 33}, {"ring": "enc", "f1": 21, "f2": 10, "faults": [{"on": "in", "at": 0}]},
                     {"ring": "enc", "k": 48, "e": 150}, {"ring": "enc", "f1": 13, "f2": 20, "memory": 2, "poly_fb": "0x7", "poly_ff": "0x5"},
                     {"ring": "enc", "table": "duplicate"}, {"ring": "enc", "f1": 9, "f2": 30, "faults": [{"on": "out", "at": 0}]}]
        dec_log2, enc_log2, cpl_log2, per = 2, 3, 3, (3, 7)
    jobs = []
    made = {"dec": 0, "enc": 0}
    slots = {"dec": dec_slots, "enc": enc_slots}
    for _ in range(120):
        batch = {"dec": [], "enc": []}
        for ring, count in zip(("dec", "enc"), per):
            for _ in range(count):
                n = made[ring]
                batch[ring].append(dict(slots[ring][n]) if n < len(slots[ring]) else {"ring": ring, "again": True})
                made[ring] += 1

        # interleave the two rings
        dec, enc, mixed = batch["dec"], batch["enc"], []
        while dec or enc:
            if enc:
                mixed.append(enc.pop(0))
            if dec:
                mixed.append(dec.pop(0))
        mixed[-1]["wait_after"] = True
        jobs += mixed
    head = {"name": "seq_ring_wraps_min" if minimal else "seq_ring_wraps",
            "notes": [f"A decode ring of {1 << dec_log2} slots, an encode ring of {1 << enc_log2} and a completion ring of {1 << cpl_log2}, with {per[0]} decode and {per[1]} encode jobs between drains, so the three rings wrap at different times.",
                      "Every slot keeps its first descriptor, and the slots differ in their coefficients, table mode and failures."],
            "dec_ring_log2": dec_log2, "enc_ring_log2": enc_log2, "cpl_ring_log2": cpl_log2,
            "defaults": {"k": 40, "half_limit": 3, **({"soft_out": 0} if minimal else {})}}
    if minimal:
        head["build"] = MINIMAL_BUILD
    return head, jobs


# HARQ jobs on an idle pipeline, short jobs close behind
def harq_copy():
    rng = random.Random("seq_harq_copy")
    jobs = []
    for n in range(48):
        k = [6144, 1024, 40, 3080][n % 4]
        buffer = f"h{n % 6}_{k}" if n % 5 != 3 else f"failed{n}"
        first = not any(job.get("harq_buffer") == buffer for job in jobs)
        spec = {"k": k, "harq_mode": 1 if first else 2, "harq_buffer": buffer, "half_limit": 1 + n % 3,
                "e": e_pick(rng, k), "k0": rng.choice([0, rng.randrange(3 * k + 12)])}
        if n % 5 == 3:
            spec["faults"] = [{"on": "harq_wr", "at": rng.choice([0.0, 0.5, 1.0])}]
        jobs.append(spec)
        for m in range(n % 4):
            small = rng.choice([40, 48, 104, 512])
            jobs.append({"k": small, "half_limit": 2, "e": e_pick(rng, small),
                         **({"harq_mode": 1} if m == 1 else {}), **({"table": "random"} if m == 2 else {})})
        jobs[-1]["wait_after"] = True
    head = {"name": "seq_harq_copy",
            "notes": ["48 HARQ jobs at K = 40 to 6,144, each the first job after a drain, so the loader fills both channel-store halves, followed by zero to three short jobs.",
                      "Every fifth HARQ job fails its write-back on the first, a middle or the last beat."],
            "cpl_ring_log2": 3}
    return head, jobs


# =============================================================================
# Drawn block sequences
# =============================================================================

def draw_template(rng, ring):
    k = rng.choice([40, 40, 40, 48, 64, 104, 256, 512, 1024, 3080, 6144] if ring == "dec" else [40, 40, 48, 128, 504, 1024, 6144])
    memory = rng.choice([3, 3, 2])
    spec = {"ring": ring, "k": k}
    if memory == 2:
        spec.update(memory=2, poly_fb="0x7", poly_ff="0x5")
    spec["e"] = e_pick(rng, k, memory)
    spec["k0"] = rng.choice([0, rng.randrange(3 * k + 4 * memory)])
    if rng.random() < 0.3:
        period = rng.randrange(1, 33)
        spec["punct_period"] = period
        spec["punct_mask"] = hex(rng.randrange(1, 1 << period))
    if rng.random() < 0.6:
        spec["f1"], spec["f2"] = qpp_pick(rng, k, 200, k)
    if rng.random() < 0.25:
        spec["table"] = rng.choice(["random", "random", "qpp", "reverse", "duplicate", "range", "swapped_identity"])

    # decoder fields
    if ring == "dec":
        spec["windows"] = rng.choice([w for w in (0, 1, 2, 4, 8) if w == 0 or (k // w) % 2 == 0])
        spec["half_limit"] = rng.choice([1, 2, 3]) if k > 1100 else rng.choice([1, 2, 4, 6, 9])
        if rng.random() < 0.3:
            spec["min_half"] = rng.randrange(0, spec["half_limit"] + 1)
        if rng.random() < 0.2:
            spec["stab_en"] = 1
        if rng.random() < 0.25:
            spec["crc"] = True
            spec["ebn0_db"] = 3.0
        spec["soft_out"] = rng.choice([0, 1])
        if rng.random() < 0.2:
            spec["in_shift"] = rng.randrange(-3, 4)
        if rng.random() < 0.3:
            spec["harq_mode"] = rng.choice([1, 2, 2])
            spec["harq_buffer"] = f"b{k}_{memory}_{rng.randrange(3)}"
            spec["harq_init"] = "random"

    # field error or one failed transfer
    draw = rng.random()
    if draw < 0.08:
        spec["override"] = {"k": 41}
    elif draw < 0.2:
        kinds = ["in", "out"] + (["harq_rd", "harq_wr", "soft"] if ring == "dec" else [])
        if "table" in spec:
            kinds.append("table")
        on = rng.choice(kinds)
        if on in ("harq_rd", "harq_wr") and "harq_mode" not in spec:
            on = "in"
        if on == "harq_rd" and spec["harq_mode"] != 2:
            on = "in"
        if on == "soft" and not spec["soft_out"]:
            on = "out"
        if on in ("harq_rd", "harq_wr"):
            spec["harq_buffer"] = f"f{rng.randrange(1 << 30)}"
        spec["faults"] = [{"on": on, "at": rng.choice([0.0, 0.5, 1.0, rng.random()]), "resp": rng.choice(["SLVERR", "DECERR"])}]
    return spec


# blocks of equal jobs from templates that change between blocks
def draw_blocks(name, seed):
    rng = random.Random(seed)
    pools = {"dec": [draw_template(rng, "dec") for _ in range(6)], "enc": [draw_template(rng, "enc") for _ in range(6)]}
    target = rng.choice([300, 400, 500])
    jobs = []
    while len(jobs) < target:
        ring = rng.choice(["dec", "enc", "both"])
        length = rng.choice([1, 2, 3, 4, 7, 8, 15, 16, 31, 32, 33, 63, 64, 65])
        if rng.random() < 0.3:
            pools[rng.choice(["dec", "enc"])][rng.randrange(6)] = draw_template(rng, rng.choice(["dec", "enc"]))
        slot = rng.randrange(6)
        for _ in range(length):
            if ring == "both":
                jobs += [pools["dec"][slot], pools["enc"][slot]]
            else:
                jobs.append(pools[ring][slot])

        # one other template after the block
        other = rng.choice(["dec", "enc"])
        jobs.append(pools[other][(slot + 1 + rng.randrange(5)) % 6])
    head = {"name": name, "seed": seed,
            "notes": ["Blocks of 1 to 65 equal jobs drawn from six decode and six encode templates that change between blocks."],
            "cpl_ring_log2": rng.choice([2, 3, 4, 5, 6, 8])}
    return head, jobs


# =============================================================================
# Main
# =============================================================================

def cases():
    yield qpp_gaps(False)
    yield qpp_gaps(True)
    yield dec_params(False)
    yield dec_params(True)
    yield enc_params()
    yield table_slots()
    yield harq_gaps()
    yield enc_tables()
    yield dec_geometry(False)
    yield dec_geometry(True)
    yield enc_geometry()
    yield ring_wraps(False)
    yield ring_wraps(True)
    yield table_sizes()
    yield harq_copy()
    yield long_runs()
    yield fetch_gaps(False, False)
    yield fetch_gaps(False, True)
    yield fetch_gaps(True, False)
    yield draw_blocks("seq_draw_0003", "seqdraw_0003")
    yield draw_blocks("seq_draw_0022", "seqdraw_0022")


def write_cases(description, generate, written_by=WRITTEN_BY):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("folder", nargs="?", default=os.path.normpath(CASE_DIR), help="output folder (dv/tests/cases)")
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    for head, jobs in generate():
        write_case(args.folder, head, jobs, written_by)


def main():
    write_cases("Write the job sequence cases (seq_*.json).", cases)


if __name__ == "__main__":
    main()
