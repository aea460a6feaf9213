#!/usr/bin/env python3
"""Demapper model against a plain-integer version, at the corners of every field."""

import numpy as np

from common import Checker
from tfmodel import demap


def correction(x, mode):
    if mode == 0:
        return 0
    if mode == 1:
        return 8 if x <= 24 else 0
    if x <= 22:
        return 10 - (x >> 2) - (x >> 4)
    if x <= 57:
        return 4 - (x >> 4)
    return 0


def maxstar(a, b, mode):
    return max(a, b) + correction(abs(a - b), mode)


def fold(values, mode):
    while len(values) > 1:
        values = [maxstar(values[n], values[n + 1], mode) for n in range(0, len(values), 2)]
    return values[0]


def scalar_dimension(r, s, b, mode):
    """LLRs of one dimension, label bit b - 1 first, from plain integer arithmetic."""
    t = (s * r) >> 8
    metrics = []
    for j in range(1 << b):
        a = 2 * j - ((1 << b) - 1)
        metrics.append((2 * a * t - a * a * s) >> 4)
    # segment tree, level i holds the max* of aligned blocks of 2^i levels
    levels = [metrics]
    for _ in range(b - 1):
        levels.append([maxstar(levels[-1][n], levels[-1][n + 1], mode)
                       for n in range(0, len(levels[-1]), 2)])
    out = []
    for i in range(b - 1, -1, -1):
        side = {0: [], 1: []}
        for block, node in enumerate(levels[i]):
            j = block << i
            side[((j ^ (j >> 1)) >> i) & 1].append(node)
        llr = fold(side[0], mode) - fold(side[1], mode)
        assert -(1 << 31) <= llr < (1 << 31)
        out.append(max(-127, min(127, llr)))
    return out


def main():
    check = Checker("demap_scalar")
    rng = np.random.default_rng(5)
    corners = [-32768, -32767, -7937, -256, -1, 0, 1, 255, 7936, 32767]
    scales = [0, 1, 2, 255, 256, 4096, 65534, 65535]
    for b in range(1, 6):
        for mode in range(4):
            cases = [(r, s) for r in corners for s in scales]
            cases += [(int(rng.integers(-32768, 32768)), int(rng.integers(0, 65536)))
                      for _ in range(200)]
            cases += [(int(rng.integers(-(1 << b), 1 << b)) * 128, int(rng.integers(1, 600)))
                      for _ in range(200)]
            r = np.array([c[0] for c in cases])
            s = np.array([c[1] for c in cases])
            got = demap.dimension(r, s, b, mode)
            wrong = sum(list(got[n]) != scalar_dimension(int(r[n]), int(s[n]), b, mode)
                        for n in range(len(cases)))
            check.expect(wrong == 0, "b %d mode %d: %d of %d cases differ" % (b, mode, wrong,
                                                                           len(cases)))
    check.finish()


if __name__ == "__main__":
    main()
