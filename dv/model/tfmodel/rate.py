"""Circular buffer, rate recovery with HARQ combining, and the encoder's rate matching."""

import numpy as np

from . import codes, fixed

COLUMNS = 32
STREAMS = 3

# Format 1 runs its bytes through the same saturating add as combining, also
# without HARQ, so an input byte of -128 reaches the engine as -127.
NATURAL_INPUT_SATURATES = True


def identity_permutation():
    return np.arange(COLUMNS, dtype=np.int64)


def colperm_from_registers(words):
    """Column permutation from COLPERM0 .. COLPERM7, entry 4n + i at [8i +: 5]."""
    return np.array([(words[j // 4] >> (8 * (j % 4))) & 0x1F for j in range(COLUMNS)],
                    dtype=np.int64)


def colperm_to_registers(perm):
    words = [0] * (COLUMNS // 4)
    for j, p in enumerate(perm):
        words[j // 4] |= (int(p) & 0x1F) << (8 * (j % 4))
    return words


class CircularBuffer:
    """Positions of w and the stream entry each one holds."""

    def __init__(self, K, filler=0, perm=None):
        perm = identity_permutation() if perm is None else np.asarray(perm, dtype=np.int64)
        self.K = K
        self.filler = filler
        self.rows = -(-(K + codes.TAIL_ENTRIES) // COLUMNS)
        self.KP = COLUMNS * self.rows
        self.ND = self.KP - (K + codes.TAIL_ENTRIES)
        self.Ncb = STREAMS * self.KP
        R, KP = self.rows, self.KP

        # read order of the three streams
        j = np.arange(KP)
        y01 = perm[j // R] + COLUMNS * (j % R)
        y2 = (y01 + 1) % KP
        v = [y01 - self.ND, y01 - self.ND, y2 - self.ND]

        # stream and entry of every position, -1 for a dummy
        self.stream = np.zeros(self.Ncb, dtype=np.int64)
        self.entry = np.zeros(self.Ncb, dtype=np.int64)
        self.stream[KP:] = np.tile([1, 2], KP)
        self.entry[:KP] = v[0]
        self.entry[KP::2] = v[1]
        self.entry[KP + 1::2] = v[2]
        dummy = self.entry < 0
        fill = (self.stream < 2) & (self.entry >= 0) & (self.entry < filler)
        self.null = dummy | fill
        self.entry[dummy] = -1

        # position of every stream entry
        self.position = np.zeros((STREAMS, K + codes.TAIL_ENTRIES), dtype=np.int64)
        real = ~dummy
        self.position[self.stream[real], self.entry[real]] = np.nonzero(real)[0]

    def fill_order(self, k0, E):
        """Position p(m) filled by e(m), m = 0 .. E-1."""
        usable = np.nonzero(~self.null)[0]
        first = np.searchsorted(usable, k0)
        return usable[(first + np.arange(E)) % usable.size]


def combine(buffer, positions, values):
    """Saturating adds in order; every pass over w touches each position once."""
    buffer = buffer.copy()
    if len(positions) == 0:
        return buffer
    period = int(np.unique(positions).size)
    for start in range(0, len(positions), period):
        p = positions[start:start + period]
        buffer[p] = fixed.sat(buffer[p] + values[start:start + period], fixed.LLR_MAX)
    return buffer


def recover_circular(e, K, filler, k0, perm=None, harq_in=None):
    """Streams (3, K + 4) and the soft buffer b for a format 0 input."""
    cb = CircularBuffer(K, filler, perm)
    e = np.asarray(e, dtype=np.int64)
    b = np.zeros(cb.Ncb, dtype=np.int64)
    if harq_in is not None:
        b[:] = harq_in
        b[cb.null] = 0
    b = combine(b, cb.fill_order(k0, e.size), e)
    streams = b[cb.position]
    streams[:2, :filler] = fixed.LLR_MAX
    return streams, b


def recover_natural(x, K, filler, harq_in=None):
    """Streams (3, K + 4) and the soft buffer for a format 1 input of 3 (K + 4) bytes."""
    x = np.asarray(x, dtype=np.int64)
    b = np.zeros_like(x) if harq_in is None else np.asarray(harq_in, dtype=np.int64)
    if harq_in is not None or NATURAL_INPUT_SATURATES:
        b = fixed.sat(b + x, fixed.LLR_MAX)
    else:
        b = x.copy()
    streams = b.reshape(K + codes.TAIL_ENTRIES, STREAMS).T.copy()
    streams[:2, :filler] = fixed.LLR_MAX
    return streams, b


def encode_job(bits, code, pi, filler, k0, E, perm=None):
    """E coded bits of an encode job, read from the circular buffer."""
    bits = np.array(bits, dtype=np.int64)
    K = bits.size
    bits[:filler] = 0
    d = np.stack(codes.turbo_encode(bits, code, pi))
    cb = CircularBuffer(K, filler, perm)
    w = np.zeros(cb.Ncb, dtype=np.int64)
    real = cb.entry >= 0
    w[real] = d[cb.stream[real], cb.entry[real]]
    return w[cb.fill_order(k0, E)]


def pack_bits(bits):
    """Bit m at bit (m mod 8) of byte m div 8, last byte padded with zeros."""
    bits = np.asarray(bits, dtype=np.int64)
    padded = np.zeros(-(-bits.size // 8) * 8, dtype=np.int64)
    padded[:bits.size] = bits
    return (padded.reshape(-1, 8) << np.arange(8)).sum(axis=1).astype(np.uint8)


def unpack_bits(data, count):
    data = np.asarray(data, dtype=np.int64)
    return ((data[:, None] >> np.arange(8)) & 1).ravel()[:count]
