#!/usr/bin/env python3
# =============================================================================
# siso_vectors.py : SISO engine test vectors from the reference model
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ptd_model import decoder  # noqa: E402
from ptd_model.fixed import sat  # noqa: E402

STATES = 8
SUBWIN = 32
METRIC_MOD = 1024
START_LOW = -256


# =============================================================================
# Helpers
# =============================================================================

def block_start():
    return [0] + [START_LOW] * (STATES - 1)


def relative(vector):
    return [int(v) - int(vector[0]) for v in vector]


def modulo(vector):
    return [v % METRIC_MOD for v in relative(vector)]


def subwindows(steps):
    return -(-steps // SUBWIN)


def random_vector(rng, spread):
    return [0] + [int(v) for v in rng.integers(-spread // 2, spread // 2 + 1, STATES - 1)]


# =============================================================================
# Spread of the radix-4 recursions
# =============================================================================
# Written from the trellis definition, apart from the model, so the bound
# checker's measured maxima can be compared with an independent figure.

def two_step_paths(poly_fb, poly_ff):
    f = [(poly_fb >> i) & 1 for i in range(4)]
    g = [(poly_ff >> i) & 1 for i in range(4)]

    def step(state, a):
        r1, r2, r3 = state & 1, (state >> 1) & 1, (state >> 2) & 1
        u = a ^ (f[1] & r1) ^ (f[2] & r2) ^ (f[3] & r3)
        p = (g[0] & a) ^ (g[1] & r1) ^ (g[2] & r2) ^ (g[3] & r3)
        return u, p, a + 2 * r1 + 4 * r2

    paths = []
    for s0 in range(STATES):
        for a0 in range(2):
            for a1 in range(2):
                u0, p0, s1 = step(s0, a0)
                u1, p1, s2 = step(s1, a1)
                paths.append((s0, s2, u0, p0, u1, p1))
    return paths


def gamma(lsa, lp, u, p):
    return (lsa if u == 0 else 0) + (lp if p == 0 else 0)


def recursion_spreads(paths, lsa, lp, alpha0, beta_ends):
    steps = len(lsa)
    pair_bm = []
    for k in range(0, steps, 2):
        pair_bm.append([gamma(lsa[k], lp[k], u0, p0) + gamma(lsa[k + 1], lp[k + 1], u1, p1)
                        for (_, _, u0, p0, u1, p1) in paths])
    metric_spread = 0
    cand_spread = 0

    alpha = relative(alpha0)
    for bm in pair_bm:
        cands = [[] for _ in range(STATES)]
        for (s0, s2, *_), branch in zip(paths, bm):
            cands[s2].append(alpha[s0] + branch)
        cand_spread = max(cand_spread, max(max(c) - min(c) for c in cands))
        alpha = [max(c) for c in cands]
        metric_spread = max(metric_spread, max(alpha) - min(alpha))

    for n, beta_end in enumerate(beta_ends):
        beta = relative(beta_end)
        pairs = range(SUBWIN // 2 * n, min(SUBWIN // 2 * (n + 1), steps // 2))
        for k in reversed(pairs):
            cands = [[] for _ in range(STATES)]
            for (s0, s2, *_), branch in zip(paths, pair_bm[k]):
                cands[s0].append(beta[s2] + branch)
            cand_spread = max(cand_spread, max(max(c) - min(c) for c in cands))
            beta = [max(c) for c in cands]
            metric_spread = max(metric_spread, max(beta) - min(beta))
    return metric_spread, cand_spread


# =============================================================================
# Vector file
# =============================================================================

class VectorFile:
    def __init__(self, path):
        self.path = path
        self.lines = []
        self.metric_spread = 0
        self.cand_spread = 0

    def window(self, ls, la, lp, addr, hd_old, poly_fb, poly_ff, alpha0, beta_ends, scale):
        steps = len(ls)
        assert steps % 2 == 0 and 6 <= steps <= 6144
        assert len(beta_ends) == subwindows(steps)
        result = decoder.siso_window(ls, la, lp, poly_fb, poly_ff, alpha0, beta_ends, scale)
        lsa = [int(v) for v in sat(np.asarray(ls) + np.asarray(la), 7)]
        soft = [int(v) for v in sat(result["lapp"], 8)]

        metric, cand = recursion_spreads(two_step_paths(poly_fb, poly_ff), lsa, lp, alpha0,
                                         beta_ends)
        self.metric_spread = max(self.metric_spread, metric)
        self.cand_spread = max(self.cand_spread, cand)

        self.lines.append(f"W {steps} {poly_fb} {poly_ff} {scale}")
        self.lines.append("A " + " ".join(str(v) for v in modulo(alpha0)))
        for k in range(steps):
            flip = result["hd"][k] ^ hd_old[k]
            self.lines.append(f"S {ls[k]} {la[k]} {lp[k]} {addr[k]} {hd_old[k]} "
                              f"{result['ext'][k]} {result['hd'][k]} {soft[k]} {flip}")
        for beta_end in beta_ends:
            self.lines.append("B " + " ".join(str(v) for v in modulo(beta_end)))
        for beta_start in result["beta_starts"]:
            self.lines.append("X " + " ".join(str(v) for v in modulo(beta_start)))
        self.lines.append("E " + " ".join(str(v) for v in modulo(result["alpha_end"])))
        return result

    def write(self, check_spread=True):
        if check_spread:
            self.lines.append(f"M {self.metric_spread} {self.cand_spread}")
        with open(self.path, "w") as out:
            out.write("\n".join(self.lines) + "\n")


# =============================================================================
# Tests
# =============================================================================

POLYS = [(0xD, 0xB), (0x7, 0x5), (0x9, 0xB), (0xB, 0xD), (0x5, 0x7), (0xF, 0x9), (0xB, 0x9),
         (0x7, 0x3), (0xD, 0x1), (0x5, 0x2)]

SIZES = [6, 8, 10, 30, 32, 34, 36, 62, 64, 66, 94, 96, 98, 126, 128, 130, 200, 398, 400, 402]


def random_inputs(rng, steps):
    ls = [int(v) for v in rng.integers(-31, 32, steps)]
    la = [int(v) for v in rng.integers(-63, 64, steps)]
    lp = [int(v) for v in rng.integers(-31, 32, steps)]
    addr = [int(v) for v in rng.integers(0, 8192, steps)]
    hd_old = [int(v) for v in rng.integers(0, 2, steps)]
    return ls, la, lp, addr, hd_old


def random_window(vectors, rng, steps, poly_fb, poly_ff, first=False):
    ls, la, lp, addr, hd_old = random_inputs(rng, steps)
    alpha0 = block_start() if first else random_vector(rng, 240)
    beta_ends = [random_vector(rng, 240) for _ in range(subwindows(steps))]
    scale = int(rng.choice([0, 16, int(rng.integers(0, 17))]))
    vectors.window(ls, la, lp, addr, hd_old, poly_fb, poly_ff, alpha0, beta_ends, scale)


def test_sizes(path, seed):
    rng = np.random.default_rng(seed)
    vectors = VectorFile(path)
    for index, steps in enumerate(SIZES):
        random_window(vectors, rng, steps, 0xD, 0xB, first=(index % 3 == 0))
    vectors.write()


def test_long(path, seed):
    rng = np.random.default_rng(seed)
    vectors = VectorFile(path)
    for index, steps in enumerate((6144, 1534, 770)):
        random_window(vectors, rng, steps, 0xD, 0xB, first=(index == 0))
    vectors.write()


def test_polys(path, seed):
    rng = np.random.default_rng(seed)
    vectors = VectorFile(path)
    for poly_fb, poly_ff in POLYS:
        for steps in (40, 64, 98):
            random_window(vectors, rng, steps, poly_fb, poly_ff, first=(steps == 40))
    vectors.write()


def test_iterations(path, seed, poly_fb, poly_ff, memory, windows, steps, runs):
    """Windows of one constituent over several runs with next-iteration start.

    The a priori input of a run is the extrinsic of the previous run at the
    same step, which keeps the values realistic without an interleaver.
    """
    rng = np.random.default_rng(seed)
    vectors = VectorFile(path)
    k = windows * steps
    subs = subwindows(steps)
    ls, _, lp, addr, _ = random_inputs(rng, k)
    tail = decoder.tail_beta([int(v) for v in rng.integers(-31, 32, memory)],
                             [int(v) for v in rng.integers(-31, 32, memory)],
                             memory, poly_fb, poly_ff)
    ext = [0] * k
    hd_prev = [int(v < 0) for v in ls]
    alpha_prev = None
    beta_prev = None
    for run in range(runs):
        scale = int(rng.integers(8, 17))
        alpha_now, beta_now = [], []
        new_ext, new_hd = [0] * k, [0] * k
        for w in range(windows):
            span = slice(w * steps, (w + 1) * steps)
            if w == 0:
                alpha0 = block_start()
            elif run == 0:
                alpha0 = [0] * STATES
            else:
                alpha0 = relative(alpha_prev[w - 1])
            beta_ends = []
            for n in range(subs):
                if n == subs - 1 and w == windows - 1:
                    beta_ends.append(tail)
                elif run == 0:
                    beta_ends.append([0] * STATES)
                elif n < subs - 1:
                    beta_ends.append(relative(beta_prev[w][n + 1]))
                else:
                    beta_ends.append(relative(beta_prev[w + 1][0]))
            result = vectors.window(ls[span], ext[span], lp[span], addr[span], hd_prev[span],
                                    poly_fb, poly_ff, alpha0, beta_ends, scale)
            alpha_now.append(result["alpha_end"])
            beta_now.append(result["beta_starts"])
            new_ext[span] = result["ext"]
            new_hd[span] = result["hd"]
        ext, hd_prev = new_ext, new_hd
        alpha_prev, beta_prev = alpha_now, beta_now
    vectors.write()


def saturated_inputs(rng, steps, pattern):
    if pattern == "zero":
        signs_s = np.ones(steps, dtype=int)
        signs_p = np.ones(steps, dtype=int)
    elif pattern == "ones":
        signs_s = -np.ones(steps, dtype=int)
        signs_p = -np.ones(steps, dtype=int)
    elif pattern == "alternate":
        signs_s = np.where(np.arange(steps) % 2 == 0, 1, -1)
        signs_p = np.where(np.arange(steps) % 4 < 2, 1, -1)
    else:
        signs_s = rng.choice([-1, 1], steps)
        signs_p = rng.choice([-1, 1], steps)
    ls = [int(31 * s) for s in signs_s]
    la = [int(32 * s) for s in signs_s]
    lp = [int(31 * s) for s in signs_p]
    return ls, la, lp


def test_saturated(path, seed):
    # Feedback 11 and feedforward 15 octal read with D^0 first is 0x9 and 0xB,
    # the same code as 1+D^3 and 1+D+D^3. Read with D^0 last it is 0x9 and 0xD.
    rng = np.random.default_rng(seed)
    vectors = VectorFile(path)
    for poly_fb, poly_ff in [(0x9, 0xB), (0xD, 0xB), (0xB, 0x9), (0x9, 0xD)]:
        for pattern in ("zero", "ones", "alternate", "random"):
            for steps in (32, 66):
                ls, la, lp = saturated_inputs(rng, steps, pattern)
                addr = list(range(steps))
                hd_old = [int(v < 0) for v in ls]
                beta_ends = [[0] * STATES for _ in range(subwindows(steps))]
                beta_ends[-1] = block_start()
                vectors.window(ls, la, lp, addr, hd_old, poly_fb, poly_ff, block_start(),
                               beta_ends, 16)
    vectors.write()


def test_review(path, seed, low=START_LOW):
    """Memory 3, feedback 1+D+D^3, feedforward 1+D^3, all-zero codeword.

    With a block-start low value of -282 instead of -256 the radix-4
    candidates of state 0 in the second pair differ by 532.
    """
    rng = np.random.default_rng(seed)
    vectors = VectorFile(path)
    alpha0 = [0] + [low] * (STATES - 1)
    for steps, saturated in ((32, 32), (100, 100), (64, 4)):
        ls, la, lp, addr, _ = random_inputs(rng, steps)
        ls[:saturated] = [31] * saturated
        la[:saturated] = [32] * saturated
        lp[:saturated] = [31] * saturated
        hd_old = [0] * steps
        beta_ends = [[0] * STATES for _ in range(subwindows(steps))]
        vectors.window(ls, la, lp, addr, hd_old, 0xB, 0x9, alpha0, beta_ends, 16)
    vectors.write()


def test_bound_violation(path, seed):
    """A forward start vector with a spread of 600, which the checker must catch."""
    rng = np.random.default_rng(seed)
    ls, la, lp, addr, hd_old = random_inputs(rng, 32)
    lines = ["W 32 13 11 16", "A " + " ".join(str(v % METRIC_MOD) for v in
                                               [0, 300, -300, 0, 0, 0, 0, 0])]
    for k in range(32):
        lines.append(f"S {ls[k]} {la[k]} {lp[k]} {addr[k]} {hd_old[k]} 0 0 0 0")
    lines.append("B " + " ".join(["0"] * STATES))
    lines.append("X " + " ".join(["0"] * STATES))
    lines.append("E " + " ".join(["0"] * STATES))
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


TESTS = {
    "sizes": lambda path: test_sizes(path, 101),
    "sizes_stall": lambda path: test_sizes(path, 202),
    "polys": lambda path: test_polys(path, 303),
    "long": lambda path: test_long(path, 313),
    "iter_m3": lambda path: test_iterations(path, 404, 0xD, 0xB, 3, 4, 100, 4),
    "iter_m2": lambda path: test_iterations(path, 505, 0x7, 0x5, 2, 3, 66, 3),
    "iter_long": lambda path: test_iterations(path, 606, 0x9, 0xB, 3, 2, 400, 3),
    "saturated": lambda path: test_saturated(path, 707),
    "review": lambda path: test_review(path, 808),
    "bound_violation": lambda path: test_bound_violation(path, 909),
    "review_282": lambda path: test_review(path, 808, low=-282),
}


def main():
    parser = argparse.ArgumentParser(description="Write SISO engine test vectors.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("tests", nargs="*", help="tests to write (default all)")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.tests or TESTS:
        TESTS[name](os.path.join(args.out, name + ".vec"))


if __name__ == "__main__":
    main()
