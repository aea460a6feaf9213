#!/usr/bin/env python3
"""Encoder and decoder round trips, float against bit-true, QPP permutations."""

import numpy as np

from common import Checker
from tfmodel import channel, codes, decoder, qpp_table


def main():
    check = Checker("codec")
    rng = np.random.default_rng(11)

    # termination returns both encoders to state 0 and fills the tail table
    for code in (codes.CODE_LTE, codes.CODE_CCSDS):
        tr = codes.trellis(code)
        bits = rng.integers(0, 2, 64)
        x, z = codes.rsc_encode(bits, code)
        state = 0
        for u in x:
            state = tr.next[state, u]
        check.expect(state == 0, "code %d tail does not end in state 0" % code)
        check.expect(np.array_equal(x[:64], bits), "code %d not systematic" % code)

    # LTE tail multiplexing on a hand-worked case
    bits = np.zeros(40, dtype=np.int64)
    bits[-1] = 1
    pi = codes.qpp_indices(40, 3, 10)
    d0, d1, d2 = codes.turbo_encode(bits, codes.CODE_LTE, pi)
    x1, z1 = codes.rsc_encode(bits, codes.CODE_LTE)
    x2, z2 = codes.rsc_encode(bits[pi], codes.CODE_LTE)
    expected = [[x1[40], z1[40], x1[41]], [z1[41], x1[42], z1[42]],
                [x2[40], z2[40], x2[41]], [z2[41], x2[42], z2[42]]]
    got = [[d0[40 + j], d1[40 + j], d2[40 + j]] for j in range(4)]
    check.expect(got == expected, "LTE tail layout %s" % got)

    # tail entries as each decoder reads them back
    for code in (codes.CODE_LTE, codes.CODE_CCSDS):
        bits = rng.integers(0, 2, 40)
        n = codes.trellis(code).memory
        d = codes.turbo_encode(bits, code, pi)
        x1, z1 = codes.rsc_encode(bits, code)
        x2, z2 = codes.rsc_encode(bits[pi], code)
        ls, lp = codes.tail_llrs(*d, code, 1)
        check.expect(np.array_equal(ls[:n], x1[40:]) and np.array_equal(lp[:n], z1[40:]),
                     "code %d decoder 1 tail entries" % code)
        ls, lp = codes.tail_llrs(*d, code, 2)
        sys2 = x2[40:] if code == codes.CODE_LTE else np.zeros(n, dtype=np.int64)
        check.expect(np.array_equal(ls[:n], sys2) and np.array_equal(lp[:n], z2[40:]),
                     "code %d decoder 2 tail entries" % code)

    # QPP pairs
    for K, (f1, f2) in qpp_table.KNOWN_PAIRS.items():
        check.expect(codes.is_permutation(codes.qpp_indices(K, f1, f2), K),
                     "listed pair (%d, %d) at K %d does not permute" % (f1, f2, K))
    check.expect(not codes.is_permutation(codes.qpp_indices(6144, 3, 480), 6144),
                 "f1 = 3 at K = 6144 permutes")
    for K in (40, 48, 104, 512, 1000, 2048, 4096, 6144, 8960):
        f1, f2 = codes.find_qpp(K)
        check.expect(codes.qpp_pair_valid(K, f1, f2)
                     and codes.is_permutation(codes.qpp_indices(K, f1, f2), K),
                     "search pair (%d, %d) at K %d" % (f1, f2, K))

    # decode at high SNR, bit-true and float
    for code, K, snr in ((codes.CODE_LTE, 1024, 2.5), (codes.CODE_CCSDS, 1024, 2.5),
                         (codes.CODE_LTE, 208, 4.0), (codes.CODE_CCSDS, 8960, 2.0)):
        f1, f2 = qpp_table.pair(K)
        pi = codes.qpp_indices(K, f1, f2)
        frames = 1 if K > 2000 else 8
        bits = rng.integers(0, 2, (frames, K))
        streams = codes.turbo_encode(bits, code, pi)
        llr = [channel.bpsk_llr(s, snr, rng) for s in streams]
        job = decoder.Job(code=code, K=K, f1=f1, f2=f2, cap=4)
        fixed_result = decoder.decode(job, *[channel.quantize(x) for x in llr])
        errors = int((fixed_result.hard != bits).sum())
        check.expect(errors == 0, "code %d K %d bit-true decoder has %d bit errors"
                     % (code, K, errors))
        check.expect(np.all(fixed_result.status == decoder.STATUS_OK)
                     and np.all(fixed_result.half_iterations == 8),
                     "code %d K %d status or count" % (code, K))
        if K > 2000:
            continue
        float_result = decoder.decode(job, *llr, arith=decoder.FloatArithmetic(),
                                      schedule=decoder.Schedule.full_block(K))
        check.expect(np.array_equal(float_result.hard, fixed_result.hard),
                     "code %d K %d float Log-MAP and bit-true decisions differ" % (code, K))
        same = decoder.decode(job, *llr, arith=decoder.FloatArithmetic(),
                              schedule=decoder.Schedule.hardware(K))
        check.expect(np.array_equal(same.hard, fixed_result.hard),
                     "code %d K %d same-schedule float decisions differ" % (code, K))
    check.finish()


if __name__ == "__main__":
    main()
