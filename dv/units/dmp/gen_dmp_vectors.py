#!/usr/bin/env python3
"""Write tf_dmp input groups and their expected LLRs from the model."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from tfmodel import demap, fixed  # noqa: E402

MODES = (0, 1, 2, 3)
EXTREMES = (-32768, -32767, -1, 0, 1, 32767)
SCALES = (0, 1, 0xFFFF)


def pack_symbol(i, q, s, unused):
    return (i & 0xFFFF) | ((q & 0xFFFF) << 16) | ((s & 0xFFFF) << 32) | ((unused & 0xFFFF) << 48)


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.symbols = 0
        self.saturated = 0
        self.open = 0

    def group(self, b, mode, i, q, s, owner=None, last=None):
        """One group of len(i) symbols; unused slots carry random bits."""
        rng = self.rng
        count = len(i)
        assert 1 <= count <= 4
        word = 0
        for n in range(4):
            if n < count:
                symbol = pack_symbol(int(i[n]), int(q[n]), int(s[n]), int(rng.integers(0, 1 << 16)))
            else:
                symbol = int(rng.integers(0, 1 << 63)) | (int(rng.integers(0, 2)) << 63)
            word |= symbol << (64 * n)
        llr = demap.demap(np.asarray(i), np.asarray(q), np.asarray(s), b, mode).ravel()
        self.saturated += int((np.abs(llr) == fixed.LLR_MAX).sum())
        self.open += int((np.abs(llr) < fixed.LLR_MAX).sum())
        out = 0
        for m, value in enumerate(llr):
            out |= (int(value) & 0xFF) << (8 * m)
        owner = int(rng.integers(0, 2)) if owner is None else owner
        last = int(rng.integers(0, 2)) if last is None else last
        self.lines.append("%x %x %x %x %x %064x %02x %080x" % (
            count, b - 1, mode, owner, last, word, llr.size, out))
        self.symbols += count

    def random_symbols(self, b, count, kind):
        """I, Q and s of count symbols, near the levels or over the whole range."""
        rng = self.rng
        top = (1 << b) - 1
        if kind == "full":
            i = rng.integers(-32768, 32768, count)
            q = rng.integers(-32768, 32768, count)
            s = rng.integers(0, 1 << 16, count)
        else:
            level = rng.integers(0, 1 << b, (2, count)) * 2 - top
            sigma = rng.uniform(0.05, 1.5)
            r = np.clip(np.rint((level + rng.normal(0, sigma, (2, count))) * 256), -32768, 32767)
            i, q = r.astype(np.int64)
            # scales from 1/16 to 16, many of them small enough to keep the LLRs open
            s = np.rint(2.0 ** rng.uniform(-4, 4, count) * 256).astype(np.int64)
        return i, q, s

    def write(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines) + "\n")


def directed(w):
    rng = w.rng
    for b in range(1, 6):
        for mode in MODES:
            top = (1 << b) - 1
            # every extreme of I and Q against every special scale
            cases = [(i, q, s) for i in EXTREMES for q in EXTREMES[::-1] for s in SCALES]
            # every level exactly, and halfway between levels, at a moderate scale
            for j in range(1 << b):
                a = 2 * j - top
                cases.append((a * 256, -a * 256, 64))
                cases.append((a * 256 + 256, a * 256 - 256, 300))
            # scales that saturate every output, and scales that keep them open
            cases += [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)), 0xFFFF)
                      for _ in range(8)]
            cases += [(int(rng.integers(-top, top + 1)) * 256, int(rng.integers(-top, top + 1)) * 256, 1)
                      for _ in range(8)]
            n = 0
            while n < len(cases):
                count = int(rng.integers(1, 5))
                chunk = cases[n:n + count]
                n += count
                w.group(b, mode, *zip(*chunk))


def random_groups(w, groups):
    rng = w.rng
    for _ in range(groups):
        b = int(rng.integers(1, 6))
        mode = int(rng.integers(0, 4))
        count = int(rng.integers(1, 5))
        kind = "full" if rng.random() < 0.2 else "levels"
        # runs of the same settings, then a switch without a bubble
        for _ in range(int(rng.integers(1, 4))):
            w.group(b, mode, *w.random_symbols(b, count, kind))
            count = int(rng.integers(1, 5))


def rate_groups(w, groups):
    rng = w.rng
    for n in range(groups):
        b = 1 + n % 5
        w.group(b, n % 4, *w.random_symbols(b, 4, "levels"), owner=n & 1, last=int(n % 7 == 0))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=("directed", "random", "rate"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--groups", type=int, default=3000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    w = Writer(np.random.default_rng(args.seed))
    if args.kind == "directed":
        directed(w)
    elif args.kind == "random":
        random_groups(w, args.groups)
    else:
        rate_groups(w, args.groups)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    w.write(args.out)
    print("%s: %d groups, %d symbols, %d saturated and %d open LLRs"
          % (args.out, len(w.lines), w.symbols, w.saturated, w.open))
    if args.kind != "rate" and (w.saturated == 0 or w.open == 0):
        sys.exit("FAIL vectors cover only saturated or only open LLRs")


if __name__ == "__main__":
    main()
