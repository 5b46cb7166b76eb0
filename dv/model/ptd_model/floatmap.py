# =============================================================================
# floatmap.py : floating-point log-MAP turbo decoder
# =============================================================================

import numpy as np

from .decoder import STATES, Trellis, split_input


LAPP_LIMIT = 600.0


def _gamma4(lsa, lp):
    return np.stack([lsa + lp, lsa, lp, np.zeros_like(lsa)], axis=-1)


def _tail(lt, lq, memory, trellis):
    beta = np.full((lt.shape[0], STATES), -np.inf)
    if memory == 2:
        beta[:, [0, 4]] = 0.0
    else:
        beta[:, 0] = 0.0
    for i in range(memory - 1, -1, -1):
        gamma = _gamma4(lt[:, i], lq[:, i])
        beta = beta[:, trellis.tail_dst] + gamma[:, trellis.tail_label]
    return beta - beta.max(axis=1, keepdims=True)


# =============================================================================
# Constituent decoders
# =============================================================================
# Arrays are step, state, frame, so every step works on contiguous rows.
# Branch 2 s + a of state s = 4 r3 + j leads to state 2 j + a, so a block of
# 16 branch values viewed as (2, 4, 2, B) lines up with the predecessors
# (r3, j) and the successors (j, a). Branch values are expanded from the four
# labels one block of steps at a time to bound the memory.

BLOCK = 256


def _label_metrics(ls, la, lp):
    """Ls + La as (B, K) and the label metrics as (K, 4, B)."""
    lsa = ls + la
    return lsa, _gamma4(lsa.T, lp.T).transpose(0, 2, 1)


def _sweep(trellis, labels, alpha0, beta_end, ops, lapp_of):
    """Forward and backward recursions and the a posteriori LLR (K, B).

    ops gives the domain: combine (metric with branch), pair (two paths into
    a state) and normalize (one step of metrics, in place). lapp_of takes the
    metrics before, the labels and the metrics after a block of steps.
    """
    combine, pair, normalize = ops
    steps, _, batch = labels.shape
    blocks = [(lo, min(lo + BLOCK, steps)) for lo in range(0, steps, BLOCK)]
    cand = np.empty((2, 4, 2, batch))

    # forward recursion
    alpha = np.empty((steps + 1, STATES, batch))
    alpha[0] = alpha0
    for lo, hi in blocks:
        branch = labels[lo:hi][:, trellis.label]
        for k in range(lo, hi):
            combine(alpha[k].reshape(2, 4, 1, batch), branch[k - lo].reshape(2, 4, 2, batch), out=cand)
            pair(cand[0], cand[1], out=alpha[k + 1].reshape(4, 2, batch))
            normalize(alpha[k + 1])

    # backward recursion and a posteriori LLR, last block first
    lapp = np.empty((steps, batch))
    after = beta_end
    for lo, hi in reversed(blocks):
        n = hi - lo
        branch = labels[lo:hi][:, trellis.label]
        beta = np.empty((n + 1, STATES, batch))
        beta[n] = after
        for t in range(n - 1, -1, -1):
            combine(beta[t + 1].reshape(1, 4, 2, batch), branch[t].reshape(2, 4, 2, batch), out=cand)
            pair(cand[:, :, 0], cand[:, :, 1], out=beta[t].reshape(2, 4, batch))
            normalize(beta[t])
        after = beta[0]
        lapp[lo:hi] = lapp_of(alpha[lo:hi], labels[lo:hi], beta[1:])
    return lapp


def siso_logmap(trellis, ls, la, lp, beta_end, maxlog=False):
    """Whole-block log-MAP of one constituent; arrays are (B, K)."""
    pair = np.maximum if maxlog else np.logaddexp
    lsa, labels = _label_metrics(ls, la, lp)
    alpha0 = np.full((STATES, ls.shape[0]), -np.inf)
    alpha0[0] = 0.0

    def normalize(x):
        x -= x.max(axis=0)

    def lapp_of(alpha, labels, beta):
        n, _, batch = alpha.shape
        metric = (alpha.reshape(n, 2, 4, 1, batch) + labels[:, trellis.label].reshape(n, 2, 4, 2, batch)
                  + beta.reshape(n, 1, 4, 2, batch))
        metric = metric.reshape(n, 2 * STATES, batch)
        return pair.reduce(metric[:, trellis.u0], axis=1) - pair.reduce(metric[:, trellis.u1], axis=1)

    lapp = _sweep(trellis, labels, alpha0, beta_end.T, (np.add, pair, normalize), lapp_of)
    return lapp.T, lsa


def siso_bcjr(trellis, ls, la, lp, beta_end):
    """Whole-block MAP of one constituent in the probability domain.

    This equals log-MAP with the exact correction term and runs about twice
    as fast. Metrics are normalized at every step. Lapp is limited to
    +/-LAPP_LIMIT because a probability that small underflows in float64.
    """
    lsa, labels = _label_metrics(ls, la, lp)
    labels = np.exp(labels - labels.max(axis=1, keepdims=True))
    alpha0 = np.zeros((STATES, ls.shape[0]))
    alpha0[0] = 1.0
    end = np.exp(beta_end.T)

    def normalize(x):
        x /= x.sum(axis=0)

    def lapp_of(alpha, labels, beta):
        # path sums of each label, then the label weight applied once
        n, _, batch = alpha.shape
        paths = alpha.reshape(n, 2, 4, 1, batch) * beta.reshape(n, 1, 4, 2, batch)
        paths = paths.reshape(n, 2 * STATES, batch)
        weight = [paths[:, group].sum(axis=1) * labels[:, lab]
                  for lab, group in enumerate(trellis.label_groups)]
        with np.errstate(divide="ignore"):
            return np.log(weight[0] + weight[1]) - np.log(weight[2] + weight[3])

    lapp = _sweep(trellis, labels, alpha0, end / end.sum(axis=0), (np.multiply, np.add, normalize), lapp_of)
    return np.clip(lapp.T, -LAPP_LIMIT, LAPP_LIMIT), lsa


def decode_float(llr, k, memory, poly_fb, poly_ff, pi, half_iterations, maxlog=False, scale=None,
                 bcjr=True):
    """Hard decisions (B x K) after the given number of half-iterations.

    llr holds real-valued channel LLRs in circular-buffer order, zero where
    nothing was received. The reference is log-MAP with unscaled extrinsic.
    maxlog and scale (a factor per half-iteration) give the unquantised
    max-log-MAP decoder that the fixed-point design approximates. bcjr
    selects the probability-domain form of log-MAP.
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    trellis = Trellis(poly_fb, poly_ff)
    inputs = split_input(llr, k, memory)
    ls = inputs["ls"]
    parity = [inputs["lp1"], inputs["lp2"]]
    tails = [_tail(inputs["lt1"], inputs["lq1"], memory, trellis),
             _tail(inputs["lt2"], inputs["lq2"], memory, trellis)]
    order = [np.arange(k), np.asarray(pi)]
    ext = np.zeros_like(ls)
    lapp_nat = np.zeros_like(ls)

    for h in range(half_iterations):
        c = h & 1
        addr = order[c]
        if maxlog or not bcjr:
            lapp, lsa = siso_logmap(trellis, ls[:, addr], ext[:, addr], parity[c], tails[c], maxlog)
        else:
            lapp, lsa = siso_bcjr(trellis, ls[:, addr], ext[:, addr], parity[c], tails[c])
        ext[:, addr] = (lapp - lsa) * (1.0 if scale is None else scale[h])
        lapp_nat[:, addr] = lapp
    return (lapp_nat < 0).astype(np.uint8)
