#!/usr/bin/env python3
"""Descriptor and completion packing, and the descriptor checks."""

from common import Checker
from tfmodel import records

VALID = {
    "op": records.OP_DECODE, "code": 1, "ilv": 0, "reuse": 1, "format": 0, "mod": 0,
    "harq": records.HARQ_COMBINE, "export": 1, "et": 3, "iter": 5, "k": 6144, "filler": 24,
    "e": 18000, "k0": 100, "f1": 263, "f2": 480, "tag": 0xDEADBEEF,
    "input": 0x12_3456_7800, "output": 0xFF_0000_0020, "llr": 0x40, "table": 0x80,
    "harq_in": 0x1000, "harq_out": 0x2000,
}


def main():
    check = Checker("records")
    words = records.pack_descriptor(VALID)
    check.expect(records.unpack_descriptor(words) == VALID, "descriptor round trip")
    check.expect(records.descriptor_words(records.descriptor_bytes(words)) == words,
                 "descriptor bytes")
    check.expect(words[0] == (0 | 1 << 2 | 1 << 4 | 1 << 11 | 1 << 13 | 3 << 14 | 5 << 16),
                 "word 0 is %08x" % words[0])
    check.expect(words[6] == 0x34567800 and words[7] == 0x12, "input address words")
    check.expect(records.descriptor_ok(words), "valid descriptor refused")

    broken = [
        ("op 3", {"op": 3}), ("format 3", {"format": 3}), ("HARQ 3", {"harq": 3}),
        ("K 36", {"k": 36}), ("K 8968", {"k": 8968}), ("K 44", {"k": 44}),
        ("filler K", {"filler": 6144}), ("E 0", {"e": 0}), ("k0 Ncb", {"k0": 3 * 6176}),
        ("f1 even", {"f1": 262}), ("f2 odd", {"f2": 481}), ("f1 K", {"f1": 6145 - 2 * 0}),
        ("combine same offsets", {"harq_out": 0x1000}),
        ("encode symbols", {"op": records.OP_ENCODE, "format": 2, "harq": 0, "e": 18000}),
        ("symbols E", {"format": 2, "mod": 2, "harq": 0, "e": 18001}),
        ("demap HARQ", {"op": records.OP_DEMAP, "format": 2, "mod": 1, "harq": 2, "e": 400}),
        ("encode natural E 0", {"op": records.OP_ENCODE, "format": 1, "harq": 0, "e": 0}),
        ("encode natural k0 Ncb", {"op": records.OP_ENCODE, "format": 1, "harq": 0,
                                   "k0": 3 * 6176}),
        ("symbols modulation 5", {"format": 2, "mod": 5, "harq": 0, "e": 18000}),
        ("demap natural", {"op": records.OP_DEMAP, "format": 1, "harq": 0}),
    ]
    for label, change in broken:
        check.expect(not records.descriptor_ok(records.pack_descriptor(dict(VALID, **change))),
                     "%s accepted" % label)
    for word, bit in ((0, 7), (0, 20), (1, 14), (2, 20), (6, 0), (7, 8), (14, 4), (15, 24)):
        bad = list(words)
        bad[word] |= 1 << bit
        check.expect(not records.descriptor_ok(bad), "unused bit %d of word %d accepted"
                     % (bit, word))
    check.expect(records.descriptor_ok(records.pack_descriptor(
        dict(VALID, ilv=1, f1=0, f2=0))), "table mode with zero QPP fields refused")
    check.expect(records.descriptor_ok(records.pack_descriptor(
        dict(VALID, format=2, mod=2, harq=0, e=18000))), "symbol decode refused")

    cpl = records.pack_completion(status=1, queue=5, half_iterations=7, phase=1,
                                  tag=0x1234, index=77, cycles=99999)
    check.expect(cpl[0] == (1 | 5 << 8 | 7 << 16 | 1 << 31), "completion word 0")
    check.expect(records.unpack_completion(cpl) == {
        "status": 1, "queue": 5, "half_iterations": 7, "phase": 1, "tag": 0x1234,
        "index": 77, "cycles": 99999}, "completion round trip")
    check.finish()


if __name__ == "__main__":
    main()
