#!/usr/bin/env python3
"""Vectorized half-iterations against the plain-integer version."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, HERE)

import scalar_map  # noqa: E402
from tfmodel import channel, codes, decoder, qpp_table  # noqa: E402
from gen_map_vectors import random_apriori  # noqa: E402

CASES = [
    # code, K, correction, scale, snr, passes
    (0, 40, 2, 16, 0.5, 3),
    (1, 40, 1, 11, 1.0, 3),
    (0, 104, 0, 16, 2.0, 2),
    (1, 200, 2, 31, 0.0, 3),
    (0, 328, 3, 13, 30.0, 2),
    (1, 600, 2, 16, 0.7, 3),
    (0, 1056, 2, 14, 1.0, 3),
    (1, 1024, 2, 16, 1.0, 2),
    (0, 1032, 1, 12, 0.5, 2),
]


def main():
    failures = 0
    rng = np.random.default_rng(7)
    for code, K, mode, scale, snr, passes in CASES:
        f1, f2 = qpp_table.pair(K)
        bits = rng.integers(0, 2, (1, K))
        streams = codes.turbo_encode(bits, code, codes.qpp_indices(K, f1, f2))
        d0, d1, d2 = [channel.quantize(channel.bpsk_llr(s, snr, rng)) for s in streams]
        tls, tlp = codes.tail_llrs(d0, d1, d2, code, 1)
        tr = codes.trellis(code)
        arith = decoder.FixedArithmetic(mode, scale)
        sched = decoder.Schedule.hardware(K)
        tail = decoder.tail_vector(arith, tr, tls, tlp)
        ref_tail = scalar_map.tail(code, [int(v) for v in tls[0]], [int(v) for v in tlp[0]])
        if list(tail[0]) != ref_tail:
            print("FAIL tail vector code %d K %d" % (code, K))
            failures += 1
        stored = None
        ref_stored = None
        for p in range(passes):
            la = random_apriori(rng, K)
            out = decoder.half_iteration(arith, sched, tr, d0[:, :K], d1[:, :K],
                                         la[None, :], tail, stored)
            ext, llr, hard, ref_stored = scalar_map.half_iteration(
                code, mode, scale, [int(v) for v in d0[0, :K]], [int(v) for v in d1[0, :K]],
                [int(v) for v in la], ref_tail, ref_stored)
            stored = out
            for name, mine, ref in (("extrinsic", out.extrinsic[0], ext),
                                    ("llr", out.llr[0], llr), ("hard", out.hard[0], hard)):
                bad = np.nonzero(np.asarray(mine) != np.asarray(ref))[0]
                if bad.size:
                    print("FAIL code %d K %d correction %d pass %d %s differs at %d steps, first %d"
                          % (code, K, mode, p, name, bad.size, bad[0]))
                    failures += 1

    # whole jobs: decoder 2 reads and writes through the interleaver
    for code, K, mode, scale in ((0, 104, 2, 16), (1, 48, 1, 12)):
        f1, f2 = qpp_table.pair(K)
        pi = codes.qpp_indices(K, f1, f2)
        bits = rng.integers(0, 2, (1, K))
        d0, d1, d2 = [channel.quantize(channel.bpsk_llr(s, 0.5, rng))
                      for s in codes.turbo_encode(bits, code, pi)]
        job = decoder.Job(code=code, K=K, f1=f1, f2=f2, correction=mode, scale=scale, cap=3)
        result = decoder.decode(job, d0, d1, d2)
        tails = [scalar_map.tail(code, *[[int(v) for v in a[0]]
                                        for a in codes.tail_llrs(d0, d1, d2, code, dec)])
                 for dec in (1, 2)]
        ls = [int(v) for v in d0[0, :K]]
        ext = [0] * K
        stored = [None, None]
        for h in range(6):
            if h % 2 == 0:
                out, _, hard, stored[0] = scalar_map.half_iteration(
                    code, mode, scale, ls, [int(v) for v in d1[0, :K]], ext, tails[0], stored[0])
                ext = out
            else:
                out, _, hard_i, stored[1] = scalar_map.half_iteration(
                    code, mode, scale, [ls[p] for p in pi], [int(v) for v in d2[0, :K]],
                    [ext[p] for p in pi], tails[1], stored[1])
                ext = [0] * K
                hard = [0] * K
                for i, p in enumerate(pi):
                    ext[p] = out[i]
                    hard[p] = hard_i[i]
            if list(result.extrinsic[h][0]) != ext:
                print("FAIL job code %d K %d half-iteration %d extrinsics" % (code, K, h + 1))
                failures += 1
        if list(result.hard[0]) != hard:
            print("FAIL job code %d K %d delivered decisions" % (code, K))
            failures += 1

    if failures:
        sys.exit(1)
    print("PASS scalar cross-check of %d half-iteration cases and 2 jobs" % len(CASES))


if __name__ == "__main__":
    main()
