#!/usr/bin/env python3
# =============================================================================
# gen_frames.py : sampled decode frames across the parameter space
# =============================================================================

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
from ptd_model import job, ratematch  # noqa: E402
from ptd_model.qpp import qpp_coefficients  # noqa: E402

SEED_NAME = "frames-200"
FRAMES    = 200
SUBSET    = 24

# =============================================================================
# Parameter space
# =============================================================================

CODES = [
    (3, 0xD, 0xB),
    (3, 0xB, 0xD),
    (3, 0xF, 0xB),
    (3, 0x9, 0xF),
    (2, 0x7, 0x5),
    (2, 0x5, 0x7),
]

RATES = [1 / 5, 1 / 4, 1 / 3, 2 / 5, 1 / 2, 3 / 5, 2 / 3, 3 / 4, 5 / 6, 0.9, 0.95]

CRCS = [(24, 0x864CFB), (24, 0x800063), (16, 0x1021), (8, 0x9B)]

# Channel gain, IN_SHIFT and DEC_SHIFT together scale the decoder input
INPUT_SCALING = [(4.0, 0, 0), (6.0, 0, 0), (2.0, 1, 0), (16.0, -2, 0), (12.0, 0, 1), (24.0, -1, 1),
                 (40.0, 0, 3)]

SCHEDULES = [
    [12],
    [11],
    [8, 9, 10, 11, 12, 13, 14],
    [10, 12],
    [16, 14, 13, 12],
    [12, 11, 12, 13, 14, 15, 16],
]

# Eb/N0 in dB at which decoding of a long block starts to fail, by rate
THRESHOLD = [(1 / 5, 0.7), (1 / 3, 0.9), (1 / 2, 2.0), (2 / 3, 3.2), (3 / 4, 3.8), (5 / 6, 5.1),
             (0.95, 7.0)]

# =============================================================================
# Drawing
# =============================================================================


def threshold_db(rate, k):
    rates = [r for r, _ in THRESHOLD]
    values = [v for _, v in THRESHOLD]
    short_block = 0.5 * math.log10(6144 / k)
    return float(np.interp(rate, rates, values)) + short_block


def draw_k(rng, small):
    if small:
        return 8 * int(rng.integers(5, 129))
    return 8 * int(np.round(np.exp(rng.uniform(np.log(5), np.log(768)))))


def valid_windows(k):
    return [w for w in (0, 1, 2, 4, 8) if w == 0 or ((k // w) % 2 == 0 and k % w == 0 and
                                                    (w != 8 or k % 16 == 0))]


def draw_frame(rng, n, small):
    # block size, with both ends and blocks that 16 does not divide
    k = draw_k(rng, small)
    if n in (0, 6, SUBSET + 6):
        k = 40
    elif n in (1, SUBSET + 1):
        k = 6144
    elif n % 4 == 3:
        k = k - 8 if k % 16 == 0 else k
        k = max(k, 40)

    # windows: every count in turn, the automatic choice included
    wanted = (0, 1, 2, 4, 8)[n % 5]
    choices = valid_windows(k)
    windows = wanted if wanted in choices else int(rng.choice(choices))
    if k == 6144 and windows in (1, 2) and n < SUBSET:
        windows = 8

    memory, poly_fb, poly_ff = CODES[int(rng.integers(len(CODES)))]
    ncb = ratematch.ncb_of(k, memory)

    # rate, puncturing and start offset
    rate = RATES[n % len(RATES)] if n < 2 * len(RATES) else RATES[int(rng.integers(len(RATES)))]
    e = int(round(k / rate))
    e = min(max(e, -(-20 * k // 19)), 5 * k)
    if rate > 1 / 3 and rng.random() < 0.7:
        # about as many parity positions set as E leaves room for
        period = int(rng.integers(2, 33))
        density = min(1.0, 1.1 * (e - k) / (2 * k))
        ones = min(period, max(1, int(round(density * period))))
        mask = sum(1 << int(b) for b in rng.choice(period, ones, replace=False))
    else:
        period, mask = 1, 1
    k0 = int(rng.integers(0, ncb)) if rng.random() < 0.6 else 0

    frame = dict(k=k, windows=windows, memory=memory, poly_fb=f"0x{poly_fb:X}", poly_ff=f"0x{poly_ff:X}",
                 e=e, k0=k0, punct_period=period, punct_mask=f"0x{mask:X}")

    # options
    harq = int(rng.choice([0, 0, 0, 1, 2]))
    if harq:
        frame["harq_mode"] = harq
    if rng.random() < 0.15 or n in (5, 17):
        frame["table"] = "random" if rng.random() < 0.7 else "qpp"
    frame["soft_out"] = int(rng.random() < 0.5)

    gain, in_shift, dec_shift = INPUT_SCALING[int(rng.integers(len(INPUT_SCALING)))]
    frame.update(in_shift=in_shift, dec_shift=dec_shift)
    frame["scale"] = SCHEDULES[int(rng.integers(len(SCHEDULES)))]

    # iteration control
    frame["half_limit"] = int(rng.integers(4, 17))
    stop = rng.random()
    if stop < 0.35:
        crc_len, crc_poly = CRCS[int(rng.integers(len(CRCS)))]
        frame.update(crc_len=crc_len, crc_poly=f"0x{crc_poly:X}")
    if 0.25 < stop < 0.6:
        frame["stab_en"] = 1
    if stop < 0.6:
        frame["min_half"] = int(rng.integers(0, min(5, frame["half_limit"]) + 1))

    # noise near the threshold, lower when a first transmission is combined
    rate = min(k / e, 1 / 3) if harq == 2 else k / e
    ebn0 = threshold_db(rate, k) + rng.uniform(-0.5, 0.7)
    if harq == 2:
        ebn0 -= 2.0
    if k == 6144 and n < SUBSET:
        frame["half_limit"] = 6
    return dict(
        name=f"frame_{n:03d}",
        seed=f"{SEED_NAME}/{n}",
        ebn0_db=round(float(ebn0), 2),
        llr_gain=gain,
        notes=[f"Frame {n} of the {FRAMES} drawn by gen_frames.py with seed {SEED_NAME}."],
        jobs=[frame],
    )


def draw_all():
    rng = np.random.default_rng(gen_case.seed_of(SEED_NAME))
    return [draw_frame(rng, n, n < SUBSET) for n in range(FRAMES)]


def needs(definition):
    """Build options that a frame uses."""
    frame = definition["jobs"][0]
    used = set()
    if frame.get("harq_mode"):
        used.add("harq")
    if "table" in frame:
        used.add("table")
    if frame.get("soft_out"):
        used.add("soft_out")
    return used


# =============================================================================
# Output
# =============================================================================

def summary_line(definition, jobs):
    info = jobs[0]
    d = info["fields"]
    r = info["result"]
    written = dict((addr, data) for addr, data in r.writes)
    wrong = -1
    if d["out_addr"] in written:
        hd = job.unpack_bits(np.asarray(written[d["out_addr"]], dtype=np.uint8), d["k"])
        wrong = int(np.count_nonzero(hd != info["bits"]))
    windows = d["windows"] or (8 if d["k"] % 16 == 0 else 4)
    return (f"{definition['name']}  K {d['k']:<5} M {windows} m {d['memory']} {d['poly_fb']:X}/{d['poly_ff']:X} "
            f"rate {d['k'] / d['e']:.3f} harq {d['harq_mode']} ilv {d['ilv_mode']} soft {d['soft_out']} "
            f"crc {d['crc_len']:<2} stab {d['stab_en']} half {r.half_used:>2}/{d['half_limit']:<2} "
            f"stop {r.stop_reason} flips {r.flips:<4} status {r.status} bit errors {wrong}")


def main():
    parser = argparse.ArgumentParser(description="Write the sampled frames as case directories.")
    parser.add_argument("outdir", help="directory that receives frame_NNN case directories")
    parser.add_argument("--only", type=int, nargs="*", help="frame numbers to write")
    parser.add_argument("--list", help="top-level run list to write")
    parser.add_argument("--json", help="directory for the case definitions")
    args = parser.parse_args()

    definitions = draw_all()
    chosen = args.only if args.only else range(FRAMES)
    lines = []
    for n in chosen:
        definition = definitions[n]
        if args.json:
            os.makedirs(args.json, exist_ok=True)
            with open(os.path.join(args.json, definition["name"] + ".json"), "w") as out:
                json.dump(definition, out, indent=1)
                out.write("\n")
        _, jobs = gen_case.generate(definition, os.path.join(args.outdir, definition["name"]))
        line = summary_line(definition, jobs)
        lines.append(line)
        print(line, flush=True)

    if args.list:
        with open(args.list, "w") as out:
            out.write(f"# Frames drawn by gen_frames.py with seed {SEED_NAME}\n")
            for n in chosen:
                name = definitions[n]["name"]
                out.write(f"{name}      default  {name}  +seed_name={name}\n")
                if not needs(definitions[n]):
                    out.write(f"{name}_min  minimal  {name}  +seed_name={name}_min\n")


if __name__ == "__main__":
    main()
