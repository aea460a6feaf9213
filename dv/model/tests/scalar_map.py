"""Plain-integer half-iteration written straight from the decoder rules.

It shares no code with tfmodel.decoder and serves as its cross-check.
"""

GENERATORS = {0: (3, 0o13, 0o15), 1: (4, 0o23, 0o33)}


def wrap(x):
    return x % 8192


def signed(x):
    x %= 8192
    return x - 8192 if x >= 4096 else x


def f(x, mode):
    if mode == 0:
        return 0
    if mode == 1:
        return 8 if x <= 24 else 0
    if x <= 22:
        return 10 - (x >> 2) - (x >> 4)
    if x <= 57:
        return 4 - (x >> 4)
    return 0


def maxstar_wrapped(a, b, mode):
    d = signed(a - b)
    return wrap((a if d >= 0 else b) + f(abs(d), mode))


def maxstar_signed(a, b, mode):
    return max(a, b) + f(abs(a - b), mode)


def step(code, s, u):
    n, g0, g1 = GENERATORS[code]
    cells = [(s >> (j - 1)) & 1 for j in range(1, n + 1)]
    a = u
    p = 0
    for j in range(1, n + 1):
        if (g0 >> (n - j)) & 1:
            a ^= cells[j - 1]
        if (g1 >> (n - j)) & 1:
            p ^= cells[j - 1]
    p ^= a
    return ((s << 1) | a) % (1 << n), p, a


def gamma(A, B, u, p):
    return (A if u == 0 else 0) + (B if p == 0 else 0)


def tail(code, ls, lp):
    n = GENERATORS[code][0]
    S = 1 << n
    beta = [0] + [wrap(-1024)] * (S - 1)
    for j in reversed(range(n)):
        new = []
        for s in range(S):
            u = next(u for u in (0, 1) if step(code, s, u)[2] == 0)
            nxt, p, _ = step(code, s, u)
            new.append(wrap(beta[nxt] + gamma(ls[j], lp[j], u, p)))
        beta = new
    return beta


def half_iteration(code, mode, scale, Ls, Lp, La, tail_beta, stored):
    """Returns (ext, llr, hard, stored) for one pass of K steps."""
    n = GENERATORS[code][0]
    S = 1 << n
    K = len(Ls)
    M = K // 8
    segments = []
    for j in range(8):
        if M <= 128:
            segments.append((j * M, M))
        else:
            segments.append((j * M, (M + 1) // 2))
            segments.append((j * M + (M + 1) // 2, M // 2))
    window = 64 if M <= 128 else 32
    windows = []
    for start, length in segments:
        for w in range(start, start + length, window):
            windows.append((w, min(w + window, start + length)))
    known = [0] + [wrap(-1024)] * (S - 1)
    uniform = [0] * S
    A = [Ls[t] + La[t] for t in range(K)]
    B = list(Lp)

    alpha = [None] * K
    alpha_end = {}
    for g, (start, length) in enumerate(segments):
        if g == 0:
            a = known
        elif stored is None:
            a = uniform
        else:
            a = stored["alpha"][start]
        for t in range(start, start + length):
            alpha[t] = a
            new = [None] * S
            for s in range(S):
                for u in (0, 1):
                    nxt, p, _ = step(code, s, u)
                    v = wrap(a[s] + gamma(A[t], B[t], u, p))
                    new[nxt] = v if new[nxt] is None else maxstar_wrapped(new[nxt], v, mode)
            a = new
        alpha_end[start + length] = a

    beta_next = [None] * K
    beta_start = {}
    for start, end in windows:
        if end == K:
            b = tail_beta
        elif stored is None:
            b = uniform
        else:
            b = stored["beta"][end]
        for t in reversed(range(start, end)):
            beta_next[t] = b
            new = []
            for s in range(S):
                cands = []
                for u in (0, 1):
                    nxt, p, _ = step(code, s, u)
                    cands.append(wrap(b[nxt] + gamma(A[t], B[t], u, p)))
                new.append(maxstar_wrapped(cands[0], cands[1], mode))
            b = new
        beta_start[start] = b

    ext, llr, hard = [], [], []
    for t in range(K):
        ar = [signed(alpha[t][s] - alpha[t][0]) for s in range(S)]
        br = [signed(beta_next[t][s] - beta_next[t][0]) for s in range(S)]
        m = []
        for u in (0, 1):
            level = []
            for s in range(S):
                nxt, p, _ = step(code, s, u)
                level.append(ar[s] + (B[t] if p == 0 else 0) + br[nxt])
            while len(level) > 1:
                level = [maxstar_signed(level[i], level[i + 1], mode)
                         for i in range(0, len(level), 2)]
            m.append(level[0])
        e = m[0] - m[1]
        L = e + A[t]
        ext.append(max(-255, min(255, (e * scale + 8) >> 4)))
        llr.append(max(-127, min(127, L)))
        hard.append(1 if L < 0 else 0)
    return ext, llr, hard, {"alpha": alpha_end, "beta": beta_start}
