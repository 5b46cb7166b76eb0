# =============================================================================
# encoder.py : RSC constituents, tails and circular buffer
# =============================================================================

import numpy as np

from .ratematch import ncb_of


def _bits(value):
    return [(value >> i) & 1 for i in range(4)]


def constituent(u, memory, poly_fb, poly_ff):
    """Parity of K steps, then tail systematic and tail parity bits.

    u is K bits or a batch of them (B x K).
    """
    f = _bits(poly_fb)
    g = _bits(poly_ff)
    u = np.asarray(u, dtype=np.uint8)
    r1 = np.zeros(u.shape[:-1], dtype=np.uint8)
    r2 = np.zeros_like(r1)
    r3 = np.zeros_like(r1)
    parity = np.empty(u.shape, dtype=np.uint8)

    for k in range(u.shape[-1]):
        feedback = (f[1] & r1) ^ (f[2] & r2) ^ (f[3] & r3)
        a = u[..., k] ^ feedback
        parity[..., k] = (g[0] & a) ^ (g[1] & r1) ^ (g[2] & r2) ^ (g[3] & r3)
        r1, r2, r3 = a, r1, r2

    tail_sys = np.empty(u.shape[:-1] + (memory,), dtype=np.uint8)
    tail_par = np.empty_like(tail_sys)
    for i in range(memory):
        tail_sys[..., i] = (f[1] & r1) ^ (f[2] & r2) ^ (f[3] & r3)
        tail_par[..., i] = (g[1] & r1) ^ (g[2] & r2) ^ (g[3] & r3)
        r1, r2, r3 = np.zeros_like(r1), r1, r2
    return parity, tail_sys, tail_par


def circular_buffer(c, k, memory, poly_fb, poly_ff, pi):
    """Bits w(q) of the Ncb positions for information bits c."""
    c = np.asarray(c, dtype=np.uint8)
    m = memory
    z1, x1, q1 = constituent(c, m, poly_fb, poly_ff)
    z2, x2, q2 = constituent(c[..., np.asarray(pi)], m, poly_fb, poly_ff)
    w = np.empty(c.shape[:-1] + (ncb_of(k, m),), dtype=np.uint8)
    w[..., :k] = c
    w[..., k:k + m] = x1
    w[..., k + m:k + 2 * m] = x2
    w[..., k + 2 * m:3 * k + 2 * m:2] = z1
    w[..., k + 2 * m + 1:3 * k + 2 * m:2] = z2
    w[..., 3 * k + 2 * m::2] = q1
    w[..., 3 * k + 2 * m + 1::2] = q2
    return w
