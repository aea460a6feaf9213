"""Descriptor and completion record packing, and the descriptor check of tf_qm."""

import struct

from . import rate

OP_DECODE = 0
OP_ENCODE = 1
OP_DEMAP = 2

FORMAT_CIRCULAR = 0
FORMAT_NATURAL = 1
FORMAT_SYMBOLS = 2

HARQ_NONE = 0
HARQ_COMBINE = 1
HARQ_STORE = 2

# word 0 fields: name, lsb, width
WORD0_FIELDS = [
    ("op", 0, 2), ("code", 2, 1), ("ilv", 3, 1), ("reuse", 4, 1), ("format", 5, 2),
    ("mod", 8, 3), ("harq", 11, 2), ("export", 13, 1), ("et", 14, 2), ("iter", 16, 4),
]
ADDRESSES = [("input", 6), ("output", 8), ("llr", 10), ("table", 12)]

# bits that belong to a field, per word
USED_BITS = [
    0x000FFF7F, 0x3FFF3FFF, 0x000FFFFF, 0x00007FFF, 0x3FFF3FFF, 0xFFFFFFFF,
    0xFFFFFFE0, 0x000000FF, 0xFFFFFFE0, 0x000000FF, 0xFFFFFFE0, 0x000000FF,
    0xFFFFFFE0, 0x000000FF, 0x00FFFFE0, 0x00FFFFE0,
]


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def pack_descriptor(d):
    """16 words from a dict of fields; missing fields are 0."""
    words = [0] * 16
    for name, lsb, width in WORD0_FIELDS:
        words[0] |= (d.get(name, 0) & ((1 << width) - 1)) << lsb
    words[1] = (d.get("k", 0) & 0x3FFF) | ((d.get("filler", 0) & 0x3FFF) << 16)
    words[2] = d.get("e", 0) & 0xFFFFF
    words[3] = d.get("k0", 0) & 0x7FFF
    words[4] = (d.get("f1", 0) & 0x3FFF) | ((d.get("f2", 0) & 0x3FFF) << 16)
    words[5] = d.get("tag", 0) & 0xFFFFFFFF
    for name, index in ADDRESSES:
        address = d.get(name, 0)
        words[index] = address & 0xFFFFFFE0
        words[index + 1] = (address >> 32) & 0xFF
    words[14] = d.get("harq_in", 0) & 0xFFFFE0
    words[15] = d.get("harq_out", 0) & 0xFFFFE0
    return words


def unpack_descriptor(words):
    d = {name: field(words[0], lsb, width) for name, lsb, width in WORD0_FIELDS}
    d["k"] = field(words[1], 0, 14)
    d["filler"] = field(words[1], 16, 14)
    d["e"] = field(words[2], 0, 20)
    d["k0"] = field(words[3], 0, 15)
    d["f1"] = field(words[4], 0, 14)
    d["f2"] = field(words[4], 16, 14)
    d["tag"] = words[5]
    for name, index in ADDRESSES:
        d[name] = (words[index] & 0xFFFFFFE0) | ((words[index + 1] & 0xFF) << 32)
    d["harq_in"] = words[14] & 0xFFFFE0
    d["harq_out"] = words[15] & 0xFFFFE0
    return d


def descriptor_bytes(words):
    return struct.pack("<16I", *words)


def descriptor_words(data):
    return list(struct.unpack("<16I", bytes(data)))


def descriptor_ok(words):
    """True when tf_qm accepts the descriptor."""
    if any(w & ~used & 0xFFFFFFFF for w, used in zip(words, USED_BITS)):
        return False
    d = unpack_descriptor(words)
    if d["op"] > OP_DEMAP or d["format"] > FORMAT_SYMBOLS or d["harq"] > HARQ_STORE:
        return False
    K = d["k"]
    if K % 8 or not 40 <= K <= 8960 or d["filler"] >= K:
        return False
    if d["format"] == FORMAT_CIRCULAR or d["op"] == OP_ENCODE:
        ncb = rate.CircularBuffer(K).Ncb
        if not 1 <= d["e"] < (1 << 20) or d["k0"] >= ncb:
            return False
    if d["ilv"] == 0:
        if d["f1"] % 2 == 0 or d["f2"] % 2 == 1 or d["f1"] >= K or d["f2"] >= K:
            return False
    if d["format"] == FORMAT_SYMBOLS:
        bits = d["mod"] + 1
        if bits > 5 or d["e"] % (2 * bits):
            return False
        if d["op"] == OP_DEMAP and d["harq"] != HARQ_NONE:
            return False
    if d["harq"] == HARQ_COMBINE and d["harq_in"] == d["harq_out"]:
        return False
    if d["op"] == OP_ENCODE and d["format"] == FORMAT_SYMBOLS:
        return False
    if d["op"] == OP_DEMAP and d["format"] != FORMAT_SYMBOLS:
        return False
    return True


def pack_completion(status, queue, half_iterations, phase, tag, index, cycles):
    word0 = ((status & 0xF) | ((queue & 0x7) << 8) | ((half_iterations & 0x1F) << 16)
             | ((phase & 1) << 31))
    return [word0, tag & 0xFFFFFFFF, index & 0xFFF, cycles & 0xFFFFFFFF, 0, 0, 0, 0]


def unpack_completion(words):
    return {
        "status": field(words[0], 0, 4),
        "queue": field(words[0], 8, 3),
        "half_iterations": field(words[0], 16, 5),
        "phase": field(words[0], 31, 1),
        "tag": words[1],
        "index": field(words[2], 0, 12),
        "cycles": words[3],
    }
