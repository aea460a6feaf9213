#!/usr/bin/env python3
"""Vector files of both generators, read back and checked field by field."""

import os
import subprocess
import sys
import tempfile

import numpy as np

from common import Checker
import scalar_map
from tfmodel import hexio

MODEL = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def field(word, lsb, width, signed=True):
    value = (word >> lsb) & ((1 << width) - 1)
    if signed and value >= 1 << (width - 1):
        value -= 1 << width
    return value


def lines(path, digits):
    with open(path) as src:
        text = src.read().split()
    return text, all(len(t) == digits for t in text)


def vectors(path, states):
    text, ok = lines(path, 52)
    assert ok and len(text) == 8, path
    return [[field(int(t, 16), 13 * s, 13, False) for s in range(states)] for t in text]


def main():
    check = Checker("generators")
    with tempfile.TemporaryDirectory() as out:
        # plain, steered to 22 and 58, and rails with the searched spreads
        for code, name, K, mode, scale, option in ((0, "lte", 104, 2, 16, None),
                                                   (1, "ccsds", 48, 1, 13, None),
                                                   (0, "lte", 1032, 2, 11, "--corner"),
                                                   (1, "ccsds", 536, 2, 16, "--stress")):
            subprocess.run([sys.executable, os.path.join(MODEL, "gen_map_vectors.py"),
                            "--seed", "4", "--k", str(K), "--code", name, "--correction",
                            str(mode), "--scale", str(scale), "--passes", "3", "--snr-db",
                            "1.5", "--out", out] + ([option] if option else []), check=True,
                           stdout=subprocess.DEVNULL)
            with open(os.path.join(out, "stats.txt")) as src:
                stats = {tuple(line.split()[:-1]): int(line.split()[-1]) for line in src}
            if option == "--corner":
                check.expect(all(stats[("hits", d, level, x)] > 0 for d in ("alpha", "beta")
                                 for level in "12" for x in ("22", "58")),
                             "corner vectors reach 22 and 58 at both levels")
            if option == "--stress":
                check.expect(max(stats[("spread", "alpha")], stats[("spread", "beta")])
                             >= stats[("search", "known")] > 2000, "stress vectors spread")
            with open(os.path.join(out, "config.txt")) as src:
                check.expect(src.read().split() == [str(K), str(code), str(mode), str(scale),
                                                    "3"], "config.txt")
            text, ok = lines(os.path.join(out, "tail.hex"), 4)
            check.expect(ok and len(text) == 4, "tail.hex shape")
            tail = [int(t, 16) for t in text]
            ls = [field(w, 0, 8) for w in tail]
            lp = [field(w, 8, 8) for w in tail]
            ref_tail = scalar_map.tail(code, ls, lp)
            text, ok = lines(os.path.join(out, "tail_beta.hex"), 52)
            word = int(text[0], 16)
            check.expect(ok and [field(word, 13 * s, 13, False) for s in range(len(ref_tail))]
                         == ref_tail, "tail_beta.hex against the plain tail")
            stored = None
            M = K // 8
            for p in range(3):
                alpha_in = vectors(os.path.join(out, "pass%d_alpha_in.hex" % p), len(ref_tail))
                beta_in = vectors(os.path.join(out, "pass%d_beta_in.hex" % p), len(ref_tail))
                check.expect(beta_in[7] == ref_tail, "unit 7 beta_in is the tail")
                if stored is not None:
                    check.expect(all(alpha_in[u] == stored["alpha"][u * M]
                                     for u in range(1, 8)), "pass %d alpha_in" % p)
                    check.expect(all(beta_in[u] == stored["beta"][(u + 1) * M]
                                     for u in range(7)), "pass %d beta_in" % p)
                text, ok = lines(os.path.join(out, "pass%d_in.hex" % p), 7)
                check.expect(ok and len(text) == K, "pass%d_in.hex shape" % p)
                words = [int(t, 16) for t in text]
                Ls = [field(w, 0, 8) for w in words]
                Lp = [field(w, 8, 8) for w in words]
                La = [field(w, 16, 9) for w in words]
                ext, llr, hard, stored = scalar_map.half_iteration(
                    code, mode, scale, Ls, Lp, La, ref_tail, stored)
                text, ok = lines(os.path.join(out, "pass%d_out.hex" % p), 5)
                check.expect(ok and len(text) == K, "pass%d_out.hex shape" % p)
                words = [int(t, 16) for t in text]
                got = ([field(w, 0, 9) for w in words], [field(w, 9, 8) for w in words],
                       [field(w, 17, 1, False) for w in words])
                check.expect(got == (ext, llr, hard), "%s pass %d outputs" % (name, p))

        # an engine job read back
        subprocess.run([sys.executable, os.path.join(MODEL, "gen_eng_vectors.py"),
                        "--seed", "2", "--k", "200", "--et", "1", "--crc-length", "16",
                        "--snr-db", "2.0", "--out", out], check=True)
        settings = dict(line.split() for line in open(os.path.join(out, "job.txt")))
        expect = dict(line.split() for line in open(os.path.join(out, "expect.txt")))
        h = int(expect["half_iterations"], 16)
        check.expect(int(settings["k"], 16) == 200 and int(expect["status"], 16) in (0, 1),
                     "job files")
        check.expect(all(os.path.exists(os.path.join(out, "ext%d.hex" % i))
                         for i in range(1, h + 1)), "extrinsic files up to h")
        streams = hexio.read_words(os.path.join(out, "streams.hex"))
        check.expect(len(streams) == 204, "streams.hex length")
        result = hexio.read_words(os.path.join(out, "result.hex"))
        hard = np.array([(w >> 8) & 1 for w in result])
        check.expect(len(result) == 200 and hard.size == 200, "result.hex length")
    check.finish()


if __name__ == "__main__":
    main()
