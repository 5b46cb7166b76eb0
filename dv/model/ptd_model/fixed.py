# =============================================================================
# fixed.py : saturation and rounding helpers
# =============================================================================

import numpy as np


def sat(x, bits):
    limit = (1 << (bits - 1)) - 1
    return np.clip(np.asarray(x, dtype=np.int64), -limit, limit)


def round_shift(x, shift):
    x = np.asarray(x, dtype=np.int64)
    if shift == 0:
        return x
    return (x + (1 << (shift - 1))) >> shift
