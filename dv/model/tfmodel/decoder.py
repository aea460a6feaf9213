"""Turbo decoder: bit-true fixed point, same-schedule float and full-block float."""

from dataclasses import dataclass, field

import numpy as np

from . import codes, crc, fixed

MAP_UNITS = 8
WINDOW = 32
# a sub-block of at most SHORT_SUBBLOCK steps is one segment with windows of
# SHORT_WINDOW steps
SHORT_SUBBLOCK = 128
SHORT_WINDOW = 64

STATUS_OK = 0
STATUS_CRC_FAIL = 1
STATUS_BAD_DESCRIPTOR = 2
STATUS_TABLE = 3

ET_OFF = 0
ET_CRC = 1
ET_STABLE = 2
ET_BOTH = 3

# A job that ends with status TABLE delivers no result, so it reports 0
# half-iterations like any job that was not decoded.
TABLE_HALF_ITERATIONS = 0


def cut_windows(segments, window):
    windows = []
    for start, length in segments:
        offset = 0
        while offset < length:
            size = min(window, length - offset)
            windows.append((start + offset, size))
            offset += size
    return windows


class Schedule:
    """Segments and windows of one half-iteration, in time order.

    window cuts the segments in every pass after a decoder's first one, and
    the stored beta vectors belong to those windows. A first pass can use
    longer windows (first_window) and short training runs from uniform
    vectors that stay inside a segment's sub-block (beta_training before a
    window end, alpha_training before a segment start).
    """

    def __init__(self, segments, window, first_window=None, blocks=None,
                 beta_training=0, alpha_training=0):
        self.segments = segments
        self.window = window
        self.first_window = first_window or window
        self.windows = cut_windows(segments, window)
        self.first_windows = cut_windows(segments, self.first_window)
        if blocks is None:
            blocks = [(s, s + n) for s, n in segments]
        self.blocks = blocks
        self.beta_training = beta_training
        self.alpha_training = alpha_training
        self.seg_start = np.array([s for s, _ in segments], dtype=np.int64)
        self.seg_length = np.array([n for _, n in segments], dtype=np.int64)
        self.win_start = np.array([s for s, _ in self.windows], dtype=np.int64)
        self.win_length = np.array([n for _, n in self.windows], dtype=np.int64)

    def block_of(self, t):
        for start, end in self.blocks:
            if start <= t < end:
                return start, end
        raise ValueError(t)

    @classmethod
    def hardware(cls, K, units=MAP_UNITS, window=WINDOW, split=2, single_max=SHORT_SUBBLOCK,
                 single_window=SHORT_WINDOW, **options):
        assert K % units == 0
        M = K // units
        if M <= single_max:
            split = 1
            window = single_window
        segments = []
        blocks = []
        for j in range(units):
            edges = [j * M + (M * q + split - 1) // split for q in range(split)]
            edges[0] = j * M
            edges.append((j + 1) * M)
            for a, b in zip(edges, edges[1:]):
                segments.append((a, b - a))
                blocks.append((j * M, (j + 1) * M))
        return cls(segments, window, blocks=blocks, **options)

    @classmethod
    def full_block(cls, K):
        return cls([(0, K)], K)


class FixedArithmetic:
    """13-bit wrapped state metrics and the 15-bit LLR stage."""

    dtype = np.int64

    def __init__(self, correction, scale):
        self.correction = correction
        self.scale = scale

    def add(self, a, b):
        return fixed.wrap13(a + b)

    def maxstar(self, a, b):
        return fixed.maxstar13(a, b, self.correction)

    def normalize(self, v):
        return v

    def uniform(self, shape, states):
        return np.zeros(shape + (states,), dtype=self.dtype)

    def known(self, shape, states):
        v = np.full(shape + (states,), fixed.wrap13(-fixed.KNOWN_STATE_OFFSET),
                    dtype=self.dtype)
        v[..., 0] = 0
        return v

    def check_inputs(self, Ls, Lp, La):
        A = Ls + La
        assert np.all(np.abs(Lp) <= 128), "parity LLR exceeds 8 bits"
        assert np.all((A >= -512) & (A <= 511)), "A exceeds 10 bits"

    def llr_stage(self, tr, alpha, beta_next, B):
        limit = 1 << (fixed.STAGE_BITS - 1)
        ar = fixed.signed13(alpha - alpha[..., :1])
        br = fixed.signed13(beta_next - beta_next[..., :1])
        reduced = []
        for u in range(2):
            gp = np.where(tr.parity[:, u] == 0, B[..., None], 0)
            values = ar + gp + br[..., tr.next[:, u]]
            assert np.all((values >= -limit) & (values < limit)), "LLR stage overflow"
            while values.shape[-1] > 1:
                values = fixed.maxstar(values[..., 0::2], values[..., 1::2],
                                       self.correction)
                assert np.all((values >= -limit) & (values < limit)), \
                    "LLR stage overflow"
            reduced.append(values[..., 0])
        e = reduced[0] - reduced[1]
        assert np.all((e >= -(1 << 15)) & (e < (1 << 15)))
        return e

    def extrinsic(self, e):
        return fixed.sat((e * self.scale + 8) >> 4, fixed.EXT_MAX)

    def export(self, L):
        return fixed.sat(L, fixed.LLR_MAX)


class UnwrappedArithmetic(FixedArithmetic):
    """The bit-true arithmetic without the 13-bit wrap, giving true metric values.

    Its metrics equal those of FixedArithmetic modulo 2^13 as long as no
    compare sees a true difference of 2^12 or more.
    """

    def add(self, a, b):
        return a + b

    def maxstar(self, a, b):
        return fixed.maxstar(a, b, self.correction)

    def known(self, shape, states):
        v = np.full(shape + (states,), -fixed.KNOWN_STATE_OFFSET, dtype=self.dtype)
        v[..., 0] = 0
        return v


class FloatArithmetic:
    """Double precision with the exact Jacobian logarithm."""

    dtype = np.float64

    def __init__(self, scale=1.0):
        self.scale = scale

    def add(self, a, b):
        return a + b

    def maxstar(self, a, b):
        return np.logaddexp(a, b)

    def normalize(self, v):
        return v - v.max(axis=-1, keepdims=True)

    def uniform(self, shape, states):
        return np.zeros(shape + (states,))

    def known(self, shape, states):
        v = np.full(shape + (states,), -np.inf)
        v[..., 0] = 0.0
        return v

    def check_inputs(self, Ls, Lp, La):
        pass

    def llr_stage(self, tr, alpha, beta_next, B):
        reduced = []
        for u in range(2):
            gp = np.where(tr.parity[:, u] == 0, B[..., None], 0.0)
            values = alpha + gp + beta_next[..., tr.next[:, u]]
            reduced.append(np.logaddexp.reduce(values, axis=-1))
        return reduced[0] - reduced[1]

    def extrinsic(self, e):
        return e * self.scale

    def export(self, L):
        return L


def branch_values(A, B):
    """gamma_t(u, p) at index 2 u + p, shape (..., 4)."""
    zero = np.zeros_like(A)
    return np.stack([A + B, A, B, zero], axis=-1)


def tail_vector(arith, tr, ls, lp):
    """beta at time K from the tail LLRs (..., 4) of one decoder."""
    n = tr.memory
    beta = arith.known(ls.shape[:-1], tr.states)
    for j in range(n - 1, -1, -1):
        A = ls[..., j, None]
        B = lp[..., j, None]
        gamma = (np.where(tr.tail_input == 0, A, 0)
                 + np.where(tr.tail_parity == 0, B, 0))
        beta = arith.add(beta[..., tr.tail_next], gamma)
    return arith.normalize(beta)


@dataclass
class HalfIteration:
    e: np.ndarray
    L: np.ndarray
    extrinsic: np.ndarray
    llr: np.ndarray
    hard: np.ndarray
    alpha_end: np.ndarray
    beta_start: np.ndarray
    alpha: np.ndarray = None
    beta: np.ndarray = None


def run_units(starts, lengths, window=None, backward=False):
    """Pairs and single steps of runs side by side, in recursion order.

    Forward, a run is cut into windows from its start (one window when window
    is None), every window takes pairs from its start and an odd window leaves
    its last step single. Backward, a run is one window that takes pairs from
    its end and leaves its first step single when odd. Returns the lower step
    and the size (2 for a pair, 1 for a single step, 0 once the run has ended)
    of unit i of run r at [i, r].
    """
    key = (starts.tobytes(), lengths.tobytes(), window, backward)
    if key not in _UNITS:
        _UNITS[key] = cut_units(starts, lengths, window, backward)
    return _UNITS[key]


_UNITS = {}


def cut_units(starts, lengths, window, backward):
    runs = []
    for start, length in zip(starts.tolist(), lengths.tolist()):
        units = []
        if backward:
            units += [(t, 2) for t in range(start + length - 2, start - 1, -2)]
            if length % 2:
                units.append((start, 1))
        else:
            size = window or max(length, 1)
            for begin in range(start, start + length, size):
                end = min(begin + size, start + length)
                units += [(t, 2) for t in range(begin, end - 1, 2)]
                if (end - begin) % 2:
                    units.append((end - 1, 1))
        runs.append(units)
    count = max((len(units) for units in runs), default=0)
    step = np.zeros((count, len(runs)), dtype=np.int64)
    size = np.zeros((count, len(runs)), dtype=np.int64)
    for r, units in enumerate(runs):
        for i, (t, n) in enumerate(units):
            step[i, r] = t
            size[i, r] = n
    return step, size


class Observer:
    """Receives the radix-4 candidates of the pairs that the recursions use.

    direction is "alpha" or "beta", step (R,) the lower step of each run's
    unit and pair (R,) marks the runs whose unit is a pair. candidates has
    shape (F, R, S, 4) and level1, the results of the first tree level and so
    the operands of the second, (F, R, S, 2).
    """

    def pair(self, direction, step, pair, candidates, level1):
        pass


class SpreadObserver(Observer):
    """Largest candidate spread (max minus min of c0 .. c3) and level-2 difference.

    Meant for UnwrappedArithmetic, whose candidates are true values. spread
    and level2 hold the largest value per frame and direction, and where the
    first frame-wide largest spread was seen (direction, lower step, state).
    """

    def __init__(self, frames):
        self.spread = {d: np.zeros(frames, dtype=np.int64) for d in ("alpha", "beta")}
        self.level2 = {d: np.zeros(frames, dtype=np.int64) for d in ("alpha", "beta")}
        self.where = {}

    def pair(self, direction, step, pair, candidates, level1):
        spread = candidates.max(axis=-1) - candidates.min(axis=-1)
        spread = np.where(pair[None, :, None], spread, 0)
        level2 = np.where(pair[None, :, None], np.abs(level1[..., 0] - level1[..., 1]), 0)
        top = spread.max(axis=(1, 2))
        grows = top > self.spread[direction]
        for f in np.nonzero(grows)[0]:
            r, state = np.unravel_index(np.argmax(spread[f]), spread[f].shape)
            self.where[(direction, int(f))] = (int(step[r]), int(state))
        self.spread[direction] = np.maximum(self.spread[direction], top)
        self.level2[direction] = np.maximum(self.level2[direction], level2.max(axis=(1, 2)))


def radix2_forward(arith, tr, cur, gamma):
    cand = arith.add(cur[:, :, tr.prev], gamma[:, :, tr.forward_index])
    return arith.normalize(arith.maxstar(cand[..., 0], cand[..., 1]))


def radix2_backward(arith, tr, cur, gamma):
    cand = arith.add(cur[:, :, tr.next], gamma[:, :, tr.backward_index])
    return arith.normalize(arith.maxstar(cand[..., 0], cand[..., 1]))


def radix4(arith, cur, source, lower, upper, observer, direction, step, pair):
    """max*(max*(c0, c1), max*(c2, c3)) of the two-step paths."""
    cand = arith.add(cur[:, :, source], lower + upper)
    level1 = arith.maxstar(cand[..., 0::2], cand[..., 1::2])
    if observer is not None and pair.any():
        observer.pair(direction, step, pair, cand, level1)
    return arith.normalize(arith.maxstar(level1[..., 0], level1[..., 1]))


def forward_runs(arith, tr, gammas, init, starts, lengths, alpha=None, window=None,
                 observer=None):
    """Alpha recursions side by side; returns the vector after each run.

    A pair (t, t + 1) takes alpha_t to alpha_t+2 in one radix-4 step, and the
    radix-2 step beside it gives alpha_t+1 (and the result of a single step).
    alpha, when given, receives the alpha that the LLR stage of each step uses.
    """
    K = gammas.shape[1]
    step, size = run_units(starts, lengths, window)
    cur = init
    for i in range(step.shape[0]):
        t = step[i]
        pair = size[i] == 2
        active = size[i] > 0
        lower = gammas[:, t]
        upper = gammas[:, np.minimum(t + 1, K - 1)]
        middle = radix2_forward(arith, tr, cur, lower)
        four = radix4(arith, cur, tr.pair_origin, lower[:, :, tr.pair_forward_lower],
                      upper[:, :, tr.pair_forward_upper], observer, "alpha", t, pair)
        if pair.all():
            if alpha is not None:
                alpha[:, t] = cur
                alpha[:, t + 1] = middle
            cur = four
            continue
        if alpha is not None:
            alpha[:, t[active]] = cur[:, active]
            alpha[:, t[pair] + 1] = middle[:, pair]
        nxt = np.where(pair[None, :, None], four, middle)
        cur = np.where(active[None, :, None], nxt, cur)
    return cur


def backward_runs(arith, tr, gammas, init, ends, lengths, beta=None, beta_out=None,
                  observer=None):
    """Beta recursions side by side from time ends down; returns the last vectors.

    A pair (t, t + 1) takes beta_t+2 to beta_t in one radix-4 step, and the
    radix-2 step beside it gives beta_t+1 (and the result of a single step).
    beta, when given, receives at t + 1 the beta that the LLR stage of step t
    uses, and beta_out at t the beta that the runs compute for time t.
    """
    step, size = run_units(ends - lengths, lengths, backward=True)
    cur = init
    for i in range(step.shape[0]):
        t = step[i]
        pair = size[i] == 2
        active = size[i] > 0
        lower = gammas[:, t]
        upper = gammas[:, t + pair]
        first = np.where(pair[None, :, None], upper, lower)
        middle = radix2_backward(arith, tr, cur, first)
        four = radix4(arith, cur, tr.pair_target, lower[:, :, tr.pair_backward_lower],
                      upper[:, :, tr.pair_backward_upper], observer, "beta", t, pair)
        if pair.all():
            if beta is not None:
                beta[:, t + 2] = cur
                beta[:, t + 1] = middle
            if beta_out is not None:
                beta_out[:, t] = four
                beta_out[:, t + 1] = middle
            cur = four
            continue
        nxt = np.where(pair[None, :, None], four, middle)
        if beta is not None:
            beta[:, t[active] + size[i][active]] = cur[:, active]
            beta[:, t[pair] + 1] = middle[:, pair]
        if beta_out is not None:
            beta_out[:, t[active]] = nxt[:, active]
            beta_out[:, t[pair] + 1] = middle[:, pair]
        cur = np.where(active[None, :, None], nxt, cur)
    return cur


def half_iteration(arith, sched, tr, Ls, Lp, La, tail_beta, stored=None, observer=None,
                   metrics=False):
    """One pass of a constituent decoder over steps 0 .. K-1.

    Ls, Lp, La have shape (F, K). stored is the HalfIteration of the same
    decoder's previous pass, or None for its first pass. observer sees the
    candidates of every radix-4 step, and metrics keeps the alpha and beta of
    every step in the result.
    """
    F, K = Ls.shape
    S = tr.states
    arith.check_inputs(Ls, Lp, La)
    A = Ls + La
    B = Lp
    gammas = branch_values(A, B)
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
        init = forward_runs(arith, tr, gammas, init, train_start, starts - train_start)
        init[:, starts == train_start] = arith.uniform((F, int(np.sum(starts == train_start))), S)
    init[:, 0] = arith.known((F,), S)

    # forward recursion, all segments side by side
    alpha = np.zeros((F, K, S), dtype=arith.dtype)
    window = sched.first_window if first else sched.window
    alpha_end = forward_runs(arith, tr, gammas, init, starts, lengths, alpha, window, observer)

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
        trained = backward_runs(arith, tr, gammas, init, train_end, train_end - ends)
        keep = train_end > ends
        init[:, keep] = trained[:, keep]
    init[:, -1] = tail_beta

    # backward recursion, all windows side by side
    beta = np.zeros((F, K + 1, S), dtype=arith.dtype)
    beta_out = np.zeros((F, K, S), dtype=arith.dtype)
    backward_runs(arith, tr, gammas, init, ends, win_length, beta, beta_out, observer)
    beta_start = beta_out[:, sched.win_start]

    # LLR stage over every step at once
    e = arith.llr_stage(tr, alpha, beta[:, 1:], B)
    L = e + A
    return HalfIteration(e=e, L=L, extrinsic=arith.extrinsic(e), llr=arith.export(L),
                         hard=(L < 0).astype(np.int64), alpha_end=alpha_end,
                         beta_start=beta_start, alpha=alpha if metrics else None,
                         beta=beta if metrics else None)


@dataclass
class Job:
    """Settings shared by the frames of a decode job."""
    code: int
    K: int
    pi: np.ndarray = None
    table: np.ndarray = None
    f1: int = 0
    f2: int = 0
    correction: int = fixed.CORR_BESTFIT
    scale: int = 16
    cap: int = 4
    et_mode: int = ET_OFF
    crc_poly: int = 0
    crc_length: int = 0
    crc_init: int = 0


@dataclass
class JobResult:
    status: np.ndarray
    half_iterations: np.ndarray
    hard: np.ndarray
    llr: np.ndarray
    extrinsic: list = field(default_factory=list)
    hard_history: list = field(default_factory=list)
    llr_history: list = field(default_factory=list)


def effective_cap(descriptor_cap, queue_cap):
    """Iteration cap c of a job, so H = 2 c."""
    queue_cap = max(queue_cap, 1)
    if 0 < descriptor_cap < queue_cap:
        return descriptor_cap
    return queue_cap


def interleaver(job):
    """(pi, status, is_qpp) for a job; pi is None when the job cannot start."""
    K = job.K
    if job.table is not None:
        table = np.asarray(job.table, dtype=np.int64)
        if table.shape != (K,) or not codes.is_permutation(table, K):
            return None, STATUS_TABLE
        return table, STATUS_OK
    if not codes.qpp_pair_valid(K, job.f1, job.f2):
        return None, STATUS_BAD_DESCRIPTOR
    return codes.qpp_indices(K, job.f1, job.f2), STATUS_OK


def decode(job, d0, d1, d2, arith=None, schedule=None, half_cap=None):
    """Run a decode job over frames d0, d1, d2 of shape (F, K + 4).

    arith defaults to the bit-true arithmetic of the job; schedule to the
    hardware schedule. half_cap overrides 2 * cap.
    """
    d0 = np.atleast_2d(d0)
    d1 = np.atleast_2d(d1)
    d2 = np.atleast_2d(d2)
    F = d0.shape[0]
    K = job.K
    tr = codes.trellis(job.code)
    if arith is None:
        arith = FixedArithmetic(job.correction, job.scale)
    if schedule is None:
        schedule = Schedule.hardware(K)
    H = 2 * job.cap if half_cap is None else half_cap

    empty = JobResult(status=np.zeros(F, dtype=np.int64),
                      half_iterations=np.zeros(F, dtype=np.int64),
                      hard=None, llr=None)
    pi, status = interleaver(job)
    if pi is None:
        empty.status[:] = status
        empty.half_iterations[:] = TABLE_HALF_ITERATIONS
        return empty
    permutes = codes.is_permutation(pi, K)

    tails = []
    for decoder in (1, 2):
        ls, lp = codes.tail_llrs(d0, d1, d2, job.code, decoder)
        tails.append(tail_vector(arith, tr, ls.astype(arith.dtype),
                                 lp.astype(arith.dtype)))

    crc_length = min(job.crc_length, crc.MAX_LENGTH)
    crc_on = job.et_mode in (ET_CRC, ET_BOTH) and crc_length > 0
    result = JobResult(status=np.zeros(F, dtype=np.int64),
                       half_iterations=np.zeros(F, dtype=np.int64),
                       hard=np.zeros((F, K), dtype=np.int64),
                       llr=np.zeros((F, K), dtype=arith.dtype))
    stopped = np.zeros(F, dtype=bool)
    ext_nat = np.zeros((F, K), dtype=arith.dtype)
    stored = [None, None]
    hard_prev = [None, None]
    Ls = d0[:, :K].astype(arith.dtype)

    for h in range(1, H + 1):
        decoder = 0 if h % 2 else 1
        if decoder == 0:
            out = half_iteration(arith, schedule, tr, Ls, d1[:, :K].astype(arith.dtype),
                                 ext_nat, tails[0], stored[0])
            ext_nat = out.extrinsic
            hard = out.hard
            llr = out.llr
        else:
            out = half_iteration(arith, schedule, tr, Ls[:, pi],
                                 d2[:, :K].astype(arith.dtype), ext_nat[:, pi],
                                 tails[1], stored[1])
            ext_nat = np.zeros_like(ext_nat)
            ext_nat[:, pi] = out.extrinsic
            hard = np.zeros((F, K), dtype=np.int64)
            hard[:, pi] = out.hard
            llr = np.zeros((F, K), dtype=arith.dtype)
            llr[:, pi] = out.llr
        stored[decoder] = out
        result.extrinsic.append(ext_nat)
        result.hard_history.append(hard)
        result.llr_history.append(llr)

        # The engine judges the pair while it builds the QPP table in
        # half-iteration 1 and ends a pair that does not permute at that
        # barrier, before any stop rule.
        if not permutes:
            result.status[:] = STATUS_TABLE
            result.half_iterations[:] = TABLE_HALF_ITERATIONS
            result.hard = None
            result.llr = None
            return result

        if crc_on:
            crc_pass = crc.check(hard, job.crc_poly, crc_length, job.crc_init)
        else:
            crc_pass = np.zeros(F, dtype=bool)
        if h >= 3:
            stable = np.all(hard == hard_prev[decoder], axis=1)
        else:
            stable = np.zeros(F, dtype=bool)
        hard_prev[decoder] = hard

        if job.et_mode == ET_OFF:
            passing = np.zeros(F, dtype=bool)
        elif job.et_mode == ET_CRC:
            passing = crc_pass
        elif job.et_mode == ET_STABLE:
            passing = stable
        else:
            passing = crc_pass & stable

        deliver = ~stopped & (passing | (h == H))
        result.hard[deliver] = hard[deliver]
        result.llr[deliver] = llr[deliver]
        result.half_iterations[deliver] = h
        if crc_on:
            result.status[deliver] = np.where(crc_pass[deliver], STATUS_OK,
                                              STATUS_CRC_FAIL)
        stopped |= deliver
        if np.all(stopped):
            break
    return result
