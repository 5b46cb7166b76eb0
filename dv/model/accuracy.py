#!/usr/bin/env python3
# =============================================================================
# accuracy.py : FER of the fixed-point and log-MAP decoders
# =============================================================================

import argparse
import hashlib
import json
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
E          = ratematch.ncb_of(K, MEMORY)

# Every model decodes the same frames: chunk c of a point always holds the
# same bits and noise, whatever the model or its settings.
CHUNK      = 25
SEED_NAME  = "accuracy-awgn"
BOOTSTRAPS = 2000

# Recommended settings, also the defaults of make accuracy
SCALE_DEFAULT = "8,9,10,11,12,13,14"
GAIN_DEFAULT  = 6.0

# Variants that each lift one limit of the fixed-point decoder
VARIANTS = {
    "fixed":    "bit-exact fixed-point decoder",
    "whole":    "fixed point, one window and one sub-window over the whole block",
    "nosub":    "fixed point, backward recursion over the whole window (no sub-windows)",
    "onewin":   "fixed point, one window of K steps with sub-windows",
    "warmup":   "fixed point, each sub-window's backward start from a pass over the next sub-window",
    "wide_lsa": "fixed point, Ls + La not saturated",
    "wide_ext": "fixed point, extrinsic not saturated",
    "wide_in":  "fixed point, decoder input saturated to 8 bits instead of 6",
    "maxlog":   "unquantised max-log-MAP, whole block, scaled extrinsic",
    "float":    "unquantised log-MAP, whole block, unscaled extrinsic (reference)",
}


def chunk_seed(ebn0_db, chunk):
    text = f"{SEED_NAME}/{ebn0_db:.3f}/{chunk}"
    return int.from_bytes(hashlib.sha256(text.encode()).digest()[:8], "little")


def frames(ebn0_db, chunks, gain):
    """Information bits, real LLRs and quantised 8-bit LLRs of some chunks.

    Each chunk draws its bits and then its noise from its own seed, so a
    chunk holds the same frames whichever chunks it is decoded with.
    """
    pi = qpp.qpp_permutation(K, F1, F2)
    rngs = [np.random.default_rng(chunk_seed(ebn0_db, chunk)) for chunk in chunks]
    bits = np.concatenate([rng.integers(0, 2, (CHUNK, K)).astype(np.uint8) for rng in rngs])
    tx = encoder.circular_buffer(bits, K, MEMORY, POLY_FB, POLY_FF, pi)
    noise = np.concatenate([rng.standard_normal((CHUNK, E)) for rng in rngs])
    sigma = math.sqrt(1.0 / (2.0 * (K / E) * 10.0 ** (ebn0_db / 10.0)))
    y = 1.0 - 2.0 * tx + sigma * noise
    llr = 2.0 * y / sigma ** 2
    quantised = np.clip(np.round(gain * llr), -128, 127).astype(np.int64)
    return pi, bits, llr, quantised


def parse_scale(text):
    """SCALE of the 32 half-iterations from a list; the last value repeats."""
    values = [int(v) for v in text.split(",")]
    if not all(0 <= v <= 16 for v in values):
        raise ValueError(f"scale values must be 0 to 16: {text}")
    return (values + [values[-1]] * 32)[:32]


def settings_key(variant, args):
    if variant == "float":
        return "float"
    key = f"{variant} scale={','.join(map(str, parse_scale(args.scale)[:HALVES]))}"
    if variant != "maxlog":
        key += f" gain={args.gain:g} in_shift={args.in_shift} dec_shift={args.dec_shift} windows={args.windows}"
    return key


# =============================================================================
# Decoding
# =============================================================================

def warmup_core(trellis, ls, la, lp, alpha0, beta_ends):
    """siso_core with a warm-up pass over the next sub-window.

    The backward start of every sub-window but the last of a window is the
    vector that the next sub-window reaches from its own start vector in the
    same run.
    """
    *_, starts = CORE(trellis, ls, la, lp, alpha0, beta_ends)
    ends = np.array(beta_ends, dtype=np.int64)
    ends[:-1] = starts[1:]
    return CORE(trellis, ls, la, lp, alpha0, ends)


CORE = decoder.siso_core


def fixed_hd(variant, quantised, pi, scale, in_shift, dec_shift, windows):
    saved = decoder.SUBWIN, decoder.LSA_BITS, decoder.EXT_BITS
    try:
        if variant == "warmup":
            decoder.siso_core = warmup_core
        if variant in ("whole", "nosub"):
            decoder.SUBWIN = K
        if variant in ("whole", "onewin"):
            windows = 1
        elif variant == "wide_lsa":
            decoder.LSA_BITS = 16
        elif variant == "wide_ext":
            decoder.EXT_BITS = 16
        acc = ratematch.derate(quantised, K, MEMORY, 0, 1, 1, in_shift, ratematch.HARQ_OFF)
        if variant == "wide_in":
            d = ratematch.sat(ratematch.round_shift(acc, dec_shift), 8)
        else:
            d = ratematch.dec_input(acc, dec_shift)
        return decoder.decode(d, K, MEMORY, POLY_FB, POLY_FF, pi, windows, scale, HALVES)["hd"]
    finally:
        decoder.SUBWIN, decoder.LSA_BITS, decoder.EXT_BITS = saved
        decoder.siso_core = CORE


def run_task(task):
    """Decode the chunks of one task as one batch; one cache entry per chunk."""
    key, variant, ebn0_db, chunks, settings = task
    began = time.time()
    pi, bits, llr, quantised = frames(ebn0_db, chunks, settings["gain"])
    scale = settings["scale"]
    if variant == "float":
        hd = floatmap.decode_float(llr, K, MEMORY, POLY_FB, POLY_FF, pi, HALVES)
    elif variant == "maxlog":
        hd = floatmap.decode_float(llr, K, MEMORY, POLY_FB, POLY_FF, pi, HALVES,
                                   maxlog=True, scale=[v / 16 for v in scale])
    else:
        hd = fixed_hd(variant, quantised, pi, scale, settings["in_shift"], settings["dec_shift"],
                      settings["windows"])
    seconds = (time.time() - began) / len(chunks)

    entries = []
    for n, chunk in enumerate(chunks):
        wrong = hd[n * CHUNK:(n + 1) * CHUNK] != bits[n * CHUNK:(n + 1) * CHUNK]
        failed = [int(i) for i in np.flatnonzero(wrong.any(axis=1))]
        entries.append(dict(key=key, ebn0=ebn0_db, chunk=chunk, frames=CHUNK, failed=failed,
                            bit_errors=int(wrong.sum()), seconds=round(seconds, 2)))
    return entries


# =============================================================================
# Result cache
# =============================================================================

def load_cache(path):
    entries = {}
    if path and os.path.exists(path):
        with open(path) as src:
            for line in src:
                entry = json.loads(line)
                entries[(entry["key"], round(entry["ebn0"], 3), entry["chunk"])] = entry
    return entries


# =============================================================================
# Analysis
# =============================================================================

def crossing(points):
    """Eb/N0 where FER falls through the target.

    A line is fitted to log10(FER) over the points on either side of the
    target, weighted by their error counts.
    """
    points = sorted(p for p in points if p[1] > 0)
    above = [p for p in points if p[1] >= TARGET_FER]
    below = [p for p in points if p[1] < TARGET_FER]
    if not above or not below:
        return None
    chosen = above[-2:] + below[:2]
    x = np.array([p[0] for p in chosen])
    y = np.log10([p[1] for p in chosen])
    w = np.array([p[1] * p[2] for p in chosen])
    slope, offset = np.polyfit(x, y, 1, w=np.sqrt(w))
    if slope >= 0:
        return None
    return (math.log10(TARGET_FER) - offset) / slope


def bootstrap(points, rng):
    """Standard deviation of the crossing from binomial resampling."""
    values = []
    for _ in range(BOOTSTRAPS):
        draw = [(x, rng.binomial(n, f) / n, n) for x, f, n in points]
        value = crossing(draw)
        if value is not None:
            values.append(value)
    if len(values) < BOOTSTRAPS // 2:
        return None
    return float(np.std(values))


def grid(text):
    """Points as lo:hi:step or a comma list; point:frames sets the frame count."""
    out = []
    for item in filter(None, text.split(",")):
        if item.count(":") == 2:
            lo, hi, step = (float(v) for v in item.split(":"))
            count = int(round((hi - lo) / step)) + 1
            out += [(round(lo + i * step, 3), None) for i in range(count)]
        elif ":" in item:
            point, count = item.split(":")
            out.append((round(float(point), 3), int(count)))
        else:
            out.append((round(float(item), 3), None))
    return out


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="FER against Eb/N0 for both decoder models.")
    parser.add_argument("--frames", type=int, default=10000, help="frames per point")
    parser.add_argument("--fixed-points", default="0.775:0.85:0.025", help="Eb/N0 points in dB")
    parser.add_argument("--float-points", default="0.50:0.575:0.025", help="Eb/N0 points in dB")
    parser.add_argument("--variant", default="fixed", choices=sorted(set(VARIANTS) - {"float"}))
    parser.add_argument("--scale", default=SCALE_DEFAULT,
                        help="SCALE per half-iteration in 1/16, comma list, last value repeats")
    parser.add_argument("--gain", type=float, default=GAIN_DEFAULT, help="LLR quantisation gain")
    parser.add_argument("--in-shift", type=int, default=0)
    parser.add_argument("--dec-shift", type=int, default=0)
    parser.add_argument("--windows", type=int, default=0)
    parser.add_argument("--procs", type=int, default=2)
    parser.add_argument("--batch", type=int, default=8, help="chunks decoded together by one process")
    parser.add_argument("--cache", default="", help="JSON-lines file of chunk results")
    parser.add_argument("--out", default="accuracy.txt")
    args = parser.parse_args()

    settings = dict(scale=parse_scale(args.scale), gain=args.gain, in_shift=args.in_shift,
                    dec_shift=args.dec_shift, windows=args.windows)
    keys = {"float": settings_key("float", args), "fixed": settings_key(args.variant, args)}
    variants = {"float": "float", "fixed": args.variant}
    cache = load_cache(args.cache)

    tasks = []
    plan = {}
    new_chunks = 0
    for role, text in (("float", args.float_points), ("fixed", args.fixed_points)):
        for ebn0_db, count in grid(text):
            count = count or args.frames
            chunks = -(-count // CHUNK)
            plan[(role, ebn0_db)] = chunks
            missing = [c for c in range(chunks) if (keys[role], ebn0_db, c) not in cache]
            new_chunks += len(missing)
            for first in range(0, len(missing), args.batch):
                batch = missing[first:first + args.batch]
                tasks.append((keys[role], variants[role], ebn0_db, batch, settings))

    began = time.time()
    if tasks:
        log = open(args.cache, "a") if args.cache else None
        with Pool(args.procs) as pool:
            for entries in pool.imap_unordered(run_task, tasks):
                for entry in entries:
                    cache[(entry["key"], entry["ebn0"], entry["chunk"])] = entry
                    if log:
                        log.write(json.dumps(entry) + "\n")
                if log:
                    log.flush()
        if log:
            log.close()
    elapsed = time.time() - began

    # totals per point
    rows = []
    curves = {"float": [], "fixed": []}
    for (role, ebn0_db), chunks in sorted(plan.items(), key=lambda i: (i[0][0] != "float", i[0][1])):
        entries = [cache[(keys[role], ebn0_db, c)] for c in range(chunks)]
        count = sum(e["frames"] for e in entries)
        frame_errors = sum(len(e["failed"]) for e in entries)
        bit_errors = sum(e["bit_errors"] for e in entries)
        seconds = sum(e.get("seconds", math.nan) for e in entries)
        rows.append((ebn0_db, role, count, frame_errors, bit_errors, seconds))
        curves[role].append((ebn0_db, frame_errors / count, count))
    shared = sorted({x for x, _, _ in curves["float"]} & {x for x, _, _ in curves["fixed"]})

    rng = np.random.default_rng(chunk_seed(0.0, -1))
    at_target = {role: crossing(points) for role, points in curves.items()}
    spread = {role: bootstrap(points, rng) for role, points in curves.items()}

    scale = parse_scale(args.scale)[:HALVES]
    lines = [
        "Pinios-TDEC decoder accuracy",
        "",
        f"K {K}, memory {MEMORY}, POLY_FB 0x{POLY_FB:X}, POLY_FF 0x{POLY_FF:X}, QPP f1 {F1} f2 {F2}",
        f"E {E} (rate {K / E:.4f}, all positions sent), BPSK over AWGN, {HALVES} half-iterations, "
        "early stop off",
        f"Fixed: {VARIANTS[args.variant]}",
        f"  windows {decoder.resolve_windows(K, args.windows)}, SCALE[0..{HALVES - 1}] "
        f"{' '.join(map(str, scale))} (1/16)",
        f"  LLR = clip(round({args.gain:g} * 2y/sigma^2), -128, 127), IN_SHIFT {args.in_shift}, "
        f"DEC_SHIFT {args.dec_shift}",
        f"Float: {VARIANTS['float']}",
        f"Frames: seed {SEED_NAME}, {CHUNK} frames a chunk, the same frames for every model",
        f"Run time {elapsed:.0f} s on {args.procs} processes for {new_chunks} new chunks, "
        f"{args.batch} chunks decoded together",
        "Crossing: line fitted to log10(FER) over the two points on each side of the target, "
        "weighted by frame errors",
        f"Standard deviation: {BOOTSTRAPS} draws of every point's frame errors from the binomial "
        "of its frames and FER, crossing fitted again for each draw",
        "",
        "Eb/N0 dB  model  frames  frame errors  FER        BER        decode s",
    ]
    for ebn0_db, role, count, frame_errors, bit_errors, seconds in rows:
        lines.append(f"{ebn0_db:8.3f}  {role:<5}  {count:6d}  {frame_errors:12d}  "
                     f"{frame_errors / count:.3e}  {bit_errors / (count * K):.3e}  {seconds:8.0f}")
    lines.append(f"Decode time of all points {sum(row[5] for row in rows):.0f} s, "
                 "summed over processes from the chunk results")
    lines.append("")
    for role in ("float", "fixed"):
        value = at_target[role]
        if value is None:
            lines.append(f"Eb/N0 at FER {TARGET_FER:g}, {role}: not bracketed by the points run")
        else:
            sigma = spread[role]
            text = f" +/- {sigma:.4f}" if sigma is not None else " (standard deviation not measured)"
            lines.append(f"Eb/N0 at FER {TARGET_FER:g}, {role}: {value:.4f}{text} dB")
    if None in at_target.values():
        lines.append("Gap not measured: widen the Eb/N0 points")
        verdict = "FAIL"
    elif None in spread.values():
        lines.append("Gap not judged: the standard deviation of a crossing was not measured "
                     "(too many resamplings without a crossing)")
        verdict = "FAIL"
    elif shared:
        # both models decode the same frames at a shared point, so the two
        # crossings are not independent and the root sum of squares is wrong
        lines.append(f"Gap not judged: both curves hold the points {shared}")
        verdict = "FAIL"
    else:
        gap = at_target["fixed"] - at_target["float"]
        sigma = math.hypot(spread["fixed"], spread["float"])
        verdict = "PASS" if gap + 2 * sigma <= TARGET_GAP else "FAIL"
        lines.append(f"Gap {gap:.4f} +/- {sigma:.4f} dB (one standard deviation, root sum of squares of "
                     f"the two curves) against a target of {TARGET_GAP} dB: {verdict} "
                     "(gap plus two standard deviations)")
    report = "\n".join(lines) + "\n"
    with open(args.out, "w") as out:
        out.write(report)
    print(report, end="")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
