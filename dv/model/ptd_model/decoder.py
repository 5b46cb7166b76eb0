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

    Branches are listed by (state, a), index 2 s + a. The forward order lists
    the two branches into each state d as (d >> 1) and (d >> 1) + 4.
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

        # forward order: predecessors of state d
        fwd_src, fwd_label = [], []
        for d in range(STATES):
            for r3 in range(2):
                s = (d >> 1) + 4 * r3
                b = 2 * s + (d & 1)
                assert self.dst[b] == d
                fwd_src.append(s)
                fwd_label.append(self.label[b])
        self.fwd_src = np.array(fwd_src)
        self.fwd_label = np.array(fwd_label)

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

def siso_core(trellis, ls, la, lp, alpha0, beta_ends):
    """Run L windows of S steps side by side.

    ls, la, lp are (S, L), alpha0 is (L, 8) and beta_ends is (N, L, 8).
    Returns lapp and lsa as (S, L), alpha_end as (L, 8) and beta_starts as
    (N, L, 8), all exact integers.
    """
    steps, lanes = ls.shape
    subwins = -(-steps // SUBWIN)
    padded = subwins * SUBWIN
    last_len = steps - SUBWIN * (subwins - 1)

    lsa = sat(np.asarray(ls, dtype=np.int64) + la, LSA_BITS)
    gamma = _gamma4(lsa, lp)

    # forward recursion
    gamma_fwd = gamma[..., trellis.fwd_label]
    alpha = np.empty((steps + 1, lanes, STATES), dtype=np.int64)
    alpha[0] = alpha0
    for k in range(steps):
        cand = alpha[k][:, trellis.fwd_src] + gamma_fwd[k]
        np.maximum(cand[:, 0::2], cand[:, 1::2], out=alpha[k + 1])

    # backward recursion, all sub-windows at once
    gamma_bwd = np.zeros((padded, lanes, 2 * STATES), dtype=np.int64)
    gamma_bwd[:steps] = gamma[..., trellis.label]
    gamma_bwd = gamma_bwd.reshape(subwins, SUBWIN, lanes, 2 * STATES)
    gamma_bwd = gamma_bwd.transpose(1, 0, 2, 3).reshape(SUBWIN, subwins * lanes, 2 * STATES)
    beta = np.array(beta_ends, dtype=np.int64).reshape(subwins * lanes, STATES)
    beta_next = np.empty((SUBWIN, subwins * lanes, STATES), dtype=np.int64)
    full_rows = (subwins - 1) * lanes
    for t in range(SUBWIN - 1, -1, -1):
        beta_next[t] = beta
        cand = beta[:, trellis.dst] + gamma_bwd[t]
        new = np.maximum(cand[:, 0::2], cand[:, 1::2])
        if t >= last_len:
            # short last sub-window has not started yet
            beta[:full_rows] = new[:full_rows]
        else:
            beta = new
    beta_starts = beta.reshape(subwins, lanes, STATES)
    beta_next = beta_next.reshape(SUBWIN, subwins, lanes, STATES)
    beta_next = beta_next.transpose(1, 0, 2, 3).reshape(padded, lanes, STATES)[:steps]

    # a posteriori LLR
    metric = alpha[:steps][..., trellis.src] + gamma[..., trellis.label] + beta_next[..., trellis.dst]
    lapp = metric[..., trellis.u0].max(axis=-1) - metric[..., trellis.u1].max(axis=-1)
    return lapp, lsa, alpha[steps].copy(), beta_starts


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
