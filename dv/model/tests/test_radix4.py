#!/usr/bin/env python3
"""Radix-4 decoder against the release 1.0 radix-2 recursions, bit for bit."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, HERE)

import radix2  # noqa: E402
from common import Checker  # noqa: E402
from tfmodel import channel, codes, decoder, fixed, qpp_table  # noqa: E402
from gen_map_vectors import random_apriori  # noqa: E402

FRAMES = 3
PASSES = 3

# K = 40 has odd sub-blocks of 5 steps, K = 520 a last window of 1 step,
# K = 1,032 an odd segment with a window of 1 step, K = 1,048 and 8,920 odd
# segments and windows of 1 and 13 steps
SIZES = (40, 48, 520, 1032, 1048, 8920)


def channel_inputs(rng, code, K, kind):
    """Ls, Lp, La (F, K) and the tail LLRs (F, 4) of decoder 1."""
    if kind == "random":
        f1, f2 = qpp_table.pair(K)
        bits = rng.integers(0, 2, (FRAMES, K))
        streams = codes.turbo_encode(bits, code, codes.qpp_indices(K, f1, f2))
        d0, d1, d2 = [channel.quantize(channel.bpsk_llr(s, 0.5, rng)) for s in streams]
        tail_ls, tail_lp = codes.tail_llrs(d0, d1, d2, code, 1)
        la = np.stack([random_apriori(rng, K) for _ in range(FRAMES)])
        return d0[:, :K], d1[:, :K], la, tail_ls, tail_lp
    rails = np.array([-128, -127, 127])
    ls = rng.choice(rails, (FRAMES, K))
    lp = rng.choice(rails, (FRAMES, K))
    la = rng.choice([-fixed.EXT_MAX, fixed.EXT_MAX], (FRAMES, K))
    tail_ls = rng.choice(rails, (FRAMES, codes.TAIL_ENTRIES))
    tail_lp = rng.choice(rails, (FRAMES, codes.TAIL_ENTRIES))
    return ls, lp, la, tail_ls, tail_lp


def compare(check, case, mine, ref):
    for name in ("alpha", "beta", "alpha_end", "beta_start", "e", "extrinsic", "llr", "hard"):
        a = getattr(mine, name)
        b = getattr(ref, name)
        same = a.shape == b.shape and np.array_equal(a, b)
        where = ""
        if not same and a.shape == b.shape:
            where = ", first difference at %s" % (np.argwhere(a != b)[0].tolist(),)
        check.expect(same, "%s: %s differs%s" % (case, name, where))


def odd_units(K, window=None):
    """Single steps of the alpha and beta recursions of a later pass."""
    sched = decoder.Schedule.hardware(K)
    _, forward = decoder.run_units(sched.seg_start, sched.seg_length, sched.window)
    _, backward = decoder.run_units(sched.win_start, sched.win_length, backward=True)
    return int((forward == 1).sum()), int((backward == 1).sum())


def main():
    check = Checker("radix4")
    rng = np.random.default_rng(11)

    # both arithmetic forms over the hardware schedule
    for code in (codes.CODE_LTE, codes.CODE_CCSDS):
        tr = codes.trellis(code)
        for K in SIZES:
            for kind in ("random", "saturated"):
                ls, lp, la, tail_ls, tail_lp = channel_inputs(rng, code, K, kind)
                for mode in (fixed.CORR_MAXLOG, fixed.CORR_CONSTANT, fixed.CORR_BESTFIT):
                    arith = decoder.FixedArithmetic(mode, 11 + mode)
                    reference = radix2.FixedArithmetic(mode, 11 + mode)
                    sched = decoder.Schedule.hardware(K)
                    tail = decoder.tail_vector(arith, tr, tail_ls, tail_lp)
                    stored = None
                    ref_stored = None
                    for p in range(PASSES):
                        # a fresh a-priori draw per pass, rails kept for saturated runs
                        inputs = la if p == 0 else np.roll(la, 7 * p, axis=1)
                        mine = decoder.half_iteration(arith, sched, tr, ls, lp, inputs, tail,
                                                      stored, metrics=True)
                        ref = radix2.half_iteration(reference, sched, tr, ls, lp, inputs, tail,
                                                    ref_stored)
                        compare(check, "code %d K %d %s correction %d pass %d"
                                % (code, K, kind, mode, p), mine, ref)
                        stored = mine
                        ref_stored = ref

    # the case set reaches single steps in both recursions
    singles = np.array([odd_units(K) for K in SIZES])
    check.expect(np.all(singles.sum(axis=0) > 0), "no single steps in the case set: %s"
                 % singles.tolist())
    check.expect(all(np.any(decoder.Schedule.hardware(K).seg_length % 2) for K in (40, 1032, 8920)),
                 "K = 40, 1,032 and 8,920 have odd segments")

    # schedule options of the accuracy study, with odd windows and training runs
    for name, options in (("first_window64", {"single_max": 0, "first_window": 64}),
                          ("training32", {"single_max": 0, "beta_training": 32,
                                          "alpha_training": 32}),
                          ("window64", {"single_max": 0, "window": 64})):
        for code in (codes.CODE_LTE, codes.CODE_CCSDS):
            tr = codes.trellis(code)
            K = 1048
            ls, lp, la, tail_ls, tail_lp = channel_inputs(rng, code, K, "random")
            arith = decoder.FixedArithmetic(fixed.CORR_BESTFIT, 16)
            reference = radix2.FixedArithmetic(fixed.CORR_BESTFIT, 16)
            sched = decoder.Schedule.hardware(K, **options)
            tail = decoder.tail_vector(arith, tr, tail_ls, tail_lp)
            stored = ref_stored = None
            for p in range(2):
                mine = decoder.half_iteration(arith, sched, tr, ls, lp, la, tail, stored,
                                              metrics=True)
                ref = radix2.half_iteration(reference, sched, tr, ls, lp, la, tail, ref_stored)
                compare(check, "%s code %d pass %d" % (name, code, p), mine, ref)
                stored, ref_stored = mine, ref

    # float decoders: the same sums in another order, so equal to rounding
    for code in (codes.CODE_LTE, codes.CODE_CCSDS):
        tr = codes.trellis(code)
        for K, sched in ((1032, decoder.Schedule.hardware(1032)),
                         (1032, decoder.Schedule.full_block(1032)),
                         (40, decoder.Schedule.hardware(40))):
            ls, lp, la, tail_ls, tail_lp = channel_inputs(rng, code, K, "random")
            arith = decoder.FloatArithmetic()
            tail = decoder.tail_vector(arith, tr, tail_ls.astype(float), tail_lp.astype(float))
            stored = ref_stored = None
            for p in range(2):
                mine = decoder.half_iteration(arith, sched, tr, ls.astype(float),
                                              lp.astype(float), la.astype(float), tail, stored)
                ref = radix2.half_iteration(arith, sched, tr, ls.astype(float),
                                            lp.astype(float), la.astype(float), tail, ref_stored)
                error = np.max(np.abs(mine.L - ref.L))
                check.expect(error < 1e-9, "float code %d K %d windows %d pass %d: LLRs differ "
                             "by %g" % (code, K, len(sched.windows), p, error))
                stored, ref_stored = mine, ref

    check.finish()


if __name__ == "__main__":
    main()
