#!/usr/bin/env python3
"""Write stimulus and expected results of decoder 1 half-iterations for the MAP testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tfmodel import channel, codes, decoder, fixed, hexio, qpp_table, spread  # noqa: E402

METRIC_VECTOR_STATES = 16

# With uniform vectors the two branches into a state differ by A + B and A - B, so
# A = 40 and B = 18 put 58 and 22 in front of the level-1 max* of the first pair
# of a recursion, and the same inputs at its second step reach the level-2 max*.
CORNER_A = 40
CORNER_B = 18
CORNER_DIFFERENCES = (22, 58)


def random_apriori(rng, K):
    """9-bit a-priori values in +-255, mostly small and sometimes saturated."""
    kind = rng.random(K)
    small = np.rint(rng.normal(0.0, 40.0, K)).astype(np.int64)
    wide = rng.integers(-fixed.EXT_MAX, fixed.EXT_MAX + 1, K)
    rails = rng.choice([-fixed.EXT_MAX, fixed.EXT_MAX], K)
    la = np.where(kind < 0.75, small, np.where(kind < 0.92, wide, rails))
    return fixed.sat(la, fixed.EXT_MAX)


class TreeObserver(decoder.Observer):
    """Counts the wrapped compares at 22 and 58 of each direction and tree level."""

    def __init__(self):
        self.hits = np.zeros((2, 2, len(CORNER_DIFFERENCES)), dtype=np.int64)

    def pair(self, direction, step, pair, candidates, level1):
        side = 0 if direction == "alpha" else 1
        levels = (candidates[..., 0::2] - candidates[..., 1::2], level1[..., 0] - level1[..., 1])
        for level, difference in enumerate(levels):
            magnitude = np.abs(fixed.signed13(difference))[:, pair]
            for i, x in enumerate(CORNER_DIFFERENCES):
                self.hits[side, level, i] += int((magnitude == x).sum())


def corner_steps(sched):
    """First pair in recursion order of every recursion that starts uniform in a first pass."""
    steps = set()
    for start, _ in sched.segments[1:]:
        steps.update((start, start + 1))
    for start, length in sched.windows[:-1]:
        if length >= 2:
            steps.update((start + length - 1, start + length - 2))
    return np.array(sorted(steps))


def stress_inputs(code, correction, K, sched, rng, ls, lp, tail_ls, tail_lp, bits):
    """Rails that agree with the codeword, and the searched worst cases at both block ends.

    Overwrites ls, lp and the tail LLRs in place and returns the a-priori
    values of the passes and the largest spread of the known-state search.
    """
    agree = fixed.EXT_MAX * (1 - 2 * bits[0])
    la_fixed = np.full(K, np.iinfo(np.int64).min)

    # the known state at the start of segment 0
    searched, head_ls, head_lp, head_la = spread.best_known_start(code, correction)
    ls[0, :4] = head_ls
    lp[0, :4] = head_lp
    la_fixed[:4] = head_la

    # a last window shorter than the memory: the tail chain into the window before
    short = int(sched.win_length[-1])
    memory = codes.trellis(code).memory
    if short < memory and K >= short + 8:
        _, end_ls, end_lp, end_la, end_tail_ls, end_tail_lp = spread.best_tail_chain(
            code, correction, short, rng)
        steps = np.arange(K - short - 4, K)
        ls[0, steps] = end_ls
        lp[0, steps] = end_lp
        la_fixed[steps] = end_la
        tail_ls[0, :] = end_tail_ls
        tail_lp[0, :] = end_tail_lp

    return np.where(la_fixed == np.iinfo(np.int64).min, agree, la_fixed), searched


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
                        help="steer the first pair of every uniform recursion to 22 and 58")
    parser.add_argument("--stress", action="store_true",
                        help="rail inputs with the largest candidate spreads the search finds")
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
    tr = codes.trellis(code)
    sched = decoder.Schedule.hardware(K)

    # random codeword through the channel
    f1, f2 = qpp_table.pair(K)
    pi = codes.qpp_indices(K, f1, f2)
    bits = rng.integers(0, 2, (1, K))
    streams = codes.turbo_encode(bits, code, pi)
    d0, d1, d2 = [channel.quantize(channel.bpsk_llr(s, args.snr_db, rng)) for s in streams]
    ls = d0[:, :K].copy()
    lp = d1[:, :K].copy()
    tail_ls, tail_lp = codes.tail_llrs(d0, d1, d2, code, 1)

    apriori = None
    searched = None
    if args.stress:
        apriori, searched = stress_inputs(code, args.correction, K, sched, rng, ls, lp, tail_ls, tail_lp,
                                bits)
    if args.corner:
        steer = corner_steps(sched)
        ls[0, steer] = CORNER_A
        lp[0, steer] = CORNER_B

    arith = decoder.FixedArithmetic(args.correction, args.scale)
    true = decoder.UnwrappedArithmetic(args.correction, args.scale)
    tail_beta = decoder.tail_vector(arith, tr, tail_ls, tail_lp)
    true_tail = decoder.tail_vector(true, tr, tail_ls, tail_lp)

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
    tree = TreeObserver()
    spreads = decoder.SpreadObserver(1)
    stored = None
    true_stored = None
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
        if apriori is not None:
            la = apriori[None, :].copy()
        if args.corner and p == 0:
            la[0, steer] = 0
        out = decoder.half_iteration(arith, sched, tr, ls, lp, la, tail_beta, stored,
                                     observer=tree)
        stored = out

        # the same pass on true values: spreads, and the wrap must not matter
        check = decoder.half_iteration(true, sched, tr, ls, lp, la, true_tail, true_stored,
                                       observer=spreads)
        true_stored = check
        if not (np.array_equal(check.extrinsic, out.extrinsic)
                and np.array_equal(check.llr, out.llr)
                and np.array_equal(fixed.wrap13(check.alpha_end), out.alpha_end)
                and np.array_equal(fixed.wrap13(check.beta_start), out.beta_start)):
            sys.exit("pass %d: the wrapped decoder differs from the true values" % p)

        hexio.write_words(os.path.join(args.out, "pass%d_in.hex" % p),
                          [hexio.pack([(la[0, t], 9), (lp[0, t], 8), (ls[0, t], 8)])
                           for t in range(K)], 7)
        hexio.write_words(os.path.join(args.out, "pass%d_out.hex" % p),
                          [hexio.pack([(out.hard[0, t], 1), (out.llr[0, t], 8),
                                       (out.extrinsic[0, t], 9)])
                           for t in range(K)], 5)

    # compare counts at 22 and 58 per direction and level, and the largest spreads
    with open(os.path.join(args.out, "stats.txt"), "w") as out:
        for side, direction in enumerate(("alpha", "beta")):
            for level in range(2):
                for i, x in enumerate(CORNER_DIFFERENCES):
                    out.write("hits %s %d %d %d\n" % (direction, level + 1, x,
                                                      tree.hits[side, level, i]))
            out.write("spread %s %d\n" % (direction, spreads.spread[direction][0]))
            out.write("level2 %s %d\n" % (direction, spreads.level2[direction][0]))
        if searched is not None:
            out.write("search known %d\n" % searched)
    print("candidate spread alpha %d beta %d (bound %d); compares at 22, 58: level 1 %s, "
          "level 2 %s" % (spreads.spread["alpha"][0], spreads.spread["beta"][0],
                          spread.bound(code), tree.hits[:, 0].sum(axis=0).tolist(),
                          tree.hits[:, 1].sum(axis=0).tolist()))


if __name__ == "__main__":
    main()
