# =============================================================================
# ratematch.py : circular buffer, puncturing, combining
# =============================================================================

import numpy as np

from .fixed import round_shift, sat

HARQ_OFF     = 0
HARQ_STORE   = 1
HARQ_COMBINE = 2


def ncb_of(k, memory):
    return 3 * k + 4 * memory


# =============================================================================
# Transmission order
# =============================================================================

def transmitted_positions(k, memory, mask, period):
    q = np.arange(ncb_of(k, memory), dtype=np.int64)
    head = k + 2 * memory
    offset = np.maximum(q - head, 0) % period
    selected = (np.int64(mask) >> offset) & 1
    return q[(q < head) | (selected == 1)]


def visit_order(k, memory, k0, mask, period, e):
    """Circular-buffer position of every received value e."""
    positions = transmitted_positions(k, memory, mask, period)
    count = len(positions)
    start = int(np.searchsorted(positions, k0)) % count
    return positions[(start + np.arange(e)) % count], count


def rate_match(bits_w, k, memory, k0, mask, period, e):
    order, _ = visit_order(k, memory, k0, mask, period, e)
    return np.asarray(bits_w)[..., order]


# =============================================================================
# Receive side
# =============================================================================

def shift_input(llrs, in_shift):
    x = np.asarray(llrs, dtype=np.int64)
    if in_shift >= 0:
        return sat(x << in_shift, 8)
    return sat(round_shift(x, -in_shift), 8)


def derate(llrs, k, memory, k0, mask, period, in_shift, harq_mode, harq_old=None):
    """Accumulators A(q) of the Ncb positions, batched over leading axes."""
    llrs = np.asarray(llrs, dtype=np.int64)
    e = llrs.shape[-1]
    ncb = ncb_of(k, memory)
    if harq_mode == HARQ_COMBINE:
        acc = sat(np.broadcast_to(harq_old, llrs.shape[:-1] + (ncb,)), 8).copy()
    else:
        acc = np.zeros(llrs.shape[:-1] + (ncb,), dtype=np.int64)
    values = shift_input(llrs, in_shift)
    order, count = visit_order(k, memory, k0, mask, period, e)

    # Positions are distinct within one lap, so each lap is one vector step
    # and the saturating sums keep transmission order.
    for lap in range(0, e, count):
        index = order[lap:lap + count]
        acc[..., index] = sat(acc[..., index] + values[..., lap:lap + count], 8)
    return acc


def dec_input(acc, dec_shift):
    return sat(round_shift(acc, dec_shift), 6)
