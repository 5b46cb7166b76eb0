#!/usr/bin/env python3
# =============================================================================
# gen_check_cases.py : parameter check cases for the top-level runs
# =============================================================================

from gen_seq_cases import write_cases

WRITTEN_BY = "Written by dv/model/gen_check_cases.py; edit the generator, not this file."

MINIMAL_BUILD = {"encoder": False, "harq": False, "table": False, "soft_out": False}
DEFAULTS      = {"half_limit": 2, "soft_out": 0}
MEMORY_2      = {"memory": 2, "poly_fb": "0x7", "poly_ff": "0x5"}


# =============================================================================
# Pairs of field checks
# =============================================================================

# check code and the variants that fail only that check
DEC_CHECKS = {
    1:  [{"override": {"op": 3}}, {"override": {"op": 15}}],
    2:  [{"override": {"k": 36}}, {"override": {"k": 8184}}],
    3:  [{"override": {"windows": 8}}, {"override": {"windows": 6}}],
    4:  [{"override": {"memory": 1}}, {"override": {"memory": 0}}],
    5:  [{"override": {"poly_fb": "0xC"}}, {"override": {"poly_fb": "0x5"}}],
    6:  [{"override": {"poly_ff": "0x0"}}],
    8:  [{"override": {"f1": 4}}, {"override": {"f2": 5}}],
    9:  [{"override": {"e": 42}}, {"override": {"e": 201}}],
    10: [{"override": {"k0": 132}}, {"override": {"k0": 32767}}],
    11: [{"override": {"punct_period": 0}}, {"override": {"punct_period": 8, "punct_mask": "0x100"}}],
    12: [{"override": {"harq_mode": 3}}],
    14: [{"override": {"in_shift": -4}}],
    15: [{"override": {"half_limit": 0}}, {"override": {"half_limit": 33}}],
    16: [{"override": {"min_half": 3}}, {"override": {"min_half": 63}}],
    17: [{"override": {"crc_len": 25, "crc_poly": 0}}, {"override": {"crc_len": 0, "crc_poly": "0x800000"}}],
    18: [{"override": {"scale": [12] * 17 + [17, 12]}}, {"override": {"scale": [255]}}],
    19: [{"addr_high": {"in_addr": 48}}, {"addr_high": {"out_addr": 63}}],
}

# options missing from the minimal build
MINIMAL_CHECKS = {
    7:  [{"table": "qpp"}],
    12: [{"override": {"harq_mode": 3}}, {"harq_mode": 1}],
    13: [{"soft_out": 1}],
}

ENC_CHECKS = dict(DEC_CHECKS)
ENC_CHECKS[1] = [{"override": {"op": 1}}, {"override": {"op": 0}}]
ENC_CHECKS[19] = DEC_CHECKS[19] + [{"table": "qpp", "addr_high": {"table_addr": 55}}]


def merge(first, second):
    out = {}
    for part in (first, second):
        for key, value in part.items():
            if isinstance(value, dict):
                out.setdefault(key, {}).update(value)
            else:
                out[key] = value
    return out


def pairs(checks, ring):
    jobs = []
    codes = sorted(checks)
    for turn, first in enumerate(codes):
        for second in codes[turn + 1:]:
            # every variant of both checks appears once in the pair
            for index in range(max(len(checks[first]), len(checks[second]))):
                spec = merge(checks[first][index % len(checks[first])],
                             checks[second][(index + turn) % len(checks[second])])
                if ring == "enc":
                    spec["ring"] = "enc"
                jobs.append(spec)
    return jobs


def check_order(minimal):
    if minimal:
        head = {"name": "check_order_min", "seed": "check-order-min", "build": MINIMAL_BUILD, "doorbell": "once",
                "notes": ["Every pair of parameter checks fails together on one decode descriptor, with",
                          "UNSUPPORTED for table mode, HARQ and soft output. Encode descriptors complete",
                          "UNSUPPORTED with the OP code whatever their fields."]}
        jobs = pairs({**DEC_CHECKS, **MINIMAL_CHECKS}, "dec")
        jobs += [{"ring": "enc"}, {"ring": "enc", "override": {"op": 1}},
                 {"ring": "enc", "override": {"k": 36}}, {"ring": "enc", "addr_high": {"in_addr": 48}}]
    else:
        head = {"name": "check_order", "seed": "check-order", "build": {}, "doorbell": "once",
                "notes": ["Every pair of parameter checks fails together on one descriptor, on both rings.",
                          "The record names the earlier check of the table. Checks the encode ring skips",
                          "fail beside the checks it makes, and a pair of skipped checks completes OK."]}
        jobs = pairs(DEC_CHECKS, "dec") + pairs(ENC_CHECKS, "enc")
    return dict(head, defaults=DEFAULTS), jobs


# =============================================================================
# Field limits
# =============================================================================

def limit_jobs():
    dec = []

    # field tops of K, WINDOWS and OP
    dec += [{"override": {"k": k}} for k in (7000, 8184, 8191)]
    dec += [{"windows": w} for w in (1, 2, 4)]
    dec += [{"override": {"windows": w}} for w in (5, 6, 7, 10, 12, 14)]

    # polynomials
    dec += [dict(MEMORY_2, override={"poly_fb": fb}) for fb in ("0x1", "0x4")]
    dec += [{"override": {"poly_fb": fb}} for fb in ("0x1", "0x8")]
    dec += [dict(MEMORY_2, override={"poly_ff": "0xF"}), {"poly_ff": "0xF"}, {"poly_fb": "0xF", "poly_ff": "0x1"}]

    # QPP coefficients above 4095 and the divisibility rule at its limits
    dec += [{"override": {"f1": 4099}}, {"override": {"f2": 4106}}, {"override": {"f1": 8191}},
            {"override": {"f2": 8191}}]
    dec += [{"k": 6144, "f1": 1, "f2": 0}, {"k": 4096, "f1": 1, "f2": 2}, {"k": 4096, "f1": 4095, "f2": 4094},
            {"k": 4096, "f1": 1, "f2": 2, "override": {"f2": 1}}, {"k": 4096, "f1": 1, "f2": 2, "override": {"f2": 4098}},
            {"k": 5880, "f1": 11, "f2": 210}, {"k": 5880, "f1": 11, "f2": 210, "override": {"f2": 30}},
            {"k": 5880, "f1": 11, "f2": 210, "override": {"f1": 49}},
            {"k": 6088, "f1": 3, "f2": 1522}, {"k": 6088, "f1": 3, "f2": 1522, "override": {"f2": 761}},
            {"k": 6088, "f1": 3, "f2": 1522, "override": {"f1": 761}}]

    # E where 20 K = 19 E holds exactly, and at 5 K
    dec += [{"k": 152, "e": 160}, {"k": 152, "override": {"e": 159}}, {"k": 152, "e": 760},
            {"k": 152, "override": {"e": 761}}, {"k": 6080, "e": 6400}, {"k": 6080, "override": {"e": 6399}},
            {"override": {"e": 65535}}]

    # K0, mask, iteration limits and CRC
    dec += [dict(MEMORY_2, k=152, k0=463), dict(MEMORY_2, k=152, override={"k0": 464}), {"override": {"k0": 32767}}]
    dec += [{"override": {"punct_period": 63}}, {"override": {"punct_period": 2, "punct_mask": "0xFFFFFFFC"}},
            {"punct_period": 1, "punct_mask": "0xFFFFFFFF"}]
    dec += [{"half_limit": 1, "min_half": 1}, {"half_limit": 1, "override": {"min_half": 2}},
            {"override": {"half_limit": 63, "min_half": 63}}, {"half_limit": 32, "override": {"min_half": 63}}]
    dec += [{"override": {"crc_len": 0, "crc_poly": "0x800000"}}, {"override": {"crc_len": 23, "crc_poly": "0x800000"}},
            {"crc_len": 23, "crc_poly": "0x7FFFFF"}, {"crc_len": 24, "crc_poly": "0x800001"}]

    # every SCALE byte one past its limit
    dec += [{"override": {"scale": [12] * half + [17, 12]}} for half in range(32)]
    dec += [{"override": {"scale": [12] * 31 + [255]}}, {"scale": 0}]

    # every address bit above bit 47 of every address a decode job uses
    dec += [{"addr_high": {"in_addr": bit}} for bit in range(48, 64)]
    dec += [{"addr_high": {"out_addr": bit}} for bit in range(48, 64)]
    dec += [{"harq_mode": 1 + bit % 2, "addr_high": {"harq_addr": bit}} for bit in range(48, 64)]
    dec += [{"soft_out": 1, "addr_high": {"soft_addr": bit}} for bit in range(48, 64)]
    dec += [{"table": "qpp", "addr_high": {"table_addr": bit}} for bit in range(48, 64)]

    # encode ring
    enc = [{"override": {"op": op}} for op in (0, 3, 15)]
    enc += [{"override": {"k": 8184}}, {"override": {"f1": 4099}}, {"override": {"f2": 8191}},
            {"k": 152, "e": 160}, {"k": 152, "override": {"e": 159}}, {"k": 6080, "e": 6400},
            {"k": 6080, "override": {"e": 6399}}, {"k": 4096, "f1": 1, "f2": 2}, {"k": 5880, "f1": 11, "f2": 210},
            {"k": 5880, "f1": 11, "f2": 210, "override": {"f2": 30}}, dict(MEMORY_2, k=152, k0=463),
            dict(MEMORY_2, k=152, override={"k0": 464}), {"override": {"punct_period": 63}}]
    enc += [{"addr_high": {"in_addr": bit}} for bit in range(48, 64)]
    enc += [{"addr_high": {"out_addr": bit}} for bit in range(48, 64)]
    enc += [{"table": "qpp", "addr_high": {"table_addr": bit}} for bit in range(48, 64)]
    enc += [{"addr_high": {"harq_addr": 48, "soft_addr": 63}, "override": {"windows": 5, "scale": [17]}}]
    return dec + [dict(job, ring="enc") for job in enc]


def check_limits(minimal):
    if minimal:
        head = {"name": "check_limits_min", "seed": "check-limits-min", "build": MINIMAL_BUILD, "doorbell": "once",
                "notes": ["The jobs of check_limits on the build without options. Jobs that need an option",
                          "complete UNSUPPORTED before their address check."]}
    else:
        head = {"name": "check_limits", "seed": "check-limits", "build": {}, "doorbell": "once",
                "notes": ["Field limits the other check runs leave out: K, OP and WINDOWS at the top of their",
                          "fields, QPP coefficients above 4,095 and at the divisibility limit, E where 20 K = 19 E",
                          "holds exactly, every SCALE byte, and every address bit above 47 of every used address."]}
    return dict(head, defaults=DEFAULTS), limit_jobs()


# =============================================================================
# Checks at every legal K
# =============================================================================

def prime_factors(k):
    factors, rest, prime = [], k, 2
    while rest > 1:
        if rest % prime == 0:
            factors.append(prime)
            while rest % prime == 0:
                rest //= prime
        prime += 1
    return factors


def check_sweep(ring):
    jobs = []
    for index, k in enumerate(range(40, 6145, 8)):
        primes = prime_factors(k)
        radical = 1
        for prime in primes:
            radical *= prime

        # memory 3 and 2 on alternate sizes
        memory = 2 if index % 2 else 3
        code = MEMORY_2 if memory == 2 else {}
        circular = 3 * k + 4 * memory
        e_low = -(-20 * k // 19)
        base = {"k": k, "e": 8, "f1": k - 1, "f2": k - radical}
        rows = [{"e": 1}, {"f2": radical // primes[-1]}, {"f2": radical // 2}, {"f1": primes[-1]}, {"f1": k - 2},
                {"e": e_low, "k0": circular}, {"e": e_low - 1}, {"e": 5 * k, "k0": circular}, {"e": 5 * k + 1},
                {"e": e_low, "k0": circular - 1, "punct_period": 0}, {"e": e_low, "k0": circular}]
        if ring == "dec":
            rows += [{"f1": 0, "windows": 8}, {"k": k + 4}]
        ring_field = {"ring": "enc"} if ring == "enc" else {}
        jobs += [{**code, **ring_field, "override": {**base, **row}} for row in rows]

    stimulus = "Stimulus is made at K = 40, and the fields under test are set after it."
    if ring == "enc":
        name = "check_sweep_enc"
        notes = ["The QPP, E and K0 checks at every legal K on the encode ring, with memory 3 and 2",
                 "on alternate sizes. A descriptor that passes the check under test fails a later",
                 "one, so no job moves data.", stimulus]
    else:
        name = "check_sweep"
        notes = ["The QPP, E, K0, WINDOWS and K checks at every legal K on the decode ring, with",
                 "memory 3 and 2 on alternate sizes. A descriptor that passes the check under test",
                 "fails a later one, so no job moves data.", stimulus]
    head = {"name": name, "seed": name.replace("_", "-"), "doorbell": "once", "region_log2": 22,
            "notes": notes, "defaults": DEFAULTS}
    return head, jobs


# =============================================================================
# Main
# =============================================================================

def cases():
    yield check_order(False)
    yield check_order(True)
    yield check_limits(False)
    yield check_limits(True)
    yield check_sweep("dec")
    yield check_sweep("enc")


def main():
    write_cases("Write the parameter check cases (check_*.json).", cases, WRITTEN_BY)


if __name__ == "__main__":
    main()
