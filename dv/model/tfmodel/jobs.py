"""Whole jobs from a descriptor, the queue's settings and the bytes they read."""

from dataclasses import dataclass, field

import numpy as np

from . import codes, decoder, demap, rate, records


@dataclass
class QueueSettings:
    iteration_cap: int = 6
    correction: int = 2
    scale: int = 16
    crc_poly: int = 0
    crc_length: int = 0
    crc_init: int = 0
    colperm: np.ndarray = field(default_factory=rate.identity_permutation)

    @classmethod
    def from_registers(cls, decode, crc_poly, crc_length, crc_init, colperm_words):
        return cls(iteration_cap=decode & 0xF, correction=(decode >> 4) & 0x3,
                   scale=(decode >> 8) & 0x1F, crc_poly=crc_poly & 0xFFFFFF,
                   crc_length=min(crc_length & 0x1F, 24), crc_init=crc_init & 0xFFFFFF,
                   colperm=rate.colperm_from_registers(colperm_words))


@dataclass
class JobOutput:
    status: int
    half_iterations: int = 0
    output: bytes = None
    llr: bytes = None
    harq: bytes = None


def signed_bytes(data):
    return np.frombuffer(bytes(data), dtype=np.int8).astype(np.int64)


def to_bytes(values):
    return np.asarray(values, dtype=np.int64).astype(np.int8).tobytes()


def demap_input(d, data, correction):
    bits = d["mod"] + 1
    symbols = d["e"] // (2 * bits)
    i, q, s = demap.parse_symbols(bytes(data)[:8 * symbols])
    return demap.demap(i, q, s, bits, correction).ravel()


def run(words, settings, data, table=None, harq_in=None):
    """Status and written bytes of one job; input data, table and HARQ input as bytes."""
    if not records.descriptor_ok(words):
        return JobOutput(decoder.STATUS_BAD_DESCRIPTOR)
    d = records.unpack_descriptor(words)
    K = d["k"]
    filler = d["filler"]

    if d["op"] == records.OP_DEMAP:
        return JobOutput(decoder.STATUS_OK,
                         output=to_bytes(demap_input(d, data, settings.correction)))

    if d["ilv"] == 0:
        pi = codes.qpp_indices(K, d["f1"], d["f2"])
        table_entries = None
    else:
        table_entries = np.frombuffer(bytes(table)[:2 * K], dtype="<u2").astype(np.int64)
        pi = table_entries

    if d["op"] == records.OP_ENCODE:
        if not codes.is_permutation(pi, K):
            return JobOutput(decoder.STATUS_TABLE)
        bits = rate.unpack_bits(np.frombuffer(bytes(data)[:K // 8], dtype=np.uint8), K)
        coded = rate.encode_job(bits, d["code"], pi, filler, d["k0"], d["e"], settings.colperm)
        return JobOutput(decoder.STATUS_OK, output=rate.pack_bits(coded).tobytes())

    # rate recovery
    harq = None if d["harq"] != records.HARQ_COMBINE else signed_bytes(harq_in)
    if d["format"] == records.FORMAT_NATURAL:
        streams, soft = rate.recover_natural(signed_bytes(bytes(data)[:3 * (K + 4)]), K,
                                             filler, harq)
    else:
        if d["format"] == records.FORMAT_SYMBOLS:
            e = demap_input(d, data, settings.correction)
        else:
            e = signed_bytes(bytes(data)[:d["e"]])
        streams, soft = rate.recover_circular(e, K, filler, d["k0"], settings.colperm, harq)

    job = decoder.Job(code=d["code"], K=K, table=table_entries, f1=d["f1"], f2=d["f2"],
                      correction=settings.correction, scale=settings.scale,
                      cap=decoder.effective_cap(d["iter"], settings.iteration_cap),
                      et_mode=d["et"], crc_poly=settings.crc_poly,
                      crc_length=settings.crc_length, crc_init=settings.crc_init)
    result = decoder.decode(job, *[s[None, :] for s in streams])
    status = int(result.status[0])
    if status not in (decoder.STATUS_OK, decoder.STATUS_CRC_FAIL):
        return JobOutput(status)
    return JobOutput(
        status, int(result.half_iterations[0]),
        output=rate.pack_bits(result.hard[0]).tobytes(),
        llr=to_bytes(result.llr[0]) if d["export"] else None,
        harq=to_bytes(soft) if d["harq"] != records.HARQ_NONE else None)
