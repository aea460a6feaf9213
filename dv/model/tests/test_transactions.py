#!/usr/bin/env python3
"""Encode, demap and decode jobs run from descriptors and bytes."""

import numpy as np

from common import Checker
from tfmodel import channel, decoder, jobs, rate, records


def symbols(coded, b, sigma, rng):
    """8-byte symbols carrying 2 b coded bits each, label bit b - 1 first."""
    labels = coded.reshape(-1, 2, b)
    weights = 1 << np.arange(b - 1, -1, -1)
    gray = (labels * weights).sum(axis=2)
    index = gray.copy()
    shift = gray >> 1
    while np.any(shift):
        index ^= shift
        shift >>= 1
    level = 2 * index - ((1 << b) - 1)
    r = level + sigma * rng.standard_normal(level.shape)
    iq = np.clip(np.rint(r * 256), -32768, 32767).astype(np.int64) & 0xFFFF
    scale = int(round(256 / (2 * sigma ** 2)))
    raw = iq[:, 0] | (iq[:, 1] << 16) | (scale << 32)
    return raw.astype("<u8").tobytes()


def main():
    check = Checker("transactions")
    rng = np.random.default_rng(17)
    settings = jobs.QueueSettings()
    K = 512
    bits = rng.integers(0, 2, K)
    bits[:8] = 0

    for E, k0 in ((1600, 10), (2400, 700)):
        words = records.pack_descriptor(dict(op=records.OP_ENCODE, k=K, filler=8, e=E, k0=k0,
                                             f1=31, f2=64))
        enc = jobs.run(words, settings, rate.pack_bits(bits).tobytes())
        check.expect(enc.status == 0 and len(enc.output) == -(-E // 8), "encode E %d" % E)
        coded = rate.unpack_bits(np.frombuffer(enc.output, dtype=np.uint8), E)

        # circular buffer input with HARQ store
        e = channel.quantize(channel.bpsk_llr(coded, 3.0, rng, rate=K / E))
        words = records.pack_descriptor(dict(op=records.OP_DECODE, k=K, filler=8, e=E, k0=k0,
                                             f1=31, f2=64, export=1, harq=records.HARQ_STORE,
                                             harq_out=0x40))
        out = jobs.run(words, settings, jobs.to_bytes(e))
        hard = rate.unpack_bits(np.frombuffer(out.output, dtype=np.uint8), K)
        check.expect(out.status == decoder.STATUS_OK and np.array_equal(hard, bits),
                     "circular decode E %d" % E)
        check.expect(len(out.llr) == K and len(out.harq) == rate.CircularBuffer(K).Ncb,
                     "export and HARQ sizes")

        # symbol input, 16-QAM
        b = 2
        words = records.pack_descriptor(dict(op=records.OP_DECODE, k=K, filler=8, e=E, k0=k0,
                                             f1=31, f2=64, format=records.FORMAT_SYMBOLS,
                                             mod=b - 1))
        out = jobs.run(words, settings, symbols(coded, b, 0.35, rng))
        hard = rate.unpack_bits(np.frombuffer(out.output, dtype=np.uint8), K)
        check.expect(out.status == decoder.STATUS_OK and np.array_equal(hard, bits),
                     "symbol decode E %d" % E)

    # demap job of QPSK symbols returns the sign of the sent bit
    coded = rng.integers(0, 2, 64)
    words = records.pack_descriptor(dict(op=records.OP_DEMAP, k=40, e=64, f1=3, f2=10,
                                         format=records.FORMAT_SYMBOLS, mod=0))
    out = jobs.run(words, settings, symbols(coded, 1, 0.2, rng))
    llr = np.frombuffer(out.output, dtype=np.int8)
    check.expect(np.array_equal(llr < 0, coded == 1), "QPSK demap signs")

    # bad descriptor and table errors
    words = records.pack_descriptor(dict(op=records.OP_DECODE, k=K, e=0, f1=31, f2=64))
    check.expect(jobs.run(words, settings, b"").status == decoder.STATUS_BAD_DESCRIPTOR,
                 "E of 0")
    table = np.arange(K, dtype="<u2")
    table[5] = 7
    words = records.pack_descriptor(dict(op=records.OP_DECODE, k=K, e=100, ilv=1))
    check.expect(jobs.run(words, settings, bytes(100), table.tobytes()).status
                 == decoder.STATUS_TABLE, "table repeat")
    check.finish()


if __name__ == "__main__":
    main()
