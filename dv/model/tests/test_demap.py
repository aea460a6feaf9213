#!/usr/bin/env python3
"""Demapper outputs against natural-log LLRs."""

import numpy as np

from common import Checker
from tfmodel import demap, fixed


# largest error of one integer max* in LLR units, by correction mode
SPEC_ERROR = {0: 0.694, 1: 0.299, 2: 0.108}


def correction_error(mode):
    """Largest |f(x) - ln(1 + e^-x)| over integer differences, in LLR units."""
    x = np.arange(0, 1024)
    return np.max(np.abs(fixed.correction(x, mode) / 16.0 - np.log1p(np.exp(-x / 16.0))))


def bound(b, mode):
    return 2 * (b - 1) * SPEC_ERROR[mode] + 2 * (((1 << b) - 1) / 128 + 1 / 16)


def main():
    check = Checker("demap")
    rng = np.random.default_rng(9)
    for mode, error in SPEC_ERROR.items():
        check.expect(correction_error(mode) <= error, "mode %d errs by %.4f"
                     % (mode, correction_error(mode)))
    for b in range(1, 6):
        top = (1 << b) - 1
        for mode in (0, 1, 2):
            count = 2000
            scale = rng.integers(16, 2048, count)
            level = rng.integers(0, 1 << b, count) * 2 - top
            r = np.clip(np.rint((level + rng.normal(0, 0.6, count)) * 256), -32768, 32767)
            r = r.astype(np.int64)
            got = demap.dimension(r, scale, b, mode)
            exact = demap.exact_dimension(r, scale, b)
            open_range = np.abs(got) < fixed.LLR_MAX
            limit = bound(b, mode)
            worst = np.max(np.abs(got / 16.0 - exact)[open_range], initial=0.0)
            check.expect(worst <= limit, "b %d mode %d worst error %.3f above %.3f"
                         % (b, mode, worst, limit))
            sign_ok = np.all((np.sign(got) == np.sign(exact)) | (np.abs(exact) <= limit))
            check.expect(sign_ok, "b %d mode %d sign" % (b, mode))

    # symbol parsing
    raw = bytes([0x00, 0x81, 0xFF, 0x7F, 0x34, 0x12, 0xAA, 0xBB])
    i, q, s = demap.parse_symbols(raw)
    check.expect((i[0], q[0], s[0]) == (-32512, 32767, 0x1234), "symbol fields")
    check.finish()


if __name__ == "__main__":
    main()
