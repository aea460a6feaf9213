"""Release 1.0 radix-2 recursions, kept as the reference of the radix-4 decoder."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from tfmodel import decoder, fixed  # noqa: E402


def maxstar13(a, b, mode):
    d = fixed.signed13(np.asarray(a) - np.asarray(b))
    larger = np.where(d >= 0, a, b)
    return fixed.wrap13(larger + fixed.correction(np.abs(d), mode))


class FixedArithmetic(decoder.FixedArithmetic):
    def maxstar(self, a, b):
        return maxstar13(a, b, self.correction)


def forward_runs(arith, tr, gammas, forward_index, init, starts, lengths, alpha=None):
    """Alpha recursions side by side; returns the vector after each run."""
    F = init.shape[0]
    end = np.zeros_like(init)
    cur = init
    for i in range(int(lengths.max(initial=0))):
        active = i < lengths
        t = np.where(active, starts + i, 0)
        gamma = gammas[:, t][:, :, forward_index]
        if alpha is not None:
            alpha[:, t[active]] = cur[:, active]
        cand = arith.add(cur[:, :, tr.prev], gamma)
        nxt = arith.normalize(arith.maxstar(cand[..., 0], cand[..., 1]))
        ending = lengths == i + 1
        end[:, ending] = nxt[:, ending]
        cur = nxt
    return end


def backward_runs(arith, tr, gammas, backward_index, init, ends, lengths, beta=None,
                  beta_out=None):
    """Beta recursions side by side from time ends down; returns the last vectors."""
    start = np.zeros_like(init)
    cur = init
    for j in range(int(lengths.max(initial=0))):
        active = j < lengths
        t = np.where(active, ends - 1 - j, 0)
        if beta is not None:
            beta[:, t[active] + 1] = cur[:, active]
        gamma = gammas[:, t][:, :, backward_index]
        cand = arith.add(cur[:, :, tr.next], gamma)
        nxt = arith.normalize(arith.maxstar(cand[..., 0], cand[..., 1]))
        if beta_out is not None:
            beta_out[:, t[active]] = nxt[:, active]
        ending = lengths == j + 1
        start[:, ending] = nxt[:, ending]
        cur = nxt
    return start


def half_iteration(arith, sched, tr, Ls, Lp, La, tail_beta, stored=None):
    """One pass of a constituent decoder over steps 0 .. K-1.

    Ls, Lp, La have shape (F, K). stored is the HalfIteration of the same
    decoder's previous pass, or None for its first pass. The result keeps
    alpha and beta of every step.
    """
    F, K = Ls.shape
    S = tr.states
    arith.check_inputs(Ls, Lp, La)
    A = Ls + La
    B = Lp
    gammas = decoder.branch_values(A, B)
    forward_index = 2 * tr.prev_input + tr.prev_parity
    backward_index = 2 * np.arange(2)[None, :] + tr.parity
    first = stored is None

    # segment-start alphas
    starts = sched.seg_start
    lengths = sched.seg_length
    init = arith.uniform((F, len(starts)), S)
    if not first:
        init[:, 1:] = stored.alpha_end[:, :-1]
    elif sched.alpha_training:
        train_start = np.array([max(s - sched.alpha_training, sched.block_of(s)[0])
                                for s in starts], dtype=np.int64)
        init = forward_runs(arith, tr, gammas, forward_index, init, train_start,
                            starts - train_start)
        init[:, starts == train_start] = arith.uniform((F, int(np.sum(starts == train_start))), S)
    init[:, 0] = arith.known((F,), S)

    # forward recursion, all segments side by side
    alpha = np.zeros((F, K, S), dtype=arith.dtype)
    alpha_end = forward_runs(arith, tr, gammas, forward_index, init, starts, lengths, alpha)

    # window-end betas
    windows = sched.first_windows if first else sched.windows
    win_start = np.array([w for w, _ in windows], dtype=np.int64)
    win_length = np.array([n for _, n in windows], dtype=np.int64)
    ends = win_start + win_length
    init = arith.uniform((F, len(windows)), S)
    if not first:
        index = {int(t): i for i, t in enumerate(sched.win_start)}
        for w, e in enumerate(ends[:-1]):
            init[:, w] = stored.beta_start[:, index[int(e)]]
    elif sched.beta_training:
        train_end = np.array([min(e + sched.beta_training, sched.block_of(e - 1)[1])
                              for e in ends], dtype=np.int64)
        trained = backward_runs(arith, tr, gammas, backward_index, init, train_end,
                                train_end - ends)
        keep = train_end > ends
        init[:, keep] = trained[:, keep]
    init[:, -1] = tail_beta

    # backward recursion, all windows side by side
    beta = np.zeros((F, K + 1, S), dtype=arith.dtype)
    beta_out = np.zeros((F, K, S), dtype=arith.dtype)
    backward_runs(arith, tr, gammas, backward_index, init, ends, win_length, beta, beta_out)
    beta_start = beta_out[:, sched.win_start]

    # LLR stage over every step at once
    e = arith.llr_stage(tr, alpha, beta[:, 1:], B)
    L = e + A
    return decoder.HalfIteration(e=e, L=L, extrinsic=arith.extrinsic(e), llr=arith.export(L),
                                 hard=(L < 0).astype(np.int64), alpha_end=alpha_end,
                                 beta_start=beta_start, alpha=alpha, beta=beta)
