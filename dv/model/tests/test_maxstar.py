#!/usr/bin/env python3
"""Correction functions and max* at the segment edges."""

import numpy as np

from common import Checker
from tfmodel import fixed

# f(x) by mode, worked out by hand from the correction table
EXPECTED = {
    0: {0: 0, 22: 0, 24: 0, 58: 0},
    1: {0: 8, 23: 8, 24: 8, 25: 0, 58: 0},
    2: {0: 10, 3: 10, 4: 9, 15: 7, 16: 5, 21: 4, 22: 4, 23: 3, 31: 3, 32: 2,
        56: 1, 57: 1, 58: 0, 59: 0, 1000: 0},
    3: {0: 10, 22: 4, 23: 3, 57: 1, 58: 0},
}


def main():
    check = Checker("maxstar")
    for mode, table in EXPECTED.items():
        for x, value in table.items():
            got = int(fixed.correction(np.array([x]), mode)[0])
            check.expect(got == value, "mode %d f(%d) = %d, expected %d" % (mode, x, got, value))
            formula = int(fixed.correction_formula(np.array([x]), mode)[0])
            check.expect(got == formula, "mode %d table and formula differ at %d" % (mode, x))

    # best fit against the line segments in LLR units, shifts floor the slopes
    for x in range(0, 80):
        real = x / 16.0
        if x <= 22:
            line = 0.6250 - 0.3125 * real
        elif x <= 57:
            line = 0.2500 - 0.0625 * real
        else:
            line = 0.0
        got = int(fixed.correction(np.array([x]), 2)[0]) / 16.0
        check.expect(abs(got - line) <= 2 / 16.0, "best fit %d off its line" % x)

    # signed and wrapped max*
    cases = [
        (fixed.maxstar, (40, 18, 2), 40 + 4),
        (fixed.maxstar, (-100, -42, 2), -42 + 0),
        (fixed.maxstar, (7, 7, 1), 15),
        (fixed.maxstar13, (8190, 5, 2), 14),
        (fixed.maxstar13, (100, 8000, 2), 100),
        (fixed.maxstar13, (4000, 8100, 1), 4000),
        (fixed.maxstar13, (8180, 8191, 2), 7),
        (fixed.maxstar13, (5, 8190, 0), 5),
    ]
    for func, (a, b, mode), value in cases:
        got = int(func(np.array([a]), np.array([b]), mode)[0])
        check.expect(got == value, "%s(%d, %d, mode %d) = %d, expected %d"
                     % (func.__name__, a, b, mode, got, value))
        swapped = int(func(np.array([b]), np.array([a]), mode)[0])
        check.expect(swapped == got, "%s not symmetric at (%d, %d)" % (func.__name__, a, b))
    check.finish()


if __name__ == "__main__":
    main()
