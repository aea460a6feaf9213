#!/usr/bin/env python3
"""Write QPP pairs with their verdict, found by generating the whole permutation."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tfmodel import codes  # noqa: E402


def pairs(K, rng):
    step = codes.radical(K)
    step = step if step % 2 == 0 else 2 * step
    coprime = [f for f in range(1, K, 2) if math.gcd(f, K) == 1]
    yield int(rng.choice(coprime)), int(step * rng.integers(0, max(1, K // step)))
    yield int(rng.integers(0, K // 2)) * 2 + 1, int(rng.integers(0, K // 2)) * 2
    yield int(rng.integers(0, K)), int(rng.integers(0, K))
    yield int(rng.choice(coprime)), int(rng.integers(0, K // 2)) * 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    valid = 0
    checks = [(K, f1, f2) for K in range(40, 8961, 8) for f1, f2 in pairs(K, rng)]

    # every even f2 at the largest K, where the powers of f2 are widest
    largest = 8960
    coprime = [f for f in range(1, largest, 2) if math.gcd(f, largest) == 1]
    checks += [(largest, int(rng.choice(coprime)), f2) for f2 in range(0, largest, 2)]

    # the pair of DR-13, which passes the field checks but repeats positions
    checks.append((6144, 3, 0))

    for K, f1, f2 in checks:
        verdict = codes.is_permutation(codes.qpp_indices(K, f1, f2), K)
        valid += verdict
        lines.append("%04x%04x%04x%x" % (K, f1, f2, int(verdict)))
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n" + "f" * 13 + "\n")
    print("%d pairs, %d permutations" % (len(lines), valid))


if __name__ == "__main__":
    main()
