"""Fixed-point helpers and the max* operator."""

import numpy as np

FRAC_BITS = 4
LLR_MAX = 127
EXT_MAX = 255
METRIC_BITS = 13
METRIC_MOD = 1 << METRIC_BITS
METRIC_MASK = METRIC_MOD - 1
STAGE_BITS = 15
KNOWN_STATE_OFFSET = 1024

CORR_MAXLOG = 0
CORR_CONSTANT = 1
CORR_BESTFIT = 2


def sat(x, m):
    return np.clip(x, -m, m)


def wrap13(x):
    return np.asarray(x) & METRIC_MASK


def signed13(x):
    return ((np.asarray(x) + 4096) & METRIC_MASK) - 4096


def correction_formula(x, mode):
    """f(x) of the correction mode for integer differences x >= 0."""
    x = np.asarray(x)
    if mode == CORR_MAXLOG:
        return np.zeros_like(x)
    if mode == CORR_CONSTANT:
        return np.where(x <= 24, 8, 0).astype(x.dtype)
    # code 3 is reserved and behaves as best fit
    first = 10 - (x >> 2) - (x >> 4)
    second = 4 - (x >> 4)
    return np.where(x <= 22, first, np.where(x <= 57, second, 0)).astype(x.dtype)


# every mode is 0 from x = 58 on, so a 64-entry table covers it
CORRECTION_TABLE = np.array([correction_formula(np.arange(64), m) for m in range(4)])


def correction(x, mode):
    x = np.asarray(x)
    return CORRECTION_TABLE[mode][np.minimum(x, 63)].astype(x.dtype)


def maxstar(a, b, mode):
    """Ordinary signed max* with the correction of the mode."""
    a = np.asarray(a)
    b = np.asarray(b)
    return np.maximum(a, b) + correction(np.abs(a - b), mode)


# correction of every wrapped difference (a - b) mod 2^13, read as signed
WRAPPED_CORRECTION = np.array([correction(np.abs(signed13(np.arange(METRIC_MOD))), m)
                               for m in range(4)])


def maxstar13(a, b, mode):
    """max* of two wrapped 13-bit metrics, result wrapped again."""
    d = (np.asarray(a) - np.asarray(b)) & METRIC_MASK
    larger = np.where(d < METRIC_MOD // 2, a, b)
    return (larger + WRAPPED_CORRECTION[mode][d]) & METRIC_MASK

