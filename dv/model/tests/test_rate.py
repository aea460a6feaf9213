#!/usr/bin/env python3
"""Circular buffer, combining and rate matching round trips."""

import numpy as np

from common import Checker
from tfmodel import channel, codes, decoder, fixed, qpp_table, rate


def combine_loop(buffer, positions, values):
    b = [int(v) for v in buffer]
    for p, v in zip(positions, values):
        b[p] = max(-127, min(127, b[p] + int(v)))
    return np.array(b)


def main():
    check = Checker("rate")
    rng = np.random.default_rng(21)

    # buffer structure
    for K, filler in ((40, 0), (1024, 12), (6144, 100), (8960, 0)):
        perm = rng.permutation(32)
        cb = rate.CircularBuffer(K, filler, perm)
        check.expect(cb.Ncb == 3 * 32 * -(-(K + 4) // 32), "Ncb at K %d" % K)
        check.expect(int(cb.null.sum()) == 3 * cb.ND + 2 * filler, "null count at K %d" % K)
        flat = cb.position.ravel()
        check.expect(np.unique(flat).size == flat.size, "positions repeat at K %d" % K)
        check.expect(np.all(cb.entry[cb.position[2]] == np.arange(K + 4)), "stream 2 map")
    words = rate.colperm_to_registers(np.arange(32))
    check.expect(words[0] == 0x03020100 and
                 np.array_equal(rate.colperm_from_registers(words), np.arange(32)),
                 "column permutation registers")

    # combining order with saturation and wrap
    cb = rate.CircularBuffer(64, 5)
    start = rng.integers(-127, 128, cb.Ncb)
    for E, k0 in ((50, 0), (300, 17), (900, cb.Ncb - 1)):
        order = cb.fill_order(k0, E)
        check.expect(not np.any(cb.null[order]), "null position filled")
        e = rng.integers(-128, 128, E)
        streams, b = rate.recover_circular(e, 64, 5, k0, harq_in=start)
        seed = start.copy()
        seed[cb.null] = 0
        check.expect(np.array_equal(b, combine_loop(seed, order, e)),
                     "combining E %d k0 %d" % (E, k0))
        check.expect(np.all(streams[:2, :5] == 127), "filler LLRs")

    # encoder rate matching, channel and rate recovery
    for code, K, filler, E, k0, perm in ((codes.CODE_LTE, 1024, 0, 3200, 0, None),
                                         (codes.CODE_CCSDS, 512, 16, 1400, 300,
                                          rng.permutation(32)),
                                         (codes.CODE_LTE, 104, 8, 900, 55, rng.permutation(32))):
        f1, f2 = qpp_table.pair(K)
        pi = codes.qpp_indices(K, f1, f2)
        bits = rng.integers(0, 2, K)
        bits[:filler] = 0
        coded = rate.encode_job(bits, code, pi, filler, k0, E, perm)
        packed = rate.pack_bits(coded)
        check.expect(np.array_equal(rate.unpack_bits(packed, E), coded), "bit packing")
        e = channel.quantize(channel.bpsk_llr(coded, 3.0, rng, rate=K / E))
        streams, b = rate.recover_circular(e, K, filler, k0, perm)
        job = decoder.Job(code=code, K=K, f1=f1, f2=f2, cap=6)
        result = decoder.decode(job, *[s[None, :] for s in streams])
        errors = int((result.hard[0] != bits).sum())
        check.expect(errors == 0, "code %d K %d E %d round trip has %d errors"
                     % (code, K, E, errors))

        # two halves combined give the same soft buffer as one transmission
        # when nothing saturates
        small = fixed.sat(e, 20)
        half = E // 2
        _, first = rate.recover_circular(small[:half], K, filler, k0, perm)
        cb = rate.CircularBuffer(K, filler, perm)
        k1 = int(cb.fill_order(k0, half + 1)[-1])
        _, second = rate.recover_circular(small[half:], K, filler, k1, perm, harq_in=first)
        _, whole = rate.recover_circular(small, K, filler, k0, perm)
        check.expect(np.array_equal(second, whole), "HARQ combine of two halves")

    # natural order input
    K = 40
    x = rng.integers(-128, 128, 3 * (K + 4))
    streams, b = rate.recover_natural(x, K, 3)
    check.expect(streams[0, 10] == fixed.sat(x[30], 127) and streams[2, 5] == fixed.sat(x[17], 127),
                 "natural layout")
    check.expect(np.all(streams[:2, :3] == 127) and streams[2, 0] == fixed.sat(x[2], 127),
                 "natural filler")
    harq = rng.integers(-127, 128, x.size)
    _, b = rate.recover_natural(x, K, 3, harq_in=harq)
    check.expect(np.array_equal(b, fixed.sat(harq + x, 127)), "natural combining")
    check.finish()


if __name__ == "__main__":
    main()
