#!/usr/bin/env python3
"""Spread of the radix-4 candidates against the bound that the wrapped compare needs."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from common import Checker  # noqa: E402
from tfmodel import channel, codes, decoder, fixed, qpp_table  # noqa: E402
from tfmodel.spread import (CORRECTION_MAX, LA_MAX, bound, climb, exhaustive,  # noqa: E402
                            known_chain, tail_chain, uniform_chain)


def decoder_runs(check, code, largest):
    """Whole half-iterations: true values, the wrapped decoder equal modulo 2^13."""
    rng = np.random.default_rng(5 + code)
    tr = codes.trellis(code)
    F = 4
    # K = 520 and 536 leave a last window of 1 and 3 steps, 8,920 odd windows
    for K, snr in ((40, 30.0), (536, 30.0), (520, 12.0), (8920, 30.0), (536, None),
                   (8920, None)):
        f1, f2 = qpp_table.pair(K)
        bits = rng.integers(0, 2, (F, K))
        streams = codes.turbo_encode(bits, code, codes.qpp_indices(K, f1, f2))
        if snr is None:
            # independent rails everywhere
            rails = np.array([-128, 127])
            ls, lp = rng.choice(rails, (2, F, K))
            tail_ls, tail_lp = rng.choice(rails, (2, F, codes.TAIL_ENTRIES))
            apriori = [rng.choice([-LA_MAX, LA_MAX], (F, K)) for _ in range(3)]
        else:
            # a codeword at high SNR with a-priori values at the rails that agree with it
            d0, d1, d2 = [channel.quantize(channel.bpsk_llr(s, snr, rng)) for s in streams]
            ls, lp = d0[:, :K], d1[:, :K]
            tail_ls, tail_lp = codes.tail_llrs(d0, d1, d2, code, 1)
            apriori = [np.zeros_like(ls)] + [LA_MAX * (1 - 2 * bits)] * 2
        for mode in (fixed.CORR_MAXLOG, fixed.CORR_BESTFIT):
            true = decoder.UnwrappedArithmetic(mode, 16)
            wrapped = decoder.FixedArithmetic(mode, 16)
            sched = decoder.Schedule.hardware(K)
            observer = decoder.SpreadObserver(F)
            tail = decoder.tail_vector(true, tr, tail_ls, tail_lp)
            tail_wrapped = decoder.tail_vector(wrapped, tr, tail_ls, tail_lp)
            stored = stored_wrapped = None
            for p, la in enumerate(apriori):
                out = decoder.half_iteration(true, sched, tr, ls, lp, la, tail, stored,
                                             observer=observer, metrics=True)
                ref = decoder.half_iteration(wrapped, sched, tr, ls, lp, la, tail_wrapped,
                                             stored_wrapped, metrics=True)
                same = (np.array_equal(fixed.wrap13(out.alpha), ref.alpha)
                        and np.array_equal(fixed.wrap13(out.beta), ref.beta)
                        and np.array_equal(out.extrinsic, ref.extrinsic)
                        and np.array_equal(out.llr, ref.llr))
                check.expect(same, "code %d K %d mode %d pass %d: wrapped metrics differ from "
                             "true values" % (code, K, mode, p))
                stored, stored_wrapped = out, ref
            name = "decoder K %d %s" % (K, "rails" if snr is None else "%g dB" % snr)
            largest[name] = max(int(observer.spread[d].max()) for d in observer.spread)
            largest[name + " level 2"] = max(int(observer.level2[d].max())
                                             for d in observer.level2)


def main():
    check = Checker("spread")
    rng = np.random.default_rng(2)
    for code in (codes.CODE_LTE, codes.CODE_CCSDS):
        limit = bound(code)
        check.expect(limit + CORRECTION_MAX < 1 << (fixed.METRIC_BITS - 1),
                     "code %d: bound %d leaves no room for the level-2 compare" % (code, limit))
        largest = {}
        n = codes.trellis(code).memory
        for mode in (fixed.CORR_MAXLOG, fixed.CORR_BESTFIT):
            # the known state: every rail input of the first two pairs, then a search
            objective, nbits = known_chain(code, mode, 4)
            largest["known exhaustive c%d" % mode] = exhaustive(objective, nbits)
            objective, nbits = known_chain(code, mode, 8)
            largest["known search c%d" % mode] = climb(objective, nbits, rng, 128)[0]
            for short in range(1, n):
                objective, nbits = tail_chain(code, mode, short)
                largest["tail+%d search c%d" % (short, mode)] = climb(objective, nbits, rng,
                                                                     128)[0]
            for direction in ("alpha", "beta"):
                objective, nbits = uniform_chain(code, mode, 10, direction)
                largest["%s steady search c%d" % (direction, mode)] = climb(
                    objective, nbits, rng, 64)[0]
        decoder_runs(check, code, largest)
        for name, value in sorted(largest.items()):
            print("code %d %-28s %5d" % (code, name, value))
            check.expect(value < limit, "code %d %s: spread %d reaches the bound %d"
                         % (code, name, value, limit))
        top = max(largest.values())
        print("code %d: largest spread %d, bound %d, 2^12 = %d" % (code, top, limit,
                                                                 1 << (fixed.METRIC_BITS - 1)))
    check.finish()


if __name__ == "__main__":
    main()
