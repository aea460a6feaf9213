"""Soft demapper of I/Q symbols."""

import numpy as np

from . import fixed


def levels(b):
    j = np.arange(1 << b)
    return 2 * j - ((1 << b) - 1)


def tree(values, mode):
    """Balanced max* tree over the last axis, pairs in increasing order."""
    while values.shape[-1] > 1:
        values = fixed.maxstar(values[..., 0::2], values[..., 1::2], mode)
    return values[..., 0]


def dimension(r, s, b, mode):
    """LLRs (..., b) of one dimension, label bit b - 1 first."""
    r = np.asarray(r, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    a = levels(b)
    t = (s * r) >> 8
    metrics = (2 * a * t[..., None] - a * a * s[..., None]) >> 4
    gray = np.arange(1 << b) ^ (np.arange(1 << b) >> 1)

    # segment tree: nodes[i] holds the blocks of 2^i levels
    nodes = [metrics]
    for _ in range(b - 1):
        nodes.append(fixed.maxstar(nodes[-1][..., 0::2], nodes[-1][..., 1::2], mode))

    out = []
    for i in range(b - 1, -1, -1):
        block_label = (gray[:: 1 << i] >> i) & 1
        m0 = tree(nodes[i][..., block_label == 0], mode)
        m1 = tree(nodes[i][..., block_label == 1], mode)
        out.append(fixed.sat(m0 - m1, fixed.LLR_MAX))
    return np.stack(out, axis=-1)


def demap(i_values, q_values, scales, b, mode):
    """LLRs (N, 2 b) of N symbols, I bits before Q bits."""
    return np.concatenate([dimension(i_values, scales, b, mode),
                           dimension(q_values, scales, b, mode)], axis=-1)


def parse_symbols(data):
    """I, Q (signed) and s (unsigned) of 8-byte little-endian symbols."""
    raw = np.frombuffer(bytes(data), dtype="<u8").astype(np.uint64)
    i = (raw & 0xFFFF).astype(np.int64)
    q = ((raw >> 16) & 0xFFFF).astype(np.int64)
    s = ((raw >> 32) & 0xFFFF).astype(np.int64)
    return np.where(i >= 32768, i - 65536, i), np.where(q >= 32768, q - 65536, q), s


def exact_dimension(r, s, b):
    """Natural-log LLRs in LLR units, for comparison."""
    a = levels(b)
    r = np.asarray(r, dtype=np.float64) / 256.0
    s = np.asarray(s, dtype=np.float64) / 256.0
    metrics = 2 * a * (s * r)[..., None] - a * a * s[..., None]
    gray = np.arange(1 << b) ^ (np.arange(1 << b) >> 1)
    out = []
    for i in range(b - 1, -1, -1):
        bit = (gray >> i) & 1
        out.append(np.logaddexp.reduce(metrics[..., bit == 0], axis=-1)
                   - np.logaddexp.reduce(metrics[..., bit == 1], axis=-1))
    return np.stack(out, axis=-1)
