# =============================================================================
# floatmap.py : floating-point log-MAP turbo decoder
# =============================================================================

import numpy as np

from .decoder import STATES, Trellis, split_input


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


def siso_logmap(trellis, ls, la, lp, beta_end):
    """Whole-block log-MAP of one constituent; arrays are (B, K)."""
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
        a = np.logaddexp(cand[:, 0::2], cand[:, 1::2])
        alpha[k + 1] = a - a.max(axis=1, keepdims=True)

    # backward recursion from the tail
    gamma_bwd = gamma[..., trellis.label]
    beta = np.empty((steps + 1, batch, STATES))
    beta[steps] = beta_end
    for k in range(steps - 1, -1, -1):
        cand = beta[k + 1][:, trellis.dst] + gamma_bwd[:, k]
        b = np.logaddexp(cand[:, 0::2], cand[:, 1::2])
        beta[k] = b - b.max(axis=1, keepdims=True)

    # a posteriori LLR
    metric = (alpha[:steps][..., trellis.src] + gamma_bwd.transpose(1, 0, 2)
              + beta[1:][..., trellis.dst])
    lapp = (np.logaddexp.reduce(metric[..., trellis.u0], axis=-1)
            - np.logaddexp.reduce(metric[..., trellis.u1], axis=-1))
    return lapp.T, lsa


def decode_float(llr, k, memory, poly_fb, poly_ff, pi, half_iterations):
    """Hard decisions (B x K) after the given number of half-iterations.

    llr holds real-valued channel LLRs in circular-buffer order, zero where
    nothing was received.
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
        lapp, lsa = siso_logmap(trellis, ls[:, addr], ext[:, addr], parity[c], tails[c])
        ext[:, addr] = lapp - lsa
        lapp_nat[:, addr] = lapp
    return (lapp_nat < 0).astype(np.uint8)
