# =============================================================================
# qpp.py : QPP interleaver and its parameter check
# =============================================================================

from math import gcd, isqrt

import numpy as np

# Coefficients in the style of the common LTE table
KNOWN_COEFFICIENTS = {
    40:   (3, 10),
    48:   (7, 12),
    56:   (19, 42),
    64:   (7, 16),
    72:   (7, 18),
    80:   (11, 20),
    88:   (5, 22),
    96:   (11, 24),
    104:  (7, 26),
    112:  (41, 84),
    120:  (103, 90),
    128:  (15, 32),
    136:  (9, 34),
    144:  (17, 108),
    152:  (9, 38),
    160:  (21, 120),
    176:  (21, 44),
    192:  (23, 48),
    200:  (13, 50),
    256:  (15, 32),
    512:  (31, 64),
    1024: (31, 64),
    6144: (263, 480),
}


def qpp_valid(k, f1, f2):
    return f1 < k and f2 < k and gcd(f1, k) == 1 and pow(f2, 12, k) == 0


def qpp_permutation(k, f1, f2):
    j = np.arange(k, dtype=np.int64)
    return (f1 * j + f2 * j * j) % k


def is_permutation(pi, k):
    pi = np.asarray(pi, dtype=np.int64)
    if pi.shape != (k,) or pi.min() < 0 or pi.max() >= k:
        return False
    return np.unique(pi).size == k


def radical(n):
    product, p = 1, 2
    while p * p <= n:
        if n % p == 0:
            product *= p
            while n % p == 0:
                n //= p
        p += 1
    return product * (n if n > 1 else 1)


def qpp_coefficients(k):
    if k in KNOWN_COEFFICIENTS:
        return KNOWN_COEFFICIENTS[k]
    rad = radical(k)
    f2 = rad * max(1, k // (8 * rad))
    f1 = isqrt(k) | 1
    while gcd(f1, k) != 1:
        f1 += 2
    return f1, f2
