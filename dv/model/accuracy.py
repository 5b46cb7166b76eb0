#!/usr/bin/env python3
# =============================================================================
# accuracy.py : FER of the fixed-point and log-MAP decoders
# =============================================================================

import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ptd_model import decoder, encoder, floatmap, qpp, ratematch  # noqa: E402

# =============================================================================
# Operating point
# =============================================================================

K          = 6144
MEMORY     = 3
POLY_FB    = 0xD
POLY_FF    = 0xB
F1, F2     = 263, 480
HALVES     = 12
TARGET_FER = 1e-2
TARGET_GAP = 0.3

# frames per task, sized to what each decoder runs fastest at
CHUNK = {"float": 50, "fixed": 25}
E          = ratematch.ncb_of(K, MEMORY)


def frames(ebn0_db, seed, count, gain):
    """Information bits, real LLRs and quantised 8-bit LLRs of count frames."""
    rng = np.random.default_rng(seed)
    pi = qpp.qpp_permutation(K, F1, F2)
    bits = rng.integers(0, 2, (count, K)).astype(np.uint8)
    tx = encoder.circular_buffer(bits, K, MEMORY, POLY_FB, POLY_FF, pi)
    sigma = math.sqrt(1.0 / (2.0 * (K / E) * 10.0 ** (ebn0_db / 10.0)))
    y = 1.0 - 2.0 * tx + sigma * rng.standard_normal(tx.shape)
    llr = 2.0 * y / sigma ** 2
    quantised = np.clip(np.round(gain * llr), -128, 127).astype(np.int64)
    return pi, bits, llr, quantised


def run_chunk(task):
    model, ebn0_db, seed, count, gain, scale, dec_shift = task
    pi, bits, llr, quantised = frames(ebn0_db, seed, count, gain)
    if model == "fixed":
        acc = ratematch.derate(quantised, K, MEMORY, 0, 1, 1, 0, ratematch.HARQ_OFF)
        d = ratematch.dec_input(acc, dec_shift)
        hd = decoder.decode(d, K, MEMORY, POLY_FB, POLY_FF, pi, 0, scale, HALVES)["hd"]
    else:
        hd = floatmap.decode_float(llr, K, MEMORY, POLY_FB, POLY_FF, pi, HALVES)
    wrong = hd != bits
    return model, ebn0_db, count, int(wrong.any(axis=1).sum()), int(wrong.sum())


# =============================================================================
# Analysis
# =============================================================================

def crossing(points):
    """Eb/N0 where FER falls through the target, by log-linear interpolation."""
    points = sorted(points)
    for (x0, f0, n0), (x1, f1, n1) in zip(points, points[1:]):
        if f0 >= TARGET_FER > f1:
            f1 = max(f1, 0.5 / n1)
            y0, y1 = math.log10(f0), math.log10(f1)
            return x0 + (x1 - x0) * (math.log10(TARGET_FER) - y0) / (y1 - y0)
    return None


def grid(text):
    lo, hi, step = (float(v) for v in text.split(":"))
    count = int(round((hi - lo) / step)) + 1
    return [round(lo + i * step, 3) for i in range(count)]


def main():
    parser = argparse.ArgumentParser(description="FER against Eb/N0 for both decoder models.")
    parser.add_argument("--frames", type=int, default=2000, help="frames per point")
    parser.add_argument("--fixed-points", default="0.70:0.95:0.05", help="lo:hi:step in dB")
    parser.add_argument("--float-points", default="0.40:0.65:0.05", help="lo:hi:step in dB")
    parser.add_argument("--scale", type=int, default=12, help="extrinsic scale in 1/16")
    parser.add_argument("--gain", type=float, default=6.0, help="LLR quantisation gain")
    parser.add_argument("--dec-shift", type=int, default=0)
    parser.add_argument("--procs", type=int, default=os.cpu_count())
    parser.add_argument("--out", default="accuracy.txt")
    args = parser.parse_args()

    scale = [args.scale] * 32
    tasks = []
    for model, text in (("float", args.float_points), ("fixed", args.fixed_points)):
        for ebn0_db in grid(text):
            for start in range(0, args.frames, CHUNK[model]):
                count = min(CHUNK[model], args.frames - start)
                seed = int(round(ebn0_db * 1000)) * 100003 + start
                tasks.append((model, ebn0_db, seed, count, args.gain, scale, args.dec_shift))

    began = time.time()
    totals = {}
    with Pool(args.procs) as pool:
        for model, ebn0_db, count, frame_errors, bit_errors in pool.imap_unordered(run_chunk, tasks):
            entry = totals.setdefault((model, ebn0_db), [0, 0, 0])
            entry[0] += count
            entry[1] += frame_errors
            entry[2] += bit_errors
    elapsed = time.time() - began

    # report
    curves = {"fixed": [], "float": []}
    for (model, ebn0_db), (count, frame_errors, _) in totals.items():
        curves[model].append((ebn0_db, frame_errors / count, count))
    at_target = {model: crossing(points) for model, points in curves.items()}

    lines = [
        "Pinios-TDEC decoder accuracy",
        "",
        f"K {K}, memory {MEMORY}, POLY_FB 0x{POLY_FB:X}, POLY_FF 0x{POLY_FF:X}, QPP f1 {F1} f2 {F2}",
        f"E {E} (rate {K / E:.4f}, all positions sent), BPSK over AWGN, {HALVES} half-iterations, "
        "early stop off",
        f"Fixed point: windows {decoder.resolve_windows(K, 0)}, "
        f"SCALE {args.scale}/16 in every half-iteration, "
        f"LLR = clip(round({args.gain} * 2y/sigma^2), -128, 127), IN_SHIFT 0, DEC_SHIFT {args.dec_shift}",
        "Floating point: whole-block log-MAP with max* = max + log(1 + exp(-|x - y|)), unscaled extrinsic, "
        "unquantised LLRs",
        f"Frames per point: {args.frames}, run time {elapsed:.0f} s on {args.procs} processes",
        "",
        "Eb/N0 dB  model  frames  frame errors  FER        BER",
    ]
    for (model, ebn0_db), (count, frame_errors, bit_errors) in sorted(totals.items(), key=lambda i: i[0][::-1]):
        lines.append(f"{ebn0_db:8.2f}  {model:<5}  {count:6d}  {frame_errors:12d}  "
                     f"{frame_errors / count:.3e}  {bit_errors / (count * K):.3e}")
    lines.append("")
    for model in ("float", "fixed"):
        value = at_target[model]
        text = f"{value:.3f} dB" if value is not None else "not bracketed by the points run"
        lines.append(f"Eb/N0 at FER {TARGET_FER:g}, {model}: {text}")
    if None not in at_target.values():
        gap = at_target["fixed"] - at_target["float"]
        verdict = "PASS" if gap <= TARGET_GAP else "FAIL"
        lines.append(f"Gap {gap:.3f} dB against a target of {TARGET_GAP} dB: {verdict}")
    else:
        lines.append("Gap not measured: widen the Eb/N0 points")
    report = "\n".join(lines) + "\n"
    with open(args.out, "w") as out:
        out.write(report)
    print(report, end="")


if __name__ == "__main__":
    main()
