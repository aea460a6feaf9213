#!/usr/bin/env python3
"""Write the jobs of a tf_rr case list and their expected results from the model."""

import argparse
import os
import random
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from tfmodel import demap, rate  # noqa: E402

STATUS = {"ok": 0, "window": 4, "harq": 5, "bus": 6, "aborted": 7, "none": 15}
FORMATS = {"cb": 0, "nat": 1, "sym": 2}
HARQ_MODES = {"none": 0, "combine": 1, "store": 2}
ACTIONS = {"none": 0, "abort": 1, "cancel": 2, "bus": 3, "drainabort": 4}

WINDOW_BASE = 0x10_0000_0000
WINDOW_SIZE = 0x100_0000
HARQ_BASE = 0x20_0000_0000
HARQ_SIZE = 0x40_0000


def read_cases(path):
    """Lines of 'name key=value ...'."""
    cases = []
    with open(path) as src:
        for number, line in enumerate(src, start=1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            options = {}
            for field in fields[1:]:
                if "=" not in field:
                    sys.exit("FAIL %s:%d: '%s' is not key=value" % (path, number, field))
                key, value = field.split("=", 1)
                options[key] = value
            cases.append((fields[0], options))
    return cases


def llrs(draw, count, saturated):
    if saturated:
        values = draw.choice([-128, -127, -126, -120, 100, 120, 126, 127], size=count)
    else:
        values = draw.integers(-128, 128, size=count)
    return values.astype(np.int64)


def prime_factors(n):
    factors, p = set(), 2
    while p * p <= n:
        while n % p == 0:
            factors.add(p)
            n //= p
        p += 1
    if n > 1:
        factors.add(n)
    return factors


def qpp_pair(K, good, pick):
    """A QPP pair that is a permutation of 0 .. K - 1 or, with good false, one that
    passes the descriptor check (f1 odd, f2 even) and is not."""
    primes = prime_factors(K)
    radical = 1
    for p in primes:
        radical *= p
    coprime = [f for f in range(1, K, 2) if all(f % p for p in primes)]
    if good:
        return pick.choice(coprime), radical * pick.randint(0, K // radical - 1)
    odd = sorted(primes - {2})
    if pick.random() < 0.5:
        return pick.choice([f for f in range(1, K, 2) if f % odd[0] == 0]), 0
    return pick.choice(coprime), pick.choice([f for f in range(2, K, 2) if f % odd[0]])


def symbols(draw, count, b):
    """I, Q and s of random symbols around the constellation of b bits per dimension."""
    reach = (1 << b) * 256 + 256
    i = draw.integers(-reach, reach, size=count)
    q = draw.integers(-reach, reach, size=count)
    scale = draw.integers(4, 400, size=count)
    raw = (i & 0xFFFF) | ((q & 0xFFFF) << 16) | (scale << 32) | (draw.integers(0, 1 << 16, size=count) << 48)
    data = np.frombuffer(raw.astype("<u8").tobytes(), dtype=np.uint8).astype(np.int64)
    return i, q, scale, data


def build_job(index, name, options, draw, pick):
    K = options.get("k", "@")
    qpp_good = options.get("qpp", "ok") == "ok"
    if K == "@":
        K = 8 * pick.randint(5, 1120)
    elif K == "@small":
        K = 8 * pick.randint(5, 64)
    else:
        K = int(K)
    while not qpp_good and len(prime_factors(K)) < 2:
        K += 8
    f1, f2 = qpp_pair(K, qpp_good, pick)
    F = options.get("f", "@")
    F = pick.choice([0, pick.randint(0, 40), pick.randint(0, K - 1)]) if F == "@" else int(F)
    fmt = options.get("format", "cb")
    harq = options.get("harq", "none")
    action = options.get("action", "none")
    saturated = options.get("sat", "0") == "1"
    perm = np.arange(32) if options.get("perm", "@") == "identity" else draw.permutation(32)

    cb = rate.CircularBuffer(K, F, perm)
    usable = int((~cb.null).sum())
    E = options.get("e", "@")
    if E == "@":
        E = pick.randint(1, usable)
    elif E.startswith("x"):
        E = max(1, int(float(E[1:]) * usable))
    elif E.startswith("u-"):
        E = usable - int(E[2:])
    else:
        E = int(E)
    b = int(options.get("mod", pick.randint(0, 4))) + 1
    correction = int(options.get("corr", pick.randint(0, 2)))
    if action == "window":
        E = max(E, 10 * b if fmt == "sym" else 33)
    if fmt == "sym" and E:
        E = max(2 * b, E - E % (2 * b))
    k0 = options.get("k0", "@")
    if k0 == "@":
        k0 = pick.randint(0, cb.Ncb - 1)
    elif k0 == "last":
        k0 = cb.Ncb - 1
    elif k0 == "beyond":
        k0 = pick.randint(cb.Ncb, (1 << 15) - 1)
    elif k0.startswith("rv"):
        # the start of redundancy version 0 to 3
        rv = int(k0[2:])
        k0 = cb.rows * (2 * -(-cb.Ncb // (8 * cb.rows)) * rv + 2)
    elif k0 == "deep":
        # 30 positions into a window of streams 1 and 2 (needs R >= 16)
        window = cb.rows * pick.randint(0, 31) + 16 * pick.randint(0, (cb.rows - 16) // 16)
        k0 = cb.KP + 2 * window + 30
    else:
        k0 = int(k0)

    queue = int(options.get("queue", index % 8))
    harq_in = None
    llr = None
    if fmt == "sym":
        i, q, scale, received = symbols(draw, E // (2 * b), b)
        llr = demap.demap(i, q, scale, b, correction).ravel()
        harq_bytes = cb.Ncb
        if harq == "combine":
            harq_in = llrs(draw, cb.Ncb, saturated)
        streams, soft = rate.recover_circular(llr, K, F, k0, perm, harq_in)
    elif fmt == "cb":
        received = llrs(draw, E, saturated)
        harq_bytes = cb.Ncb
        if harq == "combine":
            harq_in = llrs(draw, cb.Ncb, saturated)
        streams, soft = rate.recover_circular(received, K, F, k0, perm, harq_in)
    else:
        received = llrs(draw, 3 * (K + 4), saturated)
        harq_bytes = 3 * (K + 4)
        if harq == "combine":
            harq_in = llrs(draw, harq_bytes, saturated)
        streams, soft = rate.recover_natural(received, K, F, harq_in)

    # every job has its own stretch of the window and of the partition
    in_addr = WINDOW_BASE + queue * WINDOW_SIZE + 0x40000 * (index + 1)
    in_off = 0x8000 * index
    out_off = 0x200000 + 0x8000 * index
    status = "ok"
    if action in ("abort", "drainabort"):
        status = "aborted"
    elif action == "cancel":
        status = "none"
    elif action == "bus":
        status = "bus"
    elif action == "window":
        in_addr = WINDOW_BASE + queue * WINDOW_SIZE + WINDOW_SIZE - 0x20
        status = "window"
        action = "none"
    elif action == "harqread":
        in_off = HARQ_SIZE - 0x20
        status = "harq"
        action = "none"
    elif action == "harqwrite":
        out_off = HARQ_SIZE - 0x20
        status = "harq"
        action = "none"

    # Fill bound of a fold job, ceil(E / 16) plus (2 + c) W + 256, with
    # W = 32 ceil(R / 32) + 32 ceil(R / 16) windows a lap and c = 1 when it
    # combines. 0 leaves the fill time unchecked.
    bound = 0
    if options.get("bound", "0") == "1":
        W = 32 * -(-cb.rows // 32) + 32 * -(-cb.rows // 16)
        bound = -(-E // 16) + (2 + (harq == "combine")) * W + 256

    job = {
        "name": name, "bound": bound, "queue": queue, "format": FORMATS[fmt], "harq": HARQ_MODES[harq],
        "K": K, "F": F, "E": E, "k0": k0, "in_addr": in_addr, "in_off": in_off,
        "out_off": out_off, "status": STATUS[status], "action": ACTIONS[action],
        "delay": int(options.get("delay", "0")), "colperm": rate.colperm_to_registers(perm),
        "received": received, "harq_in": harq_in, "streams": streams,
        "soft": soft if harq != "none" else None, "harq_bytes": harq_bytes,
        "f1": f1, "f2": f2, "qpp_ok": int(qpp_good), "mod": b - 1, "corr": correction,
        "llr": llr, "ready": int(options.get("ready", "random") == "high"),
    }
    return job


def write_bytes(path, values):
    with open(path, "w") as out:
        for v in values:
            out.write("%02x\n" % (int(v) & 0xFF))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    draw = np.random.default_rng(args.seed)
    pick = random.Random(args.seed)
    jobs = [build_job(i, name, options, draw, pick)
            for i, (name, options) in enumerate(read_cases(args.cases))]

    with open(os.path.join(args.out, "jobs.txt"), "w") as out:
        out.write("%d\n" % len(jobs))
        for i, job in enumerate(jobs):
            out.write("%s %d %d %d %d %d %d %d %x %x %x %d %d %d %s %d %d %d %d %d %d %d %d %d\n" % (
                job["name"], job["queue"], job["format"], job["harq"], job["K"], job["F"],
                job["E"], job["k0"], job["in_addr"], job["in_off"], job["out_off"],
                job["status"], job["action"], job["delay"],
                " ".join("%08x" % w for w in job["colperm"]),
                len(job["received"]), job["harq_bytes"], job["f1"], job["f2"], job["qpp_ok"],
                job["mod"], job["corr"], job["ready"], job["bound"]))
            write_bytes(os.path.join(args.out, "job%d_in.hex" % i), job["received"])
            if job["llr"] is not None:
                write_bytes(os.path.join(args.out, "job%d_llr.hex" % i), job["llr"])
            if job["harq_in"] is not None:
                write_bytes(os.path.join(args.out, "job%d_harq.hex" % i), job["harq_in"])
            if job["soft"] is not None:
                write_bytes(os.path.join(args.out, "job%d_out.hex" % i), job["soft"])
            with open(os.path.join(args.out, "job%d_streams.hex" % i), "w") as streams:
                for k in range(job["K"] + 4):
                    d = [int(job["streams"][s, k]) & 0xFF for s in range(3)]
                    streams.write("%02x%02x%02x\n" % (d[2], d[1], d[0]))
            print("%-16s K %5d F %5d E %6d k0 %5d format %d harq %d f1 %d f2 %d" % (
                job["name"], job["K"], job["F"], job["E"], job["k0"], job["format"], job["harq"],
                job["f1"], job["f2"]))


if __name__ == "__main__":
    main()
