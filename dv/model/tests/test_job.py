#!/usr/bin/env python3
"""Early termination, cap, statuses and interleaver errors of decode jobs."""

import numpy as np

from common import Checker
from tfmodel import channel, codes, crc, decoder, qpp_table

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

    # interleaver errors
    bits, llr, f1, f2 = frames(rng, codes.CODE_LTE, 6144, 3.0, 1)
    job = decoder.Job(code=codes.CODE_LTE, K=6144, f1=3, f2=480, cap=2)
    result = decoder.decode(job, *llr)
    check.expect(result.status[0] == decoder.STATUS_TABLE and result.hard is None
                 and len(result.extrinsic) == 1 and result.half_iterations[0] == 0,
                 "non-permuting QPP pair")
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
