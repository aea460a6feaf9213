"""Bound on the spread of the radix-4 candidates, and searches for large spreads."""

import numpy as np

from . import codes, decoder, fixed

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


def every_input(nbits):
    return ((np.arange(1 << nbits)[:, None] >> np.arange(nbits)) & 1).astype(bool)


def exhaustive(objective, nbits):
    return int(objective(every_input(nbits)).max())


def best_known_start(code, mode):
    """Rail inputs of steps 0 to 3 with the largest spread after the known state."""
    objective, nbits = known_chain(code, mode, 4)
    every = every_input(nbits)
    value = objective(every)
    top = int(value.argmax())
    ls, lp, la, _, _ = Rails(4, 0).inputs(every[top:top + 1])
    return int(value[top]), ls[0], lp[0], la[0]


def best_tail_chain(code, mode, short, rng, starts=128):
    """Rail inputs of the last short + 4 steps and the tail for a large spread."""
    objective, nbits = tail_chain(code, mode, short)
    value, bits = climb(objective, nbits, rng, starts)
    ls, lp, la, tail_ls, tail_lp = Rails(short + 4, codes.TAIL_ENTRIES).inputs(bits[None])
    return value, ls[0], lp[0], la[0], tail_ls[0], tail_lp[0]
