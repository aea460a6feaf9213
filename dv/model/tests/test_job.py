#!/usr/bin/env python3
"""Early termination, cap, statuses and interleaver errors of decode jobs."""

import numpy as np

from common import Checker
from tfmodel import channel, codes, crc, decoder, jobs, qpp_table, rate, records

POLY24 = 0x864CFB


def frames(rng, code, K, snr, count, crc_length=0, crc_init=0):
    f1, f2 = qpp_table.pair(K)
    data = rng.integers(0, 2, (count, K - crc_length))
    bits = crc.attach(data, POLY24, crc_length, crc_init) if crc_length else data
    streams = codes.turbo_encode(bits, code, codes.qpp_indices(K, f1, f2))
    return bits, [channel.quantize(channel.bpsk_llr(s, snr, rng)) for s in streams], f1, f2


def main():
    check = Checker("job")
    rng = np.random.default_rng(5)
    K = 512

    # CRC stop at high SNR, CRC_FAIL when the polynomial does not match
    bits, llr, f1, f2 = frames(rng, codes.CODE_LTE, K, 3.0, 8, crc_length=24,
                               crc_init=0xABCDEF)
    job = decoder.Job(code=codes.CODE_LTE, K=K, f1=f1, f2=f2, cap=5, et_mode=decoder.ET_CRC,
                      crc_poly=POLY24, crc_length=24, crc_init=0xABCDEF)
    result = decoder.decode(job, *llr)
    check.expect(np.all(result.status == decoder.STATUS_OK), "CRC job status %s" % result.status)
    check.expect(np.all(result.half_iterations <= 4), "CRC job did not stop early: %s"
                 % result.half_iterations)
    check.expect(np.array_equal(result.hard, bits), "CRC job decisions wrong")
    job.crc_init ^= 1
    result = decoder.decode(job, *llr)
    check.expect(np.all(result.status == decoder.STATUS_CRC_FAIL)
                 and np.all(result.half_iterations == 10), "wrong CRC init not CRC_FAIL at H")

    # CRC mode with L = 0 never passes and reports OK
    job = decoder.Job(code=codes.CODE_LTE, K=K, f1=f1, f2=f2, cap=3, et_mode=decoder.ET_CRC)
    result = decoder.decode(job, *llr)
    check.expect(np.all(result.status == decoder.STATUS_OK)
                 and np.all(result.half_iterations == 6), "CRC with L = 0")

    # stability stops at h >= 3 once decisions repeat, and the result is that pass
    job = decoder.Job(code=codes.CODE_LTE, K=K, f1=f1, f2=f2, cap=8, et_mode=decoder.ET_STABLE)
    result = decoder.decode(job, *llr)
    h = result.half_iterations
    check.expect(np.all((h >= 3) & (h < 16)), "stability count %s" % h)
    for f in range(len(h)):
        delivered = result.hard_history[h[f] - 1][f]
        earlier = result.hard_history[h[f] - 3][f]
        check.expect(np.array_equal(delivered, earlier), "frame %d not stable at %d" % (f, h[f]))
        check.expect(np.array_equal(result.hard[f], delivered), "frame %d result" % f)

    # both modes need CRC and stability in the same half-iteration
    job = decoder.Job(code=codes.CODE_LTE, K=K, f1=f1, f2=f2, cap=8, et_mode=decoder.ET_BOTH,
                      crc_poly=POLY24, crc_length=24, crc_init=0xABCDEF)
    result = decoder.decode(job, *llr)
    check.expect(np.all(result.half_iterations >= 3)
                 and np.all(result.status == decoder.STATUS_OK), "both modes")

    # the effective cap
    check.expect(decoder.effective_cap(0, 6) == 6 and decoder.effective_cap(3, 6) == 3
                 and decoder.effective_cap(9, 6) == 6 and decoder.effective_cap(0, 0) == 1,
                 "effective cap")

    # queue registers: an iteration cap of 0 acts as 1 and a CRC length above 24 as 24
    check.expect(all(decoder.effective_cap(c, 0) == 1 for c in range(16)),
                 "queue cap 0 with a descriptor cap")
    colperm = rate.colperm_to_registers(rate.identity_permutation())
    bits, llr, f1, f2 = frames(rng, codes.CODE_LTE, K, 3.0, 1, crc_length=24,
                               crc_init=0x5A5A5A)
    natural = jobs.to_bytes(np.stack([s[0] for s in llr]).T.ravel())
    runs = {}
    for cap, length in ((0, 0), (1, 0), (0, 24), (1, 24), (0, 25), (0, 31), (6, 0), (6, 24),
                        (6, 25), (6, 31)):
        settings = jobs.QueueSettings.from_registers(0x1020 | cap, POLY24, length, 0x5A5A5A,
                                                     colperm)
        for iterations in (0, 2):
            for et in (decoder.ET_OFF, decoder.ET_CRC):
                words = records.pack_descriptor(dict(op=records.OP_DECODE, k=K, f1=f1, f2=f2,
                                                     format=records.FORMAT_NATURAL,
                                                     iter=iterations, et=et))
                runs[cap, length, iterations, et] = jobs.run(words, settings, natural)
    for (cap, length, iterations, et), out in runs.items():
        acting = (max(cap, 1), min(length, 24), iterations, et)
        same = runs[acting]
        check.expect((out.status, out.half_iterations, out.output)
                     == (same.status, same.half_iterations, same.output),
                     "cap %d, CRC length %d, descriptor cap %d, early termination %d against %s"
                     % (cap, length, iterations, et, acting))
    check.expect(runs[0, 0, 2, decoder.ET_OFF].half_iterations == 2, "queue cap 0 gives H = 2")
    check.expect(runs[6, 0, 0, decoder.ET_OFF].half_iterations == 12, "queue cap 6 gives H = 12")
    early = runs[6, 31, 0, decoder.ET_CRC]
    check.expect(early.status == decoder.STATUS_OK and early.half_iterations < 12
                 and np.array_equal(rate.unpack_bits(np.frombuffer(early.output, np.uint8), K),
                                    bits[0]), "CRC length 31 stops on the 24-bit CRC")

    # interleaver errors
    bits, llr, f1, f2 = frames(rng, codes.CODE_LTE, 6144, 3.0, 1)
    job = decoder.Job(code=codes.CODE_LTE, K=6144, f1=3, f2=480, cap=2)
    result = decoder.decode(job, *llr)
    check.expect(result.status[0] == decoder.STATUS_TABLE and result.hard is None
                 and len(result.extrinsic) == 1 and result.half_iterations[0] == 0,
                 "non-permuting QPP pair")
    # a bad pair ends TABLE also when the CRC passes in half-iteration 1
    bits, llr, f1, f2 = frames(rng, codes.CODE_LTE, 1000, 8.0, 1, crc_length=24)
    job = decoder.Job(code=codes.CODE_LTE, K=1000, f1=f1, f2=f2, cap=4, et_mode=decoder.ET_CRC,
                      crc_poly=POLY24, crc_length=24)
    good = decoder.decode(job, *llr)
    job.f1, job.f2 = 3, 2
    result = decoder.decode(job, *llr)
    check.expect(good.status[0] == decoder.STATUS_OK and good.half_iterations[0] == 1
                 and result.status[0] == decoder.STATUS_TABLE and result.hard is None
                 and result.half_iterations[0] == 0, "non-permuting pair, CRC passing at h = 1")
    job = decoder.Job(code=codes.CODE_LTE, K=6144, f1=4, f2=480, cap=2)
    check.expect(decoder.decode(job, *llr).status[0] == decoder.STATUS_BAD_DESCRIPTOR,
                 "even f1 accepted")
    bits, llr, f1, f2 = frames(rng, codes.CODE_CCSDS, 80, 3.0, 1)
    table = rng.permutation(80)
    for bad, label in ((np.r_[table[:-1], table[0]], "repeat"),
                       (np.r_[table[:-1], 80], "entry K")):
        job = decoder.Job(code=codes.CODE_CCSDS, K=80, table=bad, cap=2)
        result = decoder.decode(job, *llr)
        check.expect(result.status[0] == decoder.STATUS_TABLE and not result.extrinsic,
                     "table with %s" % label)
    check.finish()


if __name__ == "__main__":
    main()
