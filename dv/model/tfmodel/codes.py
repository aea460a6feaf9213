"""Constituent codes, turbo encoder, code block streams and QPP interleaver."""

import numpy as np

CODE_LTE = 0
CODE_CCSDS = 1

# memory, feedback g0, parity g1 (octal, MSB is the D^0 coefficient)
GENERATORS = {
    CODE_LTE: (3, 0o13, 0o15),
    CODE_CCSDS: (4, 0o23, 0o33),
}

TAIL_ENTRIES = 4


def taps(octal, memory):
    """Coefficients g_j for j = 0 .. memory."""
    return [(octal >> (memory - j)) & 1 for j in range(memory + 1)]


class Trellis:
    def __init__(self, code):
        self.code = code
        self.memory, g0, g1 = GENERATORS[code]
        self.states = 1 << self.memory
        self.g0 = taps(g0, self.memory)
        self.g1 = taps(g1, self.memory)
        n = self.memory
        S = self.states

        # feedback and parity contributions of the register cells
        self.fb_state = np.zeros(S, dtype=np.int64)
        self.par_state = np.zeros(S, dtype=np.int64)
        for s in range(S):
            cells = [(s >> (j - 1)) & 1 for j in range(1, n + 1)]
            self.fb_state[s] = np.bitwise_xor.reduce(
                [c for c, g in zip(cells, self.g0[1:]) if g] or [0])
            self.par_state[s] = np.bitwise_xor.reduce(
                [c for c, g in zip(cells, self.g1[1:]) if g] or [0])

        # next state and parity of branch (s, u)
        self.next = np.zeros((S, 2), dtype=np.int64)
        self.parity = np.zeros((S, 2), dtype=np.int64)
        for s in range(S):
            for u in range(2):
                a = u ^ self.fb_state[s]
                self.next[s, u] = ((s << 1) | a) & (S - 1)
                self.parity[s, u] = a ^ self.par_state[s]

        # predecessors of s', index 0 has dn = 0
        self.prev = np.zeros((S, 2), dtype=np.int64)
        self.prev_input = np.zeros((S, 2), dtype=np.int64)
        self.prev_parity = np.zeros((S, 2), dtype=np.int64)
        for sn in range(S):
            for k in range(2):
                s = (sn >> 1) | (k << (n - 1))
                u = int(np.nonzero(self.next[s] == sn)[0][0])
                self.prev[sn, k] = s
                self.prev_input[sn, k] = u
                self.prev_parity[sn, k] = self.parity[s, u]

        # tail branch of every state, the one with a = 0
        self.tail_input = self.fb_state.copy()
        self.tail_parity = self.par_state.copy()
        self.tail_next = (np.arange(S) << 1) & (S - 1)

        # gamma index 2 u + p of every one-step branch
        self.forward_index = 2 * self.prev_input + self.prev_parity
        self.backward_index = 2 * np.arange(2)[None, :] + self.parity

        # Two-step paths of a pair (t, t + 1) in the candidate order of the
        # radix-4 step, with the gamma index of the lower and the upper step.
        # Forward, candidate 2 i + o of s'' runs prev(prev(s'', i), o) -> prev(s'', i) -> s''.
        inner = np.array([0, 0, 1, 1])
        outer = np.array([0, 1, 0, 1])
        middle = self.prev[:, inner]
        self.pair_origin = self.prev[middle, outer]
        self.pair_forward_lower = self.forward_index[middle, outer]
        self.pair_forward_upper = self.forward_index[:, inner]

        # Backward, candidate 2 u + v of s runs s -> next(s, u) -> next(next(s, u), v)
        middle = self.next[:, inner]
        self.pair_target = self.next[middle, outer]
        self.pair_backward_lower = self.backward_index[:, inner]
        self.pair_backward_upper = self.backward_index[middle, outer]


_TRELLIS = {}


def trellis(code):
    if code not in _TRELLIS:
        _TRELLIS[code] = Trellis(code)
    return _TRELLIS[code]


def rsc_encode(bits, code):
    """Systematic and parity bits of one constituent encoder, tail included.

    bits has shape (..., K). Returns x, z of shape (..., K + memory).
    """
    tr = trellis(code)
    bits = np.asarray(bits, dtype=np.int64)
    K = bits.shape[-1]
    n = tr.memory
    x = np.zeros(bits.shape[:-1] + (K + n,), dtype=np.int64)
    z = np.zeros_like(x)
    state = np.zeros(bits.shape[:-1], dtype=np.int64)
    for k in range(K):
        u = bits[..., k]
        x[..., k] = u
        z[..., k] = tr.parity[state, u]
        state = tr.next[state, u]
    for k in range(K, K + n):
        u = tr.tail_input[state]
        x[..., k] = u
        z[..., k] = tr.tail_parity[state]
        state = tr.next[state, u]
    assert np.all(state == 0)
    return x, z


def qpp_indices(K, f1, f2):
    i = np.arange(K, dtype=np.int64)
    return (f1 * i + f2 * i * i) % K


def is_permutation(pi, K):
    pi = np.asarray(pi)
    if pi.shape != (K,) or np.any(pi < 0) or np.any(pi >= K):
        return False
    return np.unique(pi).size == K


def qpp_pair_valid(K, f1, f2):
    return f1 % 2 == 1 and f2 % 2 == 0 and 0 < f1 < K and 0 <= f2 < K


def radical(K):
    r, p, n = 1, 2, K
    while p * p <= n:
        if n % p == 0:
            r *= p
            while n % p == 0:
                n //= p
        p += 1
    return r * n if n > 1 else r


def find_qpp(K, avoid=()):
    """A valid (f1, f2) for K with small coefficients.

    Candidates follow the QPP existence condition for 4 | K (f1 coprime to K,
    f2 a multiple of every prime factor of K) and are confirmed by checking
    the permutation itself.
    """
    step = radical(K)
    if step % 2:
        step *= 2
    for f2 in range(step, K, step):
        for f1 in range(3, K, 2):
            if np.gcd(f1, K) != 1 or (f1, f2) in avoid:
                continue
            if is_permutation(qpp_indices(K, f1, f2), K):
                return f1, f2
            break
    raise ValueError("no QPP pair found for K = %d" % K)


def turbo_encode(bits, code, pi):
    """Streams d0, d1, d2 of shape (..., K + 4) for information bits (..., K)."""
    bits = np.asarray(bits, dtype=np.int64)
    K = bits.shape[-1]
    x1, z1 = rsc_encode(bits, code)
    x2, z2 = rsc_encode(bits[..., pi], code)
    shape = bits.shape[:-1] + (K + TAIL_ENTRIES,)
    d0 = np.zeros(shape, dtype=np.int64)
    d1 = np.zeros(shape, dtype=np.int64)
    d2 = np.zeros(shape, dtype=np.int64)
    d0[..., :K] = bits
    d1[..., :K] = z1[..., :K]
    d2[..., :K] = z2[..., :K]
    if code == CODE_LTE:
        rows = [
            (x1[..., K], z1[..., K], x1[..., K + 1]),
            (z1[..., K + 1], x1[..., K + 2], z1[..., K + 2]),
            (x2[..., K], z2[..., K], x2[..., K + 1]),
            (z2[..., K + 1], x2[..., K + 2], z2[..., K + 2]),
        ]
    else:
        rows = [(x1[..., K + j], z1[..., K + j], z2[..., K + j]) for j in range(4)]
    for j, (a, b, c) in enumerate(rows):
        d0[..., K + j] = a
        d1[..., K + j] = b
        d2[..., K + j] = c
    return d0, d1, d2


def tail_llrs(d0, d1, d2, code, decoder):
    """Systematic and parity LLRs of the tail steps of decoder 1 or 2.

    Returns two arrays of shape (..., 4); steps beyond the memory are 0.
    """
    K = d0.shape[-1] - TAIL_ENTRIES
    e0 = d0[..., K:]
    e1 = d1[..., K:]
    e2 = d2[..., K:]
    zero = np.zeros_like(e0[..., 0])
    if code == CODE_LTE:
        if decoder == 1:
            ls = [e0[..., 0], e2[..., 0], e1[..., 1], zero]
            lp = [e1[..., 0], e0[..., 1], e2[..., 1], zero]
        else:
            ls = [e0[..., 2], e2[..., 2], e1[..., 3], zero]
            lp = [e1[..., 2], e0[..., 3], e2[..., 3], zero]
    else:
        if decoder == 1:
            ls = [e0[..., j] for j in range(4)]
            lp = [e1[..., j] for j in range(4)]
        else:
            # CCSDS sends no systematic tail for encoder 2
            ls = [zero] * 4
            lp = [e2[..., j] for j in range(4)]
    return np.stack(ls, axis=-1), np.stack(lp, axis=-1)
