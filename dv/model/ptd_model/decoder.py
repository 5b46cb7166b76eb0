# =============================================================================
# decoder.py : integer max-log-MAP turbo decoder
# =============================================================================

import numpy as np

from .crc import crc_check
from .fixed import sat

STATES    = 8
SUBWIN    = 32
START_LOW = -256
LSA_BITS  = 7
EXT_BITS  = 7
SOFT_BITS = 8

STOP_LIMIT  = 0
STOP_CRC    = 1
STOP_STABLE = 2


# =============================================================================
# Trellis
# =============================================================================

def _bits(value):
    return [(value >> i) & 1 for i in range(4)]


class Trellis:
    """Branch labels of the eight-state trellis for one polynomial pair.

    Branches are listed by (state, a), index 2 s + a.
    """

    def __init__(self, poly_fb, poly_ff):
        f = _bits(poly_fb)
        g = _bits(poly_ff)
        self.poly_fb = poly_fb
        self.poly_ff = poly_ff

        src, dst, label, inp = [], [], [], []
        for s in range(STATES):
            r1, r2, r3 = s & 1, (s >> 1) & 1, (s >> 2) & 1
            feedback = (f[1] & r1) ^ (f[2] & r2) ^ (f[3] & r3)
            for a in range(2):
                u = a ^ feedback
                p = (g[0] & a) ^ (g[1] & r1) ^ (g[2] & r2) ^ (g[3] & r3)
                src.append(s)
                dst.append(a + 2 * r1 + 4 * r2)
                inp.append(u)
                label.append(2 * u + p)
        self.src = np.array(src)
        self.dst = np.array(dst)
        self.inp = np.array(inp)
        self.label = np.array(label)
        self.u0 = np.flatnonzero(self.inp == 0)
        self.u1 = np.flatnonzero(self.inp == 1)

        # branches of each label, none for two labels when POLY_FF = POLY_FB
        self.label_groups = [np.flatnonzero(self.label == lab) for lab in range(4)]

        # the SISO cores rely on branch 2 s + a leading to state a + 2 (s & 3)
        assert np.array_equal(self.dst, self.src % 4 * 2 + np.arange(2 * STATES) % 2)

        # tail steps take the a = 0 branch of every state
        self.tail_dst = self.dst[0::2]
        self.tail_label = self.label[0::2]


def _gamma4(lsa, lp):
    # metrics of labels 2u+p: (0,0), (0,1), (1,0), (1,1)
    lsa = np.asarray(lsa, dtype=np.int64)
    lp = np.asarray(lp, dtype=np.int64)
    return np.stack([lsa + lp, lsa, lp, np.zeros_like(lsa)], axis=-1)


# =============================================================================
# Tail
# =============================================================================

def tail_start(memory):
    start = np.full(STATES, START_LOW, dtype=np.int64)
    if memory == 2:
        start[[0, 4]] = 0
    else:
        start[0] = 0
    return start


def tail_beta_batch(lt, lq, memory, trellis):
    lt = np.asarray(lt, dtype=np.int64).reshape(-1, memory)
    lq = np.asarray(lq, dtype=np.int64).reshape(-1, memory)
    beta = np.tile(tail_start(memory), (lt.shape[0], 1))
    for i in range(memory - 1, -1, -1):
        gamma = _gamma4(lt[:, i], lq[:, i])
        beta = beta[:, trellis.tail_dst] + gamma[:, trellis.tail_label]
    return beta


def tail_beta(lt, lq, memory, poly_fb, poly_ff):
    """beta(K) of one constituent from its m tail LLR pairs."""
    beta = tail_beta_batch(lt, lq, memory, Trellis(poly_fb, poly_ff))
    return [int(v) for v in beta[0]]


# =============================================================================
# SISO core
# =============================================================================
# Metrics are held state by state with the lanes last, so every step works on
# contiguous rows. Branch 2 s + a of state s = 4 r3 + j leads to state 2 j + a,
# so a (16, L) block of branch metrics viewed as (2, 4, 2, L) lines up with
# the predecessors (r3, j) and the successors (j, a) without a gather.

METRIC = np.int32
NO_PATH = -(1 << 30)


def _forward_step(trellis, alpha, labels, out):
    cand = alpha.reshape(2, 4, 1, -1) + labels[trellis.label].reshape(2, 4, 2, -1)
    np.maximum(cand[0], cand[1], out=out.reshape(4, 2, -1))


def _backward_step(trellis, beta, labels):
    cand = beta.reshape(1, 4, 2, -1) + labels[trellis.label].reshape(2, 4, 2, -1)
    return np.maximum(cand[:, :, 0], cand[:, :, 1]).reshape(STATES, -1)


def _lapp_step(trellis, alpha, labels, beta_next):
    # best path of each label, then the label metric added once
    paths = (alpha.reshape(2, 4, 1, -1) + beta_next.reshape(1, 4, 2, -1)).reshape(2 * STATES, -1)
    best = [np.max(paths[group], axis=0, initial=NO_PATH) + metric
            for group, metric in zip(trellis.label_groups, labels)]
    return np.maximum(best[0], best[1]) - np.maximum(best[2], best[3])


def siso_core(trellis, ls, la, lp, alpha0, beta_ends):
    """Run L windows of S steps side by side.

    ls, la, lp are (S, L), alpha0 is (L, 8) and beta_ends is (N, L, 8).
    Returns lapp and lsa as (S, L), alpha_end as (L, 8) and beta_starts as
    (N, L, 8), all exact integers. The metrics fit in 32 bits because a step
    adds at most 2^15 and a window has at most 6,144 steps.
    """
    steps, lanes = ls.shape
    subwins = -(-steps // SUBWIN)
    padded = subwins * SUBWIN
    last_len = steps - SUBWIN * (subwins - 1)

    lsa = sat(np.asarray(ls, dtype=np.int64) + la, LSA_BITS)
    lp = np.asarray(lp, dtype=np.int64)

    # label metrics in the order of _gamma4
    labels = np.zeros((padded, 4, lanes), dtype=METRIC)
    labels[:steps, 0] = lsa + lp
    labels[:steps, 1] = lsa
    labels[:steps, 2] = lp

    # forward recursion
    alpha = np.zeros((padded + 1, STATES, lanes), dtype=METRIC)
    alpha[0] = np.asarray(alpha0).T
    for k in range(steps):
        _forward_step(trellis, alpha[k], labels[k], alpha[k + 1])
    alpha_end = alpha[steps].T.astype(np.int64)

    # sub-windows side by side: (step in sub-window, row, sub-window x lane)
    def by_subwin(x):
        rows = x.shape[1]
        x = x.reshape(subwins, SUBWIN, rows, lanes).transpose(1, 2, 0, 3)
        return x.reshape(SUBWIN, rows, subwins * lanes)

    # backward recursion and a posteriori LLR, all sub-windows at once
    labels = by_subwin(labels)
    alpha = by_subwin(alpha[:padded])
    beta = np.asarray(beta_ends).transpose(2, 0, 1).reshape(STATES, subwins * lanes).astype(METRIC)
    lapp = np.empty((SUBWIN, subwins * lanes), dtype=METRIC)
    full_rows = (subwins - 1) * lanes
    for t in range(SUBWIN - 1, -1, -1):
        lapp[t] = _lapp_step(trellis, alpha[t], labels[t], beta)
        new = _backward_step(trellis, beta, labels[t])
        if t >= last_len:
            # short last sub-window has not started yet
            beta[:, :full_rows] = new[:, :full_rows]
        else:
            beta = new
    beta_starts = beta.reshape(STATES, subwins, lanes).transpose(1, 2, 0).astype(np.int64)

    lapp = lapp.reshape(SUBWIN, subwins, lanes).transpose(1, 0, 2).reshape(padded, lanes)[:steps]
    return lapp.astype(np.int64), lsa, alpha_end, beta_starts


def extrinsic(lapp, lsa, scale):
    le = np.asarray(lapp, dtype=np.int64) - lsa
    return sat((le * int(scale) + 8) >> 4, EXT_BITS)


def siso_window(ls, la, lp, poly_fb, poly_ff, alpha0, beta_ends, scale):
    """One window of S steps as one SISO engine runs it.

    alpha_end and beta_starts are exact and so carry the constant of the
    start vectors. Compare them with hardware metrics after subtracting
    element 0.
    """
    trellis = Trellis(poly_fb, poly_ff)
    ls = np.asarray(ls, dtype=np.int64).reshape(-1, 1)
    la = np.asarray(la, dtype=np.int64).reshape(-1, 1)
    lp = np.asarray(lp, dtype=np.int64).reshape(-1, 1)
    subwins = -(-ls.shape[0] // SUBWIN)
    beta_ends = np.asarray(beta_ends, dtype=np.int64).reshape(subwins, 1, STATES)
    alpha0 = np.asarray(alpha0, dtype=np.int64).reshape(1, STATES)

    lapp, lsa, alpha_end, beta_starts = siso_core(trellis, ls, la, lp, alpha0, beta_ends)
    ext = extrinsic(lapp, lsa, scale)
    return dict(
        lapp=[int(v) for v in lapp[:, 0]],
        ext=[int(v) for v in ext[:, 0]],
        hd=[int(v < 0) for v in lapp[:, 0]],
        alpha_end=[int(v) for v in alpha_end[0]],
        beta_starts=[[int(v) for v in beta_starts[n, 0]] for n in range(subwins)],
    )


# =============================================================================
# Turbo decoder
# =============================================================================

def resolve_windows(k, windows):
    if windows == 0:
        return 8 if k % 16 == 0 else 4
    return windows


def split_input(d, k, memory):
    """Split d(q) into systematic, parity and tail LLRs."""
    d = np.asarray(d)
    m = memory
    parity = d[..., k + 2 * m:3 * k + 2 * m]
    tail = d[..., 3 * k + 2 * m:3 * k + 4 * m]
    return dict(
        ls=d[..., :k],
        lt1=d[..., k:k + m],
        lt2=d[..., k + m:k + 2 * m],
        lp1=parity[..., 0::2],
        lp2=parity[..., 1::2],
        lq1=tail[..., 0::2],
        lq2=tail[..., 1::2],
    )


def decode(d, k, memory, poly_fb, poly_ff, pi, windows, scale, half_limit,
           min_half=0, stab_en=False, crc_len=0, crc_poly=0):
    """Decode one frame (d of Ncb values) or a batch (B x Ncb).

    Returns per-frame arrays: hd (B x K), soft (B x K), half_used, crc_pass,
    stop_reason and flips.
    """
    d = np.asarray(d, dtype=np.int64)
    single = d.ndim == 1
    if single:
        d = d[None, :]
    batch = d.shape[0]
    trellis = Trellis(poly_fb, poly_ff)
    inputs = split_input(d, k, memory)
    ls = inputs["ls"]
    parity = [inputs["lp1"], inputs["lp2"]]
    tails = [tail_beta_batch(inputs["lt1"], inputs["lq1"], memory, trellis),
             tail_beta_batch(inputs["lt2"], inputs["lq2"], memory, trellis)]
    order = [np.arange(k), np.asarray(pi, dtype=np.int64)]

    windows = resolve_windows(k, windows)
    steps = k // windows
    subwins = -(-steps // SUBWIN)
    lanes = batch * windows

    ext = np.zeros((batch, k), dtype=np.int64)
    hd_prev = (ls < 0).astype(np.uint8)
    alpha_prev = [None, None]
    beta_prev = [None, None]

    out_hd = np.zeros((batch, k), dtype=np.uint8)
    out_soft = np.zeros((batch, k), dtype=np.int64)
    out_half = np.zeros(batch, dtype=np.int64)
    out_pass = np.zeros(batch, dtype=bool)
    out_reason = np.zeros(batch, dtype=np.int64)
    out_flips = np.zeros(batch, dtype=np.int64)
    done = np.zeros(batch, dtype=bool)

    def to_lanes(x):
        return x.reshape(lanes, steps).T

    def from_lanes(x):
        return x.T.reshape(batch, k)

    for h in range(half_limit):
        c = h & 1
        run = h >> 1
        addr = order[c]

        # start vectors
        alpha0 = np.zeros((batch, windows, STATES), dtype=np.int64)
        alpha0[:, 0] = START_LOW
        alpha0[:, 0, 0] = 0
        beta_ends = np.zeros((batch, windows, subwins, STATES), dtype=np.int64)
        if run > 0:
            alpha0[:, 1:] = alpha_prev[c][:, :-1]
            beta_ends[:, :, :-1] = beta_prev[c][:, :, 1:]
            beta_ends[:, :-1, -1] = beta_prev[c][:, 1:, 0]
        beta_ends[:, -1, -1] = tails[c]
        beta_ends = beta_ends.reshape(lanes, subwins, STATES).transpose(1, 0, 2)

        # one half-iteration
        lapp, lsa, alpha_end, beta_starts = siso_core(
            trellis,
            to_lanes(ls[:, addr]),
            to_lanes(ext[:, addr]),
            to_lanes(parity[c]),
            alpha0.reshape(lanes, STATES),
            beta_ends,
        )
        lapp = from_lanes(lapp)
        lsa = from_lanes(lsa)

        # boundary metrics kept relative to state 0
        alpha_end = alpha_end.reshape(batch, windows, STATES)
        alpha_prev[c] = alpha_end - alpha_end[..., :1]
        beta_starts = beta_starts.transpose(1, 0, 2).reshape(batch, windows, subwins, STATES)
        beta_prev[c] = beta_starts - beta_starts[..., :1]

        # extrinsic, decisions and soft values by address
        ext[:, addr] = extrinsic(lapp, lsa, scale[h])
        hd = np.empty((batch, k), dtype=np.uint8)
        hd[:, addr] = lapp < 0
        soft = np.empty((batch, k), dtype=np.int64)
        soft[:, addr] = sat(lapp, SOFT_BITS)
        flips = np.count_nonzero(hd != hd_prev, axis=1)
        hd_prev = hd

        # stop tests
        used = h + 1
        crc_pass = np.zeros(batch, dtype=bool)
        if crc_len:
            for b in np.flatnonzero(~done):
                crc_pass[b] = crc_check(hd[b], crc_len, crc_poly)
        early = used >= min_half
        reason = np.full(batch, -1)
        reason[(used == half_limit)] = STOP_LIMIT
        if crc_len and early:
            reason[crc_pass] = STOP_CRC
        if stab_en and early:
            reason[flips == 0] = STOP_STABLE
        stop = (~done) & (reason >= 0)
        out_hd[stop] = hd[stop]
        out_soft[stop] = soft[stop]
        out_half[stop] = used
        out_pass[stop] = crc_pass[stop]
        out_reason[stop] = reason[stop]
        out_flips[stop] = flips[stop]
        done |= stop
        if done.all():
            break

    result = dict(hd=out_hd, soft=out_soft, half_used=out_half, crc_pass=out_pass,
                  stop_reason=out_reason, flips=out_flips)
    if single:
        result = {key: value[0] for key, value in result.items()}
    return result
