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


def siso_logmap(trellis, ls, la, lp, beta_end, maxlog=False):
    """Whole-block log-MAP of one constituent; arrays are (B, K)."""
    pair = np.maximum if maxlog else np.logaddexp
    batch, steps = ls.shape
    lsa = ls + la
    gamma = _gamma4(lsa, lp)

    # forward recursion from state 0
    gamma_fwd = gamma[..., trellis.fwd_label]
    alpha = np.empty((steps + 1, batch, STATES))
    alpha[0] = -np.inf
    alpha[0, :, 0] = 0.0
    for k in range(steps):
        cand = alpha[k][:, trellis.fwd_src] + gamma_fwd[:, k]
        a = pair(cand[:, 0::2], cand[:, 1::2])
        alpha[k + 1] = a - a.max(axis=1, keepdims=True)

    # backward recursion from the tail
    gamma_bwd = gamma[..., trellis.label]
    beta = np.empty((steps + 1, batch, STATES))
    beta[steps] = beta_end
    for k in range(steps - 1, -1, -1):
        cand = beta[k + 1][:, trellis.dst] + gamma_bwd[:, k]
        b = pair(cand[:, 0::2], cand[:, 1::2])
        beta[k] = b - b.max(axis=1, keepdims=True)

    # a posteriori LLR
    metric = (alpha[:steps][..., trellis.src] + gamma_bwd.transpose(1, 0, 2)
              + beta[1:][..., trellis.dst])
    lapp = (pair.reduce(metric[..., trellis.u0], axis=-1)
            - pair.reduce(metric[..., trellis.u1], axis=-1))
    return lapp.T, lsa


def siso_bcjr(trellis, ls, la, lp, beta_end):
    """Whole-block MAP of one constituent in the probability domain.

    This equals log-MAP with the exact correction term and runs about twice
    as fast. Metrics are normalized at every step. Lapp is limited to
    +/-LAPP_LIMIT because a probability that small underflows in float64.
    """
    batch, steps = ls.shape
    lsa = ls + la
    gamma = _gamma4(lsa, lp)
    gamma = np.exp(gamma - gamma.max(axis=-1, keepdims=True)).transpose(1, 0, 2)

    # forward recursion from state 0
    gamma_fwd = np.ascontiguousarray(gamma[..., trellis.fwd_label])
    alpha = np.empty((steps + 1, batch, STATES))
    alpha[0] = 0.0
    alpha[0, :, 0] = 1.0
    for k in range(steps):
        cand = alpha[k][:, trellis.fwd_src] * gamma_fwd[k]
        a = cand[:, 0::2] + cand[:, 1::2]
        alpha[k + 1] = a / a.sum(axis=1, keepdims=True)

    # backward recursion from the tail
    gamma_bwd = np.ascontiguousarray(gamma[..., trellis.label])
    beta = np.empty((steps + 1, batch, STATES))
    end = np.exp(beta_end)
    beta[steps] = end / end.sum(axis=1, keepdims=True)
    for k in range(steps - 1, -1, -1):
        cand = beta[k + 1][:, trellis.dst] * gamma_bwd[k]
        b = cand[:, 0::2] + cand[:, 1::2]
        beta[k] = b / b.sum(axis=1, keepdims=True)

    # a posteriori LLR
    metric = alpha[:steps][..., trellis.src] * gamma_bwd * beta[1:][..., trellis.dst]
    with np.errstate(divide="ignore"):
        lapp = np.log(metric[..., trellis.u0].sum(axis=-1)) - np.log(metric[..., trellis.u1].sum(axis=-1))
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
