#!/usr/bin/env python3
# =============================================================================
# array_vectors.py : decode stage test jobs from the reference model
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ptd_model import crc, decoder, encoder  # noqa: E402
from ptd_model.fixed import round_shift, sat  # noqa: E402
from ptd_model.qpp import qpp_coefficients, qpp_permutation  # noqa: E402

SEED = 20261220
HALF_MAX = 32
ST_OK = 0
ST_BAD_FIELD = 1
ST_DMA_ERR = 4

CRC24A = 0x864CFB
CRC16 = 0x1021
CRC8 = 0x9B

LTE = (0xD, 0xB)
MEM2 = (0x7, 0x5)
MEM3_ALT = (0x9, 0xB)


# =============================================================================
# Job definitions
# =============================================================================
# Each set lists (k, windows, memory, polys, dec_shift, half_limit, min_half,
# stab_en, crc_len, crc_poly, amplitude, sigma, scale). A status other than OK
# is a token that must pass through untouched.

def job(k, windows, memory=3, polys=LTE, dec_shift=0, half_limit=8, min_half=0, stab_en=0,
        crc_len=0, crc_poly=0, amplitude=10.0, sigma=9.0, scale=11, status=ST_OK):
    return dict(k=k, windows=windows, memory=memory, poly_fb=polys[0], poly_ff=polys[1],
                dec_shift=dec_shift, half_limit=half_limit, min_half=min_half, stab_en=stab_en,
                crc_len=crc_len, crc_poly=crc_poly, amplitude=amplitude, sigma=sigma,
                scale=scale, status=status)


SETS = {
    # Short blocks, every window count, failed tokens in between
    "short": [
        job(40, 1, half_limit=8),
        job(40, 4, half_limit=6, scale=12),
        job(48, 8, half_limit=5, polys=MEM2, memory=2),
        job(40, 1, status=ST_BAD_FIELD),
        job(64, 2, half_limit=7, dec_shift=1, amplitude=20.0, sigma=18.0),
        job(96, 8, half_limit=4, polys=MEM3_ALT),
        job(40, 4, status=ST_DMA_ERR),
        job(40, 4, status=ST_BAD_FIELD),
        job(200, 4, half_limit=3, dec_shift=3, amplitude=80.0, sigma=70.0),
        job(144, 8, half_limit=9, polys=MEM2, memory=2, scale=16),
    ],
    # Early stops: CRC, stability, minimum and the CRC check at the limit
    "stops": [
        job(1024, 8, half_limit=16, min_half=2, crc_len=24, crc_poly=CRC24A, sigma=9.6),
        job(2048, 8, half_limit=16, stab_en=1, min_half=3, crc_len=24, crc_poly=CRC24A,
            amplitude=14.0, sigma=5.0),
        job(512, 2, half_limit=16, stab_en=1, crc_len=16, crc_poly=CRC16, amplitude=12.0,
            sigma=5.0),
        job(256, 8, half_limit=5, min_half=5, crc_len=8, crc_poly=CRC8, sigma=6.0),
        job(1024, 4, half_limit=12, min_half=3, stab_en=1, amplitude=14.0, sigma=6.0),
        job(40, 1, half_limit=10, crc_len=8, crc_poly=CRC8, amplitude=16.0, sigma=4.0),
        job(104, 4, half_limit=7, crc_len=16, crc_poly=CRC16, amplitude=2.0, sigma=12.0),
        job(1536, 8, half_limit=20, stab_en=1, crc_len=24, crc_poly=CRC24A, sigma=9.8),
        job(320, 4, half_limit=1, crc_len=8, crc_poly=CRC8, amplitude=20.0, sigma=3.0),
    ],
    # CRC over every padding of K to whole 64-bit words, passing and failing
    "crc": [
        job(72, 4, half_limit=4, crc_len=24, crc_poly=CRC24A, amplitude=16.0, sigma=4.0),
        job(80, 4, half_limit=3, crc_len=16, crc_poly=CRC16, amplitude=16.0, sigma=4.0),
        job(88, 4, half_limit=3, crc_len=8, crc_poly=CRC8, amplitude=16.0, sigma=4.0),
        job(96, 4, half_limit=3, crc_len=24, crc_poly=CRC24A, amplitude=16.0, sigma=4.0),
        job(112, 4, half_limit=3, crc_len=16, crc_poly=CRC16, amplitude=16.0, sigma=4.0),
        job(120, 4, half_limit=3, crc_len=24, crc_poly=CRC24A, amplitude=16.0, sigma=4.0),
        job(120, 4, half_limit=2, crc_len=24, crc_poly=CRC24A, amplitude=1.0, sigma=12.0),
        job(3080, 4, half_limit=3, crc_len=24, crc_poly=CRC24A, amplitude=16.0, sigma=4.0),
        job(6136, 4, half_limit=2, crc_len=12, crc_poly=0x80F, amplitude=16.0, sigma=4.0),
        job(6144, 8, half_limit=4, crc_len=24, crc_poly=CRC24A, amplitude=16.0, sigma=4.0),
        job(6144, 8, half_limit=2, crc_len=1, crc_poly=0x1, amplitude=1.0, sigma=12.0),
    ],
    # Pool and channel-store corners: 25, 48 and 192 sub-windows per window
    "pool": [
        job(3080, 4, half_limit=5, dec_shift=1, amplitude=20.0, sigma=17.0),
        job(6136, 4, half_limit=4, memory=2, polys=MEM2),
        job(6144, 1, half_limit=4),
        job(752, 8, half_limit=6, dec_shift=2, amplitude=40.0, sigma=34.0),
    ],
    # Back-to-back large blocks at full rate, for the cycle budget
    "rate": [
        job(6144, 8, half_limit=12),
        job(6144, 8, half_limit=12),
        job(6144, 8, half_limit=12),
    ],
}


# =============================================================================
# Case generation
# =============================================================================

def make_case(rng, spec):
    k, m = spec["k"], spec["memory"]
    f1, f2 = qpp_coefficients(k)
    pi = qpp_permutation(k, f1, f2)
    case = dict(spec)
    case["scale_list"] = [int(v) for v in np.clip(spec["scale"] + rng.integers(-2, 3, HALF_MAX),
                                                     0, 16)]
    case["pi"] = [int(v) for v in pi]
    if spec["status"] != ST_OK:
        return case

    length = spec["crc_len"]
    payload = rng.integers(0, 2, k - length)
    bits = crc.crc_attach(list(payload), length, spec["crc_poly"]) if length else list(payload)
    code = encoder.circular_buffer(np.array(bits, dtype=np.uint8), k, m, spec["poly_fb"],
                                   spec["poly_ff"], pi)
    level = spec["amplitude"] * (1 - 2 * code.astype(np.float64))
    stored = sat(np.rint(level + rng.normal(0.0, spec["sigma"], code.size)), 8)
    shift = spec["dec_shift"]
    d = sat(round_shift(stored, shift), 6)

    result = decoder.decode(d, k, m, spec["poly_fb"], spec["poly_ff"], pi, spec["windows"],
                            case["scale_list"], spec["half_limit"], spec["min_half"],
                            bool(spec["stab_en"]), spec["crc_len"], spec["crc_poly"])
    case["stored"] = [int(v) for v in stored]
    case["hd"] = [int(v) for v in result["hd"]]
    case["soft"] = [int(v) for v in result["soft"]]
    case["half_used"] = int(result["half_used"])
    case["crc_pass"] = int(result["crc_pass"])
    case["stop_reason"] = int(result["stop_reason"])
    case["flips"] = int(result["flips"])
    return case


def write_case(handle, index, case):
    fields = ["status", "k", "windows", "memory", "poly_fb", "poly_ff", "dec_shift",
              "half_limit", "min_half", "stab_en", "crc_len", "crc_poly"]
    handle.write("job %d %s\n" % (index, " ".join(str(case[f]) for f in fields)))
    handle.write("scale %s\n" % " ".join(str(v) for v in case["scale_list"]))
    if case["status"] != ST_OK:
        return
    handle.write("pi %s\n" % " ".join(str(v) for v in case["pi"]))
    handle.write("stored %s\n" % " ".join(str(v) for v in case["stored"]))
    handle.write("expect %d %d %d %d\n" % (case["half_used"], case["crc_pass"],
                                          case["stop_reason"], case["flips"]))
    handle.write("hd %s\n" % " ".join(str(v) for v in case["hd"]))
    handle.write("soft %s\n" % " ".join(str(v) for v in case["soft"]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    for offset, (name, specs) in enumerate(SETS.items()):
        rng = np.random.default_rng(SEED + offset)
        path = os.path.join(args.out, name + ".vec")
        with open(path, "w") as handle:
            handle.write("jobs %d\n" % len(specs))
            for index, spec in enumerate(specs):
                case = make_case(rng, spec)
                write_case(handle, index, case)
                if case["status"] == ST_OK:
                    print("%s job %d: K %d M %d used %d reason %d crc %d flips %d" % (
                        name, index, case["k"], case["windows"], case["half_used"],
                        case["stop_reason"], case["crc_pass"], case["flips"]))


if __name__ == "__main__":
    main()
