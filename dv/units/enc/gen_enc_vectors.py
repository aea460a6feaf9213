#!/usr/bin/env python3
"""Write tf_enc jobs, the memory they read and their expected output from the model."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from tfmodel import codes, decoder, jobs, qpp_table, rate, records  # noqa: E402

HANDLE_WIDTH = 7
DESC_WIDTH = 512
SET_COLPERM_LSB = 65

WINDOW_SPAN = 0x40_0000
BEAT = 32

# injected faults, as read by tf_enc_tb
INJECT_NONE = 0
INJECT_READ_BUS = 1
INJECT_WRITE_BUS = 2

STATUS = {name: value for value, name in enumerate(
    ("OK", "CRC_FAIL", "BAD_DESCRIPTOR", "TABLE", "WINDOW", "HARQ", "BUS", "ABORTED"))}


def beats_of(data):
    data = bytes(data) + bytes(-len(data) % BEAT)
    return [data[i:i + BEAT][::-1].hex() for i in range(0, len(data), BEAT)]


def bad_pair(K, coprime):
    """An odd f1 and even f2 below K that are not a permutation pair.

    With coprime set, f1 is coprime to K and f2 misses an odd prime factor of
    K, otherwise f1 is an odd prime factor of K.
    """
    odd = [p for p in (3, 5, 7, 11, 13) if K % p == 0]
    assert odd, "K = %d has no small odd prime factor" % K
    if coprime:
        f1 = next(f for f in range(3, K, 2) if np.gcd(f, K) == 1)
        f2 = 2
    else:
        f1, f2 = odd[0], 2 * int(codes.radical(K) // 2)
    assert not codes.is_permutation(codes.qpp_indices(K, f1, f2), K)
    return f1, f2


class Vectors:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.jobs = 0
        self.summary = []

    def job(self, K, code=0, table=False, filler=0, k0=0, E=None, laps=None, colperm=None,
            fmt=0, bad_pair=None, bad_table=None, window_cut=None, inject=INJECT_NONE,
            abort=-1, label=""):
        rng = self.rng
        queue = int(rng.integers(0, 8))
        handle = (queue << 4) | int(rng.integers(0, 16))
        base = (int(rng.integers(1, 256)) << 32) | (int(rng.integers(0, 64)) << 24)
        limit = base + WINDOW_SPAN
        cb = rate.CircularBuffer(K, filler, colperm)
        usable = int((~cb.null).sum())
        if E is None:
            E = max(1, int(laps * usable))
        assert 1 <= E < (1 << 20) and 0 <= k0 < cb.Ncb

        # information bits and interleaver
        bits = rng.integers(0, 2, K)
        info = rate.pack_bits(bits).tobytes()
        f1 = f2 = 0
        table_bytes = b""
        if table:
            pi = rng.permutation(K)
            if bad_table == "repeat":
                victim = int(rng.integers(0, K))
                pi[victim] = pi[(victim + int(rng.integers(1, K))) % K]
            elif bad_table == "range":
                pi[int(rng.integers(0, K))] = int(rng.integers(K, 65536))
            table_bytes = pi.astype("<u2").tobytes()
        elif bad_pair is not None:
            f1, f2 = bad_pair
        else:
            f1, f2 = qpp_table.pair(K)

        # addresses, each in its own part of the window
        address = {}
        offset = BEAT * int(rng.integers(0, 64))
        for name, size in (("input", len(info)), ("table", len(table_bytes)),
                           ("output", -(-E // 8))):
            address[name] = base + offset
            offset += -(-max(size, 1) // BEAT) * BEAT + BEAT * int(rng.integers(1, 8))
        if window_cut is not None:
            # the named access crosses the limit by one beat
            name = window_cut
            size = {"input": len(info), "table": len(table_bytes), "output": -(-E // 8)}[name]
            address[name] = limit - (-(-size // BEAT) * BEAT) + BEAT
            address[name] = max(address[name], base)
        assert offset <= WINDOW_SPAN

        fields = dict(op=records.OP_ENCODE, code=code, ilv=int(table), format=fmt, k=K,
                      filler=filler, e=E, k0=k0, f1=f1, f2=f2, tag=int(rng.integers(0, 1 << 32)),
                      input=address["input"], output=address["output"],
                      table=address["table"] if table else 0,
                      llr=int(rng.integers(0, 1 << 35)) & ~0x1F)
        words = records.pack_descriptor(fields)
        assert records.descriptor_ok(words), fields

        settings = jobs.QueueSettings(colperm=rate.identity_permutation() if colperm is None
                                      else np.asarray(colperm))
        out = jobs.run(words, settings, info, table=table_bytes)
        status = out.status
        output = out.output if status == STATUS["OK"] else b""
        if window_cut is not None:
            status = STATUS["WINDOW"]
        elif inject != INJECT_NONE:
            status = STATUS["BUS"]
        elif abort >= 0:
            status = STATUS["ABORTED"]

        # job word: handle, descriptor, settings with random fields beside the permutation
        desc = 0
        for n, word in enumerate(words):
            desc |= word << (32 * n)
        settings_word = int(rng.integers(0, 1 << 62)) & ((1 << SET_COLPERM_LSB) - 1)
        for j, entry in enumerate(settings.colperm):
            settings_word |= int(entry) << (SET_COLPERM_LSB + 5 * j)
        job_word = handle | (desc << HANDLE_WIDTH) | (settings_word << (HANDLE_WIDTH + DESC_WIDTH))

        inject_address = 0
        if inject == INJECT_READ_BUS:
            inject_address = address["table" if table else "input"]
        elif inject == INJECT_WRITE_BUS:
            inject_address = address["output"] + BEAT * (-(-E // 8) // BEAT // 2)

        self.lines.append("J %x %x %x %x %x %x %x %x %x %d %x" % (
            handle, base, limit, address["output"], len(output), status, K, E, inject,
            abort, inject_address))
        self.lines.append("%x" % job_word)
        for name, data in (("input", info), ("table", table_bytes)):
            if data:
                self.lines.append("P %x %x" % (address[name], len(data)))
                self.lines.extend(beats_of(data))
        self.lines.append("X %x" % len(output))
        self.lines.extend(beats_of(output))
        self.jobs += 1
        self.summary.append("%-28s K %4d code %d %s F %4d k0 %5d E %6d -> %s" % (
            label, K, code, "table" if table else "QPP  ", filler, k0, E,
            [n for n, v in STATUS.items() if v == status][0]))

    def write(self, path):
        with open(path, "w") as out:
            out.write("\n".join(self.lines) + "\n")


def random_perm(rng):
    return rng.permutation(32) if rng.random() < 0.6 else None


def suite_main(v):
    rng = v.rng
    for K in (40, 48, 1024, 6144, 8920, 8960):
        for code in (0, 1):
            for table in (False, True):
                Ncb = rate.CircularBuffer(K).Ncb
                filler = int(rng.integers(1, min(K, 200))) if rng.random() < 0.5 else 0
                k0 = int(rng.choice([0, Ncb - 1, Ncb - 1 - int(rng.integers(0, 40)),
                                     int(rng.integers(0, Ncb))]))
                laps = float(rng.choice([0.3, 0.9, 1.4, 3.3]))
                if K >= 6144:
                    laps = min(laps, 1.4)
                v.job(K, code, table, filler, k0, laps=laps, colperm=random_perm(rng),
                      fmt=int(rng.integers(0, 2)), label="K %d" % K)
    # k0 at 0 and at the last position, E below one lap and over three laps
    for K, code in ((1024, 0), (40, 1)):
        Ncb = rate.CircularBuffer(K).Ncb
        v.job(K, code, False, 0, 0, laps=0.5, label="k0 0, half a lap")
        v.job(K, code, False, 24, Ncb - 1, laps=3.2, colperm=rng.permutation(32),
              label="k0 Ncb-1, over three laps")
        v.job(K, code, True, 8, Ncb - 2, E=1, label="single bit")
        v.job(K, code, False, K - 1, int(rng.integers(0, Ncb)), laps=1.0, label="F = K - 1")


def suite_errors(v):
    rng = v.rng
    for K, coprime in ((6144, False), (6144, True), (40, True), (8960, False)):
        pair = bad_pair(K, coprime)
        assert pair is not None
        v.job(K, int(rng.integers(0, 2)), False, laps=1.0, bad_pair=pair,
              label="invalid QPP pair")
    for kind in ("repeat", "range"):
        for K in (40, 1024):
            v.job(K, int(rng.integers(0, 2)), True, laps=1.0, bad_table=kind,
                  label="table " + kind)
    for name in ("input", "table", "output"):
        v.job(1024, 0, name == "table", laps=1.5, window_cut=name, label="window " + name)
    v.job(1024, 1, False, laps=1.5, inject=INJECT_READ_BUS, label="bus error on input")
    v.job(512, 0, True, laps=1.5, inject=INJECT_READ_BUS, label="bus error on table")
    v.job(2048, 0, False, laps=2.0, inject=INJECT_WRITE_BUS, label="bus error on output")
    for delay in (0, 3, 40, 400, 2000):
        v.job(2048, int(rng.integers(0, 2)), bool(rng.integers(0, 2)), laps=2.0, abort=delay,
              label="abort after %d cycles" % delay)
    # a clean job after the errors
    v.job(1024, 1, True, laps=1.2, label="after errors")


def suite_cycles(v):
    # the cycle count of a K = 6,144 job at rate 1/3 with the read latency of the testbench
    v.job(6144, 0, False, 0, 0, E=3 * 6144 + 12, label="cycles")


SUITES = {"main": suite_main, "errors": suite_errors, "cycles": suite_cycles}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("suite", choices=sorted(SUITES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", action="store_true", help="print the jobs")
    args = parser.parse_args()
    v = Vectors(args.seed)
    SUITES[args.suite](v)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    v.write(args.out)
    if args.list:
        print("\n".join(v.summary))
    print("%s: %d jobs" % (args.out, v.jobs))


if __name__ == "__main__":
    main()
