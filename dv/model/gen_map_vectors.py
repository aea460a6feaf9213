#!/usr/bin/env python3
"""Write stimulus and expected results of decoder 1 half-iterations for the MAP testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tfmodel import channel, codes, decoder, fixed, hexio, qpp_table  # noqa: E402

METRIC_VECTOR_STATES = 16


def random_apriori(rng, K):
    """9-bit a-priori values in +-255, mostly small and sometimes saturated."""
    kind = rng.random(K)
    small = np.rint(rng.normal(0.0, 40.0, K)).astype(np.int64)
    wide = rng.integers(-fixed.EXT_MAX, fixed.EXT_MAX + 1, K)
    rails = rng.choice([-fixed.EXT_MAX, fixed.EXT_MAX], K)
    la = np.where(kind < 0.75, small, np.where(kind < 0.92, wide, rails))
    return fixed.sat(la, fixed.EXT_MAX)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--k", type=int, required=True)
    parser.add_argument("--code", choices=["lte", "ccsds"], required=True)
    parser.add_argument("--correction", type=int, choices=[0, 1, 2, 3], required=True)
    parser.add_argument("--scale", type=int, required=True)
    parser.add_argument("--passes", type=int, required=True)
    parser.add_argument("--snr-db", type=float, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--corner", action="store_true",
                        help="steer the first max* of every recursion to x1 and x2")
    args = parser.parse_args()

    K = args.k
    if K % 8 or not 40 <= K <= 8960:
        parser.error("K must be a multiple of 8 from 40 to 8960")
    if not 0 <= args.scale < 32:
        parser.error("scale is a 5-bit value")
    if args.passes < 1:
        parser.error("at least one pass")
    code = codes.CODE_LTE if args.code == "lte" else codes.CODE_CCSDS
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # random codeword through the channel
    f1, f2 = qpp_table.pair(K)
    pi = codes.qpp_indices(K, f1, f2)
    bits = rng.integers(0, 2, (1, K))
    streams = codes.turbo_encode(bits, code, pi)
    d0, d1, d2 = [channel.quantize(channel.bpsk_llr(s, args.snr_db, rng)) for s in streams]
    ls = d0[:, :K]
    lp = d1[:, :K]
    tail_ls, tail_lp = codes.tail_llrs(d0, d1, d2, code, 1)

    if args.corner:
        ls, lp = ls.copy(), lp.copy()
        steer = corner_steps(K)
        ls[0, steer] = CORNER_A
        lp[0, steer] = CORNER_B
        counts = count_differences()

    tr = codes.trellis(code)
    arith = decoder.FixedArithmetic(args.correction, args.scale)
    sched = decoder.Schedule.hardware(K)
    tail_beta = decoder.tail_vector(arith, tr, tail_ls, tail_lp)

    with open(os.path.join(args.out, "config.txt"), "w") as out:
        out.write("%d %d %d %d %d\n" % (K, code, args.correction, args.scale, args.passes))
    hexio.write_words(os.path.join(args.out, "tail.hex"),
                      [hexio.pack([(tail_lp[0, j], 8), (tail_ls[0, j], 8)])
                       for j in range(codes.TAIL_ENTRIES)], 4)
    tail_word = np.zeros(METRIC_VECTOR_STATES, dtype=np.int64)
    tail_word[:tr.states] = tail_beta[0]
    hexio.write_words(os.path.join(args.out, "tail_beta.hex"),
                      [hexio.vector_word(tail_word, fixed.METRIC_BITS)], 52)

    def vector(values):
        states = np.zeros(METRIC_VECTOR_STATES, dtype=np.int64)
        states[:tr.states] = values
        return hexio.vector_word(states, fixed.METRIC_BITS)

    units = decoder.MAP_UNITS
    window_at = {int(start): w for w, start in enumerate(sched.win_start)}
    segment_ending = {int(start + length): g
                      for g, (start, length) in enumerate(sched.segments)}
    M = K // units
    stored = None
    for p in range(args.passes):
        # neighbour vectors of every unit, 0 where the unit ignores them
        alpha_in = [0] * units
        beta_in = [0] * (units - 1) + [vector(tail_beta[0])]
        if stored is not None:
            for u in range(1, units):
                alpha_in[u] = vector(stored.alpha_end[0, segment_ending[u * M]])
            for u in range(units - 1):
                beta_in[u] = vector(stored.beta_start[0, window_at[(u + 1) * M]])
        hexio.write_words(os.path.join(args.out, "pass%d_alpha_in.hex" % p), alpha_in, 52)
        hexio.write_words(os.path.join(args.out, "pass%d_beta_in.hex" % p), beta_in, 52)

        la = random_apriori(rng, K)[None, :]
        if args.corner and p == 0:
            la[0, steer] = 0
        out = decoder.half_iteration(arith, sched, tr, ls, lp, la, tail_beta, stored)
        stored = out
        hexio.write_words(os.path.join(args.out, "pass%d_in.hex" % p),
                          [hexio.pack([(la[0, t], 9), (lp[0, t], 8), (ls[0, t], 8)])
                           for t in range(K)], 7)
        hexio.write_words(os.path.join(args.out, "pass%d_out.hex" % p),
                          [hexio.pack([(out.hard[0, t], 1), (out.llr[0, t], 8),
                                       (out.extrinsic[0, t], 9)])
                           for t in range(K)], 5)

    if args.corner:
        print("max* operands at x1, x2: state metrics %s, LLR stage %s"
              % (counts["metric"].tolist(), counts["llr"].tolist()))
        if not np.all(counts["metric"] > 0):
            sys.exit("the steered inputs did not reach x1 and x2 in the state metrics")


# With uniform vectors the two branches into a state differ by A + B and A - B, so
# A = 40 and B = 18 put 58 and 22 in front of the first max* of every recursion.
CORNER_A = 40
CORNER_B = 18
CORNER_DIFFERENCES = (22, 58)


def corner_steps(K):
    """First step of every segment (alpha) and last step of every window (beta)."""
    M = K // decoder.MAP_UNITS
    steps = set()
    for j in range(decoder.MAP_UNITS):
        first = -(-M // 2)
        for start, length in ((j * M, first), (j * M + first, M - first)):
            steps.add(start)
            for end in range(start + decoder.WINDOW, start + length, decoder.WINDOW):
                steps.add(end - 1)
            steps.add(start + length - 1)
    return np.array(sorted(steps))


def count_differences():
    """Counts the max* operands at x1 and x2 in the model, which must see both."""
    counts = {"metric": np.zeros(2, dtype=np.int64), "llr": np.zeros(2, dtype=np.int64)}
    plain13 = fixed.maxstar13
    plain = fixed.maxstar

    def maxstar13(a, b, mode):
        d = np.abs(fixed.signed13(np.asarray(a) - np.asarray(b)))
        counts["metric"] += [(d == x).sum() for x in CORNER_DIFFERENCES]
        return plain13(a, b, mode)

    def maxstar(a, b, mode):
        d = np.abs(np.asarray(a) - np.asarray(b))
        counts["llr"] += [(d == x).sum() for x in CORNER_DIFFERENCES]
        return plain(a, b, mode)

    fixed.maxstar13 = maxstar13
    fixed.maxstar = maxstar
    return counts


if __name__ == "__main__":
    main()
