#!/usr/bin/env python3
"""Spread of the radix-4 candidates against the bound that the wrapped compare needs."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from common import Checker  # noqa: E402
from tfmodel import channel, codes, decoder, fixed, qpp_table  # noqa: E402

# largest magnitudes at the MAP unit ports
LS_MAX = 128
LP_MAX = 128
LA_MAX = fixed.EXT_MAX
STEP_SPREAD = LS_MAX + LA_MAX + LP_MAX
TAIL_SPREAD = LS_MAX + LP_MAX
CORRECTION_MAX = int(fixed.CORRECTION_TABLE.max())


def bound(code):
    """Largest candidate spread of a radix-4 step, on true values.

    A step moves the spread of a vector by at most D + f(0), and after n steps
    every state is one path from every state, so the spread is at most
    n (D + f(0)) whatever the start. The candidates add two steps of at most D
    each. Transients start from the known state (1,024), the tail (n Dt, no
    max*) or a uniform vector, and reach a source d < n steps later: d = 0 or
    2 for alpha and for beta from a window end, and any d up to n - 1 for beta
    behind a short last window of the block.
    """
    n = codes.trellis(code).memory
    D = STEP_SPREAD
    f0 = CORRECTION_MAX
    steady = (n + 2) * D + n * f0
    known = max(fixed.KNOWN_STATE_OFFSET + (d + 2) * D + d * f0 for d in range(0, n, 2))
    tail = max(n * TAIL_SPREAD + (d + 2) * D + d * f0 for d in range(n))
    return max(steady, known, tail)


class Rails:
    """Inputs on the rails from bit fields, three bits per step and two per tail step."""

    def __init__(self, steps, tail_steps):
        self.steps = steps
        self.tail_steps = tail_steps
        self.bits = 3 * steps + 2 * tail_steps

    def inputs(self, bits):
        sign = np.where(bits, 1, -1)
        top = np.where(bits, 127, -128)
        step = top[:, :3 * self.steps].reshape(-1, self.steps, 3)
        la = sign[:, :3 * self.steps].reshape(-1, self.steps, 3)[..., 1] * LA_MAX
        tail = top[:, 3 * self.steps:].reshape(bits.shape[0], self.tail_steps, 2)
        return step[..., 0], step[..., 2], la, tail[..., 0], tail[..., 1]


def climb(objective, nbits, rng, starts, rounds=40):
    """Best-improvement bit flips from random starts; returns the best value and bits."""
    bits = rng.random((starts, nbits)) < 0.5
    value = objective(bits)
    for _ in range(rounds):
        flips = np.repeat(bits[:, None, :], nbits, axis=1)
        flips[:, np.arange(nbits), np.arange(nbits)] ^= True
        tried = objective(flips.reshape(-1, nbits)).reshape(starts, nbits)
        best = tried.argmax(axis=1)
        better = tried[np.arange(starts), best] > value
        if not better.any():
            break
        bits[better] = flips[better, best[better]]
        value = np.where(better, tried[np.arange(starts), best], value)
    top = int(value.argmax())
    return int(value[top]), bits[top]


def tail_chain(code, mode, short):
    """Beta behind a short last window of `short` steps, then two pairs.

    The short window starts from the tail vector and its start is stored, and
    the next pass runs the window before it from that stored vector, so the
    pairs there take sources short and short + 2 steps after the tail.
    """
    tr = codes.trellis(code)
    rails = Rails(short + 4, codes.TAIL_ENTRIES)
    arith = decoder.UnwrappedArithmetic(mode, 16)

    def objective(bits):
        ls, lp, la, tail_ls, tail_lp = rails.inputs(bits)
        F = bits.shape[0]
        tail = decoder.tail_vector(arith, tr, tail_ls, tail_lp)
        gammas = decoder.branch_values(ls + la, lp)
        observer = decoder.SpreadObserver(F)
        end = short + 4
        stored = decoder.backward_runs(arith, tr, gammas, tail[:, None], np.array([end]),
                                       np.array([short]), observer=observer)
        decoder.backward_runs(arith, tr, gammas, stored, np.array([4]), np.array([4]),
                              observer=observer)
        return observer.spread["beta"]

    return objective, rails.bits


def known_chain(code, mode, steps):
    """Alpha from the known state over `steps` steps, pairs from the start."""
    tr = codes.trellis(code)
    rails = Rails(steps, 0)
    arith = decoder.UnwrappedArithmetic(mode, 16)

    def objective(bits):
        ls, lp, la, _, _ = rails.inputs(bits)
        observer = decoder.SpreadObserver(bits.shape[0])
        gammas = decoder.branch_values(ls + la, lp)
        decoder.forward_runs(arith, tr, gammas, arith.known((bits.shape[0], 1), tr.states),
                             np.array([0]), np.array([steps]), observer=observer)
        return observer.spread["alpha"]

    return objective, rails.bits


def uniform_chain(code, mode, steps, direction):
    """Either recursion from a uniform vector, well past the transient."""
    tr = codes.trellis(code)
    rails = Rails(steps, 0)
    arith = decoder.UnwrappedArithmetic(mode, 16)

    def objective(bits):
        ls, lp, la, _, _ = rails.inputs(bits)
        F = bits.shape[0]
        observer = decoder.SpreadObserver(F)
        gammas = decoder.branch_values(ls + la, lp)
        init = arith.uniform((F, 1), tr.states)
        if direction == "alpha":
            decoder.forward_runs(arith, tr, gammas, init, np.array([0]), np.array([steps]),
                                 observer=observer)
        else:
            decoder.backward_runs(arith, tr, gammas, init, np.array([steps]), np.array([steps]),
                                  observer=observer)
        return observer.spread[direction]

    return objective, rails.bits


def exhaustive(objective, nbits):
    codes_ = np.arange(1 << nbits)
    bits = ((codes_[:, None] >> np.arange(nbits)) & 1).astype(bool)
    return int(objective(bits).max())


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
