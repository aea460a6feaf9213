#!/usr/bin/env python3
"""Write the decode jobs of one top-level test, with their expected results from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from tfmodel import channel, codes, crc, jobs, rate, records  # noqa: E402

# Queue layout, as programmed by tf_tb_host
SPAN = 0x0100_0000
DATA_OFFSET = 0x10_0000
BEAT = 32

# Job flags, read by tf_tb_tests
FLAG_ABORT_OK = 0x1
FLAG_NO_OUTPUT = 0x2
FLAG_BUS_INPUT = 0x4
FLAG_BUS_HARQ = 0x8
FLAG_RESET_LOAD = 0x10
FLAG_RESET_DECODE = 0x20
FLAG_RESET_OUTPUT = 0x40
FLAG_BEFORE_RST = 0x80
FLAG_LATENCY = 0x100
FLAG_BUS_EXPORT = 0x400
FLAG_DECERR = 0x800
FLAG_RESET_EXPORT = 0x1000
# beat of the LLR area that FLAG_BUS_EXPORT and FLAG_RESET_EXPORT act on
FLAG_BEAT_SHIFT = 16

CRC_POLYS = {24: 0x864CFB, 16: 0x1021, 8: 0x9B}


def window_base(queue):
    return ((queue + 1) << 32) | 0x0100_0000


def harq_base(queue):
    return ((queue + 1) << 32) | 0x4000_0000


def beats_of(data):
    data = bytes(data)
    data += bytes(-len(data) % BEAT)
    return [data[i:i + BEAT][::-1].hex() for i in range(0, len(data), BEAT)]


class Queue:
    def __init__(self, number, decode=0x1026, sched=0x801, crc_length=0, crc_init=0,
                 colperm=None, window_limit=None, harq_limit=None, crc_poly=None):
        self.number = number
        self.decode = decode
        self.sched = sched
        self.crc_length = crc_length
        # a length above 24 acts as 24, so it takes the 24-bit polynomial
        acting = min(crc_length & 0x1F, 24)
        self.crc_poly = CRC_POLYS.get(acting, ((1 << acting) - 1) & 0x5D6DCB | 1) \
            if acting else 0
        if crc_poly is not None:
            self.crc_poly = crc_poly
        self.crc_init = crc_init
        self.colperm = rate.identity_permutation() if colperm is None else colperm
        self.window_limit = window_limit or window_base(number) + SPAN
        self.harq_limit = harq_limit or harq_base(number) + SPAN
        self.next_data = window_base(number) + DATA_OFFSET
        self.next_harq = 0x1000
        self.settings = jobs.QueueSettings.from_registers(
            decode, self.crc_poly, crc_length, crc_init, rate.colperm_to_registers(self.colperm))

    def line(self):
        words = [self.number, window_base(self.number), self.window_limit,
                 harq_base(self.number), self.harq_limit, self.sched, self.decode,
                 self.crc_poly, self.crc_length, self.crc_init]
        words += rate.colperm_to_registers(self.colperm)
        return "Q " + " ".join("%x" % w for w in words)

    def data(self, size, align=BEAT):
        address = -(-self.next_data // align) * align
        self.next_data = address + size + BEAT * int(np.random.default_rng(address).integers(0, 4))
        assert self.next_data <= window_base(self.number) + SPAN
        return address

    def harq(self, size):
        offset = self.next_harq
        self.next_harq = -(-(offset + size + BEAT) // BEAT) * BEAT
        assert self.next_harq < SPAN
        return offset


class JobFile:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.queues = {}
        self.lines = []
        self.results = 0
        self.tag = 0

    def queue(self, number, **kwargs):
        q = Queue(number, **kwargs)
        self.queues[number] = q
        return q

    def preload(self, address, data):
        self.lines.append("P %x %x" % (address, len(data)))
        self.lines.extend(beats_of(data))

    def result(self, status, half=0, hard=b"", llr=b"", harq=b""):
        number = self.results
        self.results += 1
        self.lines.append("R %x %x %x %x %x %x" % (number, status, half, len(hard), len(llr),
                                                    len(harq)))
        for data in (hard, llr, harq):
            self.lines.extend(beats_of(data))
        return number

    def post(self, queue, result, words, flags=0):
        self.lines.append("J %x %x %x " % (queue, result, flags) +
                          " ".join("%x" % w for w in words))

    def wait(self, queue):
        self.lines.append("W %x" % queue)

    def write(self, path):
        with open(path, "w") as out:
            for q in sorted(self.queues.values(), key=lambda q: q.number):
                out.write(q.line() + "\n")
            out.write("\n".join(self.lines) + "\n")


class Job:
    """One decode job: a codeword through the channel, its descriptor fields and input bytes."""

    def __init__(self, jf, queue, K, code=0, fmt=0, E=None, k0=0, filler=0, snr=1.5,
                 harq=0, export=1, et=0, iterations=0, f1=None, f2=None, minus128=0,
                 bits=None, table=None):
        rng = jf.rng
        self.jf = jf
        self.queue = queue
        q = jf.queues[queue]
        self.K = K
        cb = rate.CircularBuffer(K, filler, q.colperm)
        self.Ncb = cb.Ncb
        good = codes.find_qpp(K) if K not in (40, 1024, 6144) else \
            {40: (3, 10), 1024: (31, 64), 6144: (263, 480)}[K]
        if f1 is None:
            f1, f2 = good
        # a pair that does not permute is sent with the good one, to be refused
        pi = codes.qpp_indices(K, f1, f2)
        if not codes.is_permutation(pi, K):
            pi = codes.qpp_indices(K, *good)
        self.table = None
        if table is not None:
            pi = table
            f1 = f2 = 0

        # information bits, filler zeros, CRC of the queue
        if bits is None:
            L = q.settings.crc_length
            data = rng.integers(0, 2, K - L)
            data[:filler] = 0
            bits = crc.attach(data, q.crc_poly, L, q.crc_init) if L else data
        self.bits = bits

        # channel
        if fmt == records.FORMAT_CIRCULAR:
            E = E or 3 * K + 12
            sent = rate.encode_job(bits, code, pi, filler, k0, E, q.colperm)
            llr = channel.quantize(channel.bpsk_llr(sent, snr, rng, rate=K / E))
        else:
            streams = np.stack(codes.turbo_encode(bits, code, pi))
            llr = channel.quantize(channel.bpsk_llr(streams, snr, rng, rate=K / (3 * K + 12)))
            llr = llr.T.ravel()
            E, k0 = 0, 0
        if minus128:
            llr[rng.integers(0, llr.size, minus128)] = -128
        self.input = jobs.to_bytes(llr)

        self.fields = dict(op=0, code=code, ilv=int(table is not None), format=fmt, harq=harq, export=export, et=et,
                           iter=iterations, k=K, filler=filler, e=E, k0=k0, f1=f1, f2=f2)
        self.harq_size = self.Ncb if fmt == records.FORMAT_CIRCULAR else 3 * (K + 4)
        self.out = None

    def place(self, harq_in_offset=None):
        """Place the input in the queue's window and preload its bytes."""
        q = self.jf.queues[self.queue]
        f = dict(self.fields)
        f["input"] = q.data(len(self.input), 4096 if len(self.input) > 2048 else BEAT)
        self.jf.preload(f["input"], self.input)
        return f

    def outputs(self, f):
        q = self.jf.queues[self.queue]
        f["output"] = q.data(self.K // 8)
        f["llr"] = q.data(self.K)
        if f["harq"] != records.HARQ_NONE:
            f["harq_out"] = q.harq(self.harq_size)
        return f

    def expect(self, f, harq_in=None, again=False):
        """Descriptor words and model output. With again set, the last output is
        reused for a repeat posting."""
        q = self.jf.queues[self.queue]
        self.jf.tag += 1
        f["tag"] = self.jf.tag
        words = records.pack_descriptor(f)
        assert records.descriptor_ok(words)
        if not (again and self.out is not None):
            self.out = jobs.run(words, q.settings, self.input, harq_in=harq_in,
                                table=self.table)
        return words, self.out


def post_job(jf, job, flags=0, harq_source=None, status=None, **overrides):
    """Place, model and post a job, and return the model output and descriptor fields."""
    f = job.outputs(job.place())
    harq_in = None
    if f["harq"] == records.HARQ_COMBINE:
        q = jf.queues[job.queue]
        if harq_source is None:
            harq_in = jobs.to_bytes(jf.rng.integers(-128, 128, job.harq_size))
            f["harq_in"] = q.harq(job.harq_size)
            jf.preload(harq_base(job.queue) + f["harq_in"], harq_in)
        else:
            harq_in, f["harq_in"] = harq_source
    f.update(overrides)
    words, out = job.expect(f, harq_in)
    if status is None:
        number = jf.result(out.status, out.half_iterations, out.output or b"", out.llr or b"",
                           out.harq or b"")
    else:
        number = jf.result(status)
    jf.post(job.queue, number, words, flags)
    return out, f


def random_k(rng, low=40, high=1024):
    return 8 * int(rng.integers(low // 8, high // 8 + 1))


def random_job(jf, queue, k_low=40, k_high=1024, large=0.0, K=None, export=None):
    rng = jf.rng
    if K is None:
        K = random_k(rng, 1032, 2048) if rng.random() < large else random_k(rng, k_low, k_high)
    q = jf.queues[queue]
    fmt = int(rng.random() < 0.35)
    code = int(rng.integers(0, 2))
    filler = 0
    if fmt == 0 and q.crc_length == 0 and rng.random() < 0.2:
        filler = 8 * int(rng.integers(0, K // 32 + 1))
    cb_nonnull = int((~rate.CircularBuffer(K, filler, q.colperm).null).sum())
    E = int(rng.integers(K + 12, int(2.2 * cb_nonnull)))
    k0 = int(rng.integers(0, rate.CircularBuffer(K).Ncb))
    harq = int(rng.choice([0, 0, 0, 1, 2]))
    job = Job(jf, queue, K, code=code, fmt=fmt, E=E, k0=k0, filler=filler,
              snr=float(rng.uniform(-0.5, 3.0)), harq=harq,
              export=int(rng.integers(0, 2)) if export is None else export,
              et=int(rng.integers(0, 4)), iterations=int(rng.choice([0, 0, 1, 2, 3, 5])),
              minus128=int(rng.integers(0, 3)))
    return post_job(jf, job)


def random_queue(jf, number, **kwargs):
    rng = jf.rng
    cap = int(rng.integers(1, 7))
    decode = cap | (int(rng.integers(0, 4)) << 4) | (int(rng.integers(8, 25)) << 8)
    crc_length = int(rng.choice([0, 8, 16, 24]))
    colperm = rng.permutation(32) if rng.random() < 0.5 else None
    sched = int(rng.integers(1, 9)) | (int(rng.integers(1, 9)) << 8)
    return jf.queue(number, decode=kwargs.pop("decode", decode), sched=kwargs.pop("sched", sched),
                    crc_length=crc_length, crc_init=int(rng.integers(0, 1 << 24)) if crc_length
                    and rng.random() < 0.5 else 0, colperm=colperm, **kwargs)


# Profiles
def profile_basic(jf, args):
    jf.queue(0, decode=0x1024)
    post_job(jf, Job(jf, 0, 1024, snr=1.5, export=1))


def profile_random(jf, args):
    for q in range(4):
        random_queue(jf, q)
    for _ in range(args.jobs):
        random_job(jf, int(jf.rng.integers(0, 4)), large=0.1)


def profile_export_random(jf, args):
    """Random jobs that all export their LLRs. K = 40, sizes whose sub-blocks are
    shorter than a beat or end inside one, and paced QPP sizes come first, the
    rest are drawn up to 2,048."""
    for q in range(4):
        random_queue(jf, q)
    fixed = [40, 40, 48, 56, 104, 264, 1000, 1032, 2040, 2056]
    for n in range(args.jobs):
        queue = int(jf.rng.integers(0, 4))
        K = fixed[n] if n < len(fixed) else None
        random_job(jf, queue, k_high=2048, K=K, export=1)


def profile_harq(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1123, crc_length=24, colperm=jf.rng.permutation(32))
    for queue, K, code, fmt, E, k0s in ((0, 1024, 0, 0, 6168, (0, 1600)),
                                         (1, 512, 1, 0, 1200, (100, 700)),
                                         (0, 256, 1, 1, 0, (0, 0))):
        bits = None
        harq_source = None
        for step, k0 in enumerate(k0s):
            job = Job(jf, queue, K, code=code, fmt=fmt, E=E, k0=k0, snr=-1.0, bits=bits,
                      harq=records.HARQ_STORE if step == 0 else records.HARQ_COMBINE,
                      et=1 if queue == 1 else 0)
            bits = job.bits
            out, f = post_job(jf, job, harq_source=harq_source)
            harq_source = (out.harq, f["harq_out"])
            jf.wait(queue)


def profile_window(jf, args):
    base = window_base(0)
    jf.queue(0, decode=0x1022, window_limit=base + 0x20_0000,
             harq_limit=harq_base(0) + 0x10_000)
    jf.queue(1, decode=0x1022)
    q = jf.queues[0]
    limit = q.window_limit
    K = 512
    # hard decisions, LLR export and input each crossing the limit
    post_job(jf, Job(jf, 0, K), status=records_status("WINDOW"), output=limit - 32)
    post_job(jf, Job(jf, 0, K), status=records_status("WINDOW"), llr=limit - 256)
    job = Job(jf, 0, K)
    f = job.outputs(dict(job.fields))
    f["input"] = limit - 64
    words, _ = job.expect(f)
    jf.post(0, jf.result(records_status("WINDOW")), words, 0)
    # HARQ output and HARQ input leaving the partition
    post_job(jf, Job(jf, 0, K, harq=records.HARQ_STORE), status=records_status("HARQ"),
             harq_out=0x10_000 - 0x200)
    post_job(jf, Job(jf, 0, K, harq=records.HARQ_COMBINE), status=records_status("HARQ"),
             harq_in=0x10_000 - 0x200)
    # normal jobs beside and after them
    post_job(jf, Job(jf, 1, 1024, harq=records.HARQ_STORE))
    jf.wait(0)
    post_job(jf, Job(jf, 0, K, harq=records.HARQ_STORE))


def records_status(name):
    return ["OK", "CRC_FAIL", "BAD_DESCRIPTOR", "TABLE", "WINDOW", "HARQ", "BUS",
            "ABORTED"].index(name)


def profile_bus_error(jf, args):
    jf.queue(0, decode=0x1022)
    jf.queue(1, decode=0x1022)
    post_job(jf, Job(jf, 0, 1024, E=3 * 1024 + 12), status=records_status("BUS"),
             flags=FLAG_BUS_INPUT)
    post_job(jf, Job(jf, 1, 1024))
    jf.wait(0)
    post_job(jf, Job(jf, 0, 512, harq=records.HARQ_COMBINE), status=records_status("BUS"),
             flags=FLAG_BUS_HARQ)
    jf.wait(0)
    post_job(jf, Job(jf, 0, 1024, harq=records.HARQ_STORE))


def profile_abort(jf, args):
    jf.queue(0, decode=0x1026)
    for q in (1, 2):
        random_queue(jf, q, sched=0x101)
    for flag in (FLAG_RESET_LOAD, FLAG_RESET_DECODE, FLAG_RESET_OUTPUT):
        harq = records.HARQ_STORE if flag == FLAG_RESET_LOAD else records.HARQ_NONE
        post_job(jf, Job(jf, 0, 6144, E=3 * 6144 + 12, snr=1.0, harq=harq, export=1),
                 flags=flag | FLAG_ABORT_OK)
        jf.wait(0)
    post_job(jf, Job(jf, 0, 1024, snr=1.0))
    for _ in range(args.jobs):
        random_job(jf, int(jf.rng.integers(1, 3)))


def profile_global_reset(jf, args):
    for q in range(3):
        random_queue(jf, q)
    for _ in range(12):
        queue = int(jf.rng.integers(0, 3))
        job = Job(jf, queue, random_k(jf.rng, 512, 2048), snr=1.0)
        post_job(jf, job, flags=FLAG_BEFORE_RST)
    jf.queue(5, decode=0x1024)
    post_job(jf, Job(jf, 5, 1024, snr=1.0, harq=records.HARQ_STORE))
    post_job(jf, Job(jf, 5, 256, code=1, fmt=1, snr=1.0))


def bad_pair(K):
    for f1 in range(3, K, 2):
        if np.gcd(f1, K) == 1:
            continue
        for f2 in range(0, K, 2):
            if not codes.is_permutation(codes.qpp_indices(K, f1, f2), K):
                return f1, f2
    raise ValueError("no bad pair")


def profile_bad_qpp(jf, args):
    jf.queue(0, decode=0x1023)
    for K, code, harq in ((6144, 0, records.HARQ_STORE), (1056, 1, records.HARQ_NONE)):
        f1, f2 = (3, 0) if K == 6144 else bad_pair(K)
        assert not codes.is_permutation(codes.qpp_indices(K, f1, f2), K)
        out, _ = post_job(jf, Job(jf, 0, K, code=code, harq=harq, f1=f1, f2=f2),
                          flags=FLAG_NO_OUTPUT)
        assert out.status == records_status("TABLE")
    post_job(jf, Job(jf, 0, 1024))


def profile_table(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1023, crc_length=16)
    rng = jf.rng
    for queue, K, code in ((0, 1024, 0), (1, 512, 1), (0, 40, 1)):
        pi = rng.permutation(K)
        table = pi.astype("<u2").tobytes()
        job = Job(jf, queue, K, code=code, table=pi)
        job.table = table
        address = jf.queues[queue].data(len(table))
        jf.preload(address, table)
        post_job(jf, job, table=address)
        again = Job(jf, queue, K, code=code, table=pi, et=2)
        again.table = table
        post_job(jf, again, table=address, reuse=1)
    # a repeated entry and an entry of K or more
    for K, error in ((1024, "repeat"), (512, "range")):
        pi = rng.permutation(K)
        job = Job(jf, 0, K, table=pi)
        bad = pi.copy()
        victim = int(rng.integers(0, K))
        bad[victim] = bad[(victim + 1) % K] if error == "repeat" else K + int(rng.integers(0, 100))
        job.table = bad.astype("<u2").tobytes()
        address = jf.queues[0].data(len(job.table))
        jf.preload(address, job.table)
        out, _ = post_job(jf, job, flags=FLAG_NO_OUTPUT, table=address)
        assert out.status == records_status("TABLE")
    post_job(jf, Job(jf, 0, 1024))


def profile_bad_table(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1023, crc_length=16)
    rng = jf.rng
    # Tables that are not permutations, with HARQ output streamed from the
    # fill (K = 6,144), written in one natural-order request (K = 1,024) or
    # from an extra lap (K = 512, E past the non-null positions), among good
    # table jobs with HARQ output.
    for queue, K, code, fmt, E, harq, error in (
            (0, 6144, 0, 0, None, records.HARQ_STORE, "repeat"),
            (1, 1024, 1, 1, None, records.HARQ_COMBINE, "range"),
            (1, 512, 0, 0, None, records.HARQ_COMBINE, None),
            (0, 512, 1, 0, 3000, records.HARQ_STORE, "repeat"),
            (0, 2048, 0, 0, None, records.HARQ_STORE, None)):
        pi = rng.permutation(K)
        job = Job(jf, queue, K, code=code, fmt=fmt, E=E, harq=harq, table=pi)
        table = pi.copy()
        if error is not None:
            victim = int(rng.integers(0, K))
            table[victim] = table[(victim + 1) % K] if error == "repeat" else K + int(rng.integers(0, 100))
        job.table = table.astype("<u2").tobytes()
        address = jf.queues[queue].data(len(job.table))
        jf.preload(address, job.table)
        out, _ = post_job(jf, job, flags=FLAG_NO_OUTPUT if error else 0, table=address)
        assert (out.status == records_status("TABLE")) == (error is not None)
    post_job(jf, Job(jf, 0, 1024, harq=records.HARQ_STORE))


def profile_throughput(jf, args):
    harq = records.HARQ_COMBINE if args.harq_combine else records.HARQ_NONE
    for q in range(4):
        jf.queue(q, decode=0x1026)
    for q in range(4):
        job = Job(jf, q, 6144, E=3 * 6144 + 12, snr=1.0, export=int(args.export_llr), harq=harq)
        f = job.place()
        harq_in = None
        if harq == records.HARQ_COMBINE:
            harq_in = jobs.to_bytes(jf.rng.integers(-128, 128, job.harq_size))
            f["harq_in"] = jf.queues[q].harq(job.harq_size)
            jf.preload(harq_base(q) + f["harq_in"], harq_in)
        for _ in range(args.jobs // 4):
            g = job.outputs(dict(f))
            words, out = job.expect(g, harq_in, again=True)
            assert out.half_iterations == 12
            jf.post(q, jf.result(out.status, out.half_iterations, out.output, out.llr or b"",
                                 out.harq or b""), words, 0)


def qpp_pairs(rng, K, count):
    """Distinct QPP pairs of K that permute, drawn at random."""
    step = codes.radical(K)
    if step % 2:
        step *= 2
    pairs = []
    while len(pairs) < count:
        f1 = 2 * int(rng.integers(1, K // 2)) + 1
        f2 = step * int(rng.integers(1, -(-K // step)))
        if f2 >= K or np.gcd(f1, K) != 1 or (f1, f2) in pairs:
            continue
        if codes.is_permutation(codes.qpp_indices(K, f1, f2), K):
            pairs.append((f1, f2))
    return pairs


def profile_pair_change(jf, args):
    """The throughput jobs with a QPP pair of their own, so that every job on an
    engine needs a new position table."""
    for q in range(4):
        jf.queue(q, decode=0x1026)
    K = 6144
    for n, (f1, f2) in enumerate(qpp_pairs(jf.rng, K, args.jobs)):
        job = Job(jf, n % 4, K, E=3 * K + 12, snr=1.0, export=0, f1=f1, f2=f2)
        out, _ = post_job(jf, job)
        assert out.half_iterations == 12


def profile_latency(jf, args):
    jf.queue(0, decode=0x1026, sched=0x10801)
    for q in range(1, 8):
        jf.queue(q, decode=0x1026)
        job = Job(jf, q, 6144, snr=1.0, export=0)
        f = job.place()
        for _ in range(args.jobs):
            words, out = job.expect(job.outputs(dict(f)), again=True)
            jf.post(q, jf.result(out.status, out.half_iterations, out.output), words, 0)
    for _ in range(args.samples):
        post_job(jf, Job(jf, 0, 1024, snr=1.0), flags=FLAG_LATENCY)
        jf.wait(0)


def profile_fairness(jf, args):
    weights = [1, 1, 2, 2, 4, 4, 8, 8]
    export = [int(w in args.export_weights) for w in weights]
    for q, weight in enumerate(weights):
        jf.queue(q, decode=0x1020 | args.cap, sched=0x800 | weight)
    templates = {q: [] for q in range(8)}
    for q in range(8):
        for _ in range(args.templates):
            job = Job(jf, q, random_k(jf.rng, 256, 2048), code=int(jf.rng.integers(0, 2)),
                      snr=2.0, export=export[q])
            templates[q].append((job, job.place()))
    for q, weight in enumerate(weights):
        for _ in range(int(args.jobs * weight / sum(weights) * 2) + 16):
            job, f = templates[q][int(jf.rng.integers(0, len(templates[q])))]
            words, out = job.expect(job.outputs(dict(f)), again=True)
            jf.post(q, jf.result(out.status, out.half_iterations, out.output, out.llr or b""),
                    words, FLAG_ABORT_OK)


def profile_failing_tenant(jf, args):
    """Queue 0 of weight 1 beside queue 1 of weight 8, both with K = 512 jobs
    that decode for 12 half-iterations. With --outside-window the hard
    decisions of queue 0 start at its window limit, so each of its jobs
    decodes in full and then ends WINDOW at its first output write."""
    jf.queue(0, decode=0x1026, sched=0x801)
    jf.queue(1, decode=0x1026, sched=0x808)
    for q in range(2):
        job = Job(jf, q, 512, fmt=records.FORMAT_NATURAL, snr=2.0, export=0, et=0)
        f = job.place()
        for _ in range(args.jobs):
            g = job.outputs(dict(f))
            status = None
            if q == 0 and args.outside_window:
                g["output"] = jf.queues[q].window_limit
                status = records_status("WINDOW")
            words, out = job.expect(g, again=True)
            assert out.half_iterations == 12
            if status is None:
                number = jf.result(out.status, out.half_iterations, out.output)
            else:
                number = jf.result(status)
            jf.post(q, number, words, FLAG_ABORT_OK)


def profile_heavy_load(jf, args):
    """Queue 0 posts K = 40 jobs with E = 2^20 - 1 from the circular buffer,
    whose fill holds the load path for many laps, beside queues 1 to 7 with
    the weights of the fairness runs and jobs of K = 256 to 1,024."""
    weights = [1, 1, 2, 2, 4, 4, 8, 8]
    jf.queue(0, decode=0x1026, sched=0x801)
    heavy = Job(jf, 0, 40, E=(1 << 20) - 1, snr=2.0, export=0)
    f = heavy.place()
    for _ in range(args.heavy_jobs):
        words, out = heavy.expect(heavy.outputs(dict(f)), again=True)
        jf.post(0, jf.result(out.status, out.half_iterations, out.output), words, FLAG_ABORT_OK)
    for q in range(1, 8):
        jf.queue(q, decode=0x1026, sched=0x800 | weights[q])
        templates = []
        for _ in range(args.templates):
            job = Job(jf, q, random_k(jf.rng, 256, 1024), code=int(jf.rng.integers(0, 2)),
                      snr=2.0, export=0)
            templates.append((job, job.place()))
        for _ in range(int(args.jobs * weights[q] / sum(weights[1:]) * 2) + 16):
            job, f = templates[int(jf.rng.integers(0, len(templates)))]
            words, out = job.expect(job.outputs(dict(f)), again=True)
            jf.post(q, jf.result(out.status, out.half_iterations, out.output), words,
                    FLAG_ABORT_OK)


def profile_drr_zero(jf, args):
    """Two K = 40 jobs on each of two queues, with the weights given by --weights."""
    for q, weight in enumerate(args.weights):
        jf.queue(q, decode=0x1021, sched=0x800 | weight)
    for q in range(len(args.weights)):
        for _ in range(args.jobs):
            post_job(jf, Job(jf, q, 40, fmt=records.FORMAT_NATURAL, snr=2.0, export=0))


# Encode and demap jobs
FLAG_RESET_UNIT = 0x200

# QPP pair carried by demap jobs, whose K must pass the descriptor check
DEMAP_K = 40
DEMAP_PAIR = (3, 10)


def info_and_table(jf, K, table, bad_table=None):
    rng = jf.rng
    bits = rng.integers(0, 2, K)
    table_bytes = b""
    if table:
        pi = rng.permutation(K)
        if bad_table == "repeat":
            victim = int(rng.integers(0, K))
            pi[victim] = pi[(victim + 1) % K]
        elif bad_table == "range":
            pi[int(rng.integers(0, K))] = K + int(rng.integers(0, 1000))
        table_bytes = pi.astype("<u2").tobytes()
    return bits, table_bytes


def post_encode(jf, queue, K, code=0, table=False, filler=0, k0=0, E=None, flags=0, status=None,
                pair=None, bad_table=None, fmt=0, **overrides):
    """Post an encode job and return the model output, descriptor fields and bits."""
    q = jf.queues[queue]
    bits, table_bytes = info_and_table(jf, K, table, bad_table)
    info = rate.pack_bits(bits).tobytes()
    f1, f2 = (0, 0) if table else (pair or (codes.find_qpp(K) if K not in (40, 1024, 6144) else
                                             {40: (3, 10), 1024: (31, 64), 6144: (263, 480)}[K]))
    E = E or 3 * K + 12
    f = dict(op=records.OP_ENCODE, code=code, ilv=int(table), format=fmt, k=K, filler=filler,
             e=E, k0=k0, f1=f1, f2=f2)
    f["input"] = q.data(len(info))
    jf.preload(f["input"], info)
    if table:
        f["table"] = q.data(len(table_bytes))
        jf.preload(f["table"], table_bytes)
    f["output"] = q.data(-(-E // 8))
    f["llr"] = q.data(K)
    f.update(overrides)
    jf.tag += 1
    f["tag"] = jf.tag
    words = records.pack_descriptor(f)
    assert records.descriptor_ok(words), f
    out = jobs.run(words, q.settings, info, table=table_bytes)
    jf.last_table = table_bytes
    number = jf.result(out.status, 0, out.output or b"") if status is None else jf.result(status)
    jf.post(queue, number, words, flags)
    return out, f, bits


def inverse_gray(g):
    j = g
    shift = g >> 1
    while shift:
        j ^= shift
        shift >>= 1
    return j


def qam_symbols(rng, coded, b, snr, scale_jitter=0.0):
    """I/Q symbols carrying the bits, label bit b - 1 first, I bits before Q bits."""
    coded = np.asarray(coded, dtype=np.int64).reshape(-1, 2, b)
    labels = (coded << np.arange(b - 1, -1, -1)).sum(axis=2)
    j = np.vectorize(inverse_gray)(labels)
    levels = 2 * j - ((1 << b) - 1)
    sigma = np.sqrt(((1 << (2 * b)) - 1) / 3.0 / 10 ** (snr / 10.0))
    r = np.clip(np.rint((levels + rng.normal(0, sigma, levels.shape)) * 256), -32768, 32767)
    s = np.full(len(levels), 1.0 / (2 * sigma * sigma)) * 2.0 ** rng.uniform(-scale_jitter,
                                                                             scale_jitter,
                                                                             len(levels))
    s = np.clip(np.rint(s * 256), 0, 0xFFFF).astype(np.int64)
    return pack_symbols(r[:, 0].astype(np.int64), r[:, 1].astype(np.int64), s, rng)


def pack_symbols(i, q, s, rng):
    raw = ((np.asarray(i) & 0xFFFF) | ((np.asarray(q) & 0xFFFF) << 16)
           | ((np.asarray(s) & 0xFFFF) << 32) | (rng.integers(0, 1 << 16, len(i)) << 48))
    return raw.astype("<u8").tobytes()


def random_symbols(rng, count, b):
    """Symbols near the levels with random scales, some of them over the whole range."""
    top = (1 << b) - 1
    level = rng.integers(0, 1 << b, (2, count)) * 2 - top
    r = np.clip(np.rint((level + rng.normal(0, rng.uniform(0.1, 1.0), (2, count))) * 256),
                -32768, 32767).astype(np.int64)
    s = np.rint(2.0 ** rng.uniform(-4, 4, count) * 256).astype(np.int64)
    wild = rng.random(count) < 0.05
    r[:, wild] = rng.integers(-32768, 32768, (2, int(wild.sum())))
    s[wild] = rng.integers(0, 1 << 16, int(wild.sum()))
    return pack_symbols(r[0], r[1], s, rng)


def post_demap(jf, queue, b, count=None, data=None, flags=0, status=None, **overrides):
    """A demap job of count symbols (or the given symbol bytes) and its expected LLRs."""
    q = jf.queues[queue]
    if data is None:
        data = random_symbols(jf.rng, count, b)
    count = len(data) // 8
    E = 2 * b * count
    f = dict(op=records.OP_DEMAP, format=records.FORMAT_SYMBOLS, mod=b - 1, k=DEMAP_K,
             f1=DEMAP_PAIR[0], f2=DEMAP_PAIR[1], e=E)
    f["input"] = q.data(len(data), 4096 if len(data) > 2048 else BEAT)
    jf.preload(f["input"], data)
    f["output"] = q.data(E)
    f["llr"] = q.data(DEMAP_K)
    f.update(overrides)
    jf.tag += 1
    f["tag"] = jf.tag
    words = records.pack_descriptor(f)
    assert records.descriptor_ok(words), f
    out = jobs.run(words, q.settings, data)
    number = jf.result(out.status, 0, out.output) if status is None else jf.result(status)
    jf.post(queue, number, words, flags)
    return out, f


class SymbolJob(Job):
    """A decode job with I/Q symbol input (format 2)."""

    def __init__(self, jf, queue, K, b, code=0, E=None, k0=0, filler=0, snr=12.0, harq=0,
                 export=1, et=0, bits=None):
        rng = jf.rng
        self.jf = jf
        self.queue = queue
        q = jf.queues[queue]
        self.K = K
        cb = rate.CircularBuffer(K, filler, q.colperm)
        self.Ncb = cb.Ncb
        f1, f2 = codes.find_qpp(K) if K not in (40, 1024, 6144) else \
            {40: (3, 10), 1024: (31, 64), 6144: (263, 480)}[K]
        pi = codes.qpp_indices(K, f1, f2)
        self.table = None
        if bits is None:
            bits = rng.integers(0, 2, K)
            bits[:filler] = 0
        self.bits = bits
        E = E or 3 * K + 12
        E -= E % (2 * b)
        sent = rate.encode_job(bits, code, pi, filler, k0, E, q.colperm)
        self.input = qam_symbols(rng, sent, b, snr)
        self.fields = dict(op=0, code=code, ilv=0, format=records.FORMAT_SYMBOLS, mod=b - 1,
                           harq=harq, export=export, et=et, iter=0, k=K, filler=filler, e=E,
                           k0=k0, f1=f1, f2=f2)
        self.harq_size = self.Ncb
        self.out = None


def codec_queue(jf, number, **kwargs):
    q = random_queue(jf, number, **kwargs)
    return q


def profile_codec_demap(jf, args):
    for q in range(3):
        codec_queue(jf, q)
    for n in range(args.jobs):
        b = 1 + n % 5
        count = int(jf.rng.choice([1, 2, 3, 5, 64, 300, 1100, 2500]))
        post_demap(jf, n % 3, b, count)


def profile_codec_symbols(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1113, crc_length=16, colperm=jf.rng.permutation(32))
    for queue, K, code, b, k0s in ((0, 1024, 0, 2, (0, 1500)), (1, 512, 1, 4, (200, 900)),
                                   (0, 256, 1, 5, (0, 333)), (1, 2048, 0, 1, (0, 3000))):
        bits = None
        harq_source = None
        for step, k0 in enumerate(k0s):
            job = SymbolJob(jf, queue, K, b, code=code, k0=k0, snr=4.0 + 3 * b, bits=bits,
                            harq=records.HARQ_STORE if step == 0 else records.HARQ_COMBINE,
                            et=1 if queue == 1 else 0, E=int(1.3 * K))
            bits = job.bits
            out, f = post_job(jf, job, harq_source=harq_source)
            harq_source = (out.harq, f["harq_out"])
            jf.wait(queue)
    post_job(jf, SymbolJob(jf, 0, 1024, 3, code=0, k0=77))


def profile_codec_encode(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1024, colperm=jf.rng.permutation(32))
    rng = jf.rng
    for K in (40, 48, 1024, 6144, 8960):
        for code in (0, 1):
            queue = int(rng.integers(0, 2))
            Ncb = rate.CircularBuffer(K).Ncb
            post_encode(jf, queue, K, code, table=bool(rng.integers(0, 2)),
                        filler=int(rng.integers(0, min(K, 100))) if rng.random() < 0.5 else 0,
                        k0=int(rng.choice([0, Ncb - 1, int(rng.integers(0, Ncb))])),
                        E=int(rng.choice([K // 2 + 1, 3 * K + 12, int(3.4 * Ncb)])),
                        fmt=int(rng.integers(0, 2)))


def profile_codec_encode_errors(jf, args):
    jf.queue(0, decode=0x1024, window_limit=window_base(0) + 0x20_0000)
    jf.queue(1, decode=0x1024)
    q = jf.queues[0]
    status = records_status
    # output crossing the window limit
    post_encode(jf, 0, 1024, status=status("WINDOW"), output=q.window_limit - 64)
    # input crossing the window limit, nothing written
    post_encode(jf, 0, 1024, status=status("WINDOW"), flags=FLAG_NO_OUTPUT,
                input=q.window_limit - 64)
    # bus error on the input
    post_encode(jf, 0, 6144, status=status("BUS"), flags=FLAG_BUS_INPUT | FLAG_NO_OUTPUT)
    jf.wait(0)
    # invalid QPP pairs and tables, TABLE and nothing written
    post_encode(jf, 0, 6144, pair=(3, 0), flags=FLAG_NO_OUTPUT)
    post_encode(jf, 0, 40, pair=(3, 2), flags=FLAG_NO_OUTPUT)
    post_encode(jf, 0, 1024, table=True, bad_table="repeat", flags=FLAG_NO_OUTPUT)
    post_encode(jf, 0, 512, table=True, bad_table="range", flags=FLAG_NO_OUTPUT)
    # The reset below is taken while any encode job of the queue runs, so the
    # TABLE jobs must have completed before the long job is posted.
    jf.wait(0)
    # queue reset in the middle of a long encode job
    post_encode(jf, 0, 8960, E=0xF0000, flags=FLAG_RESET_UNIT | FLAG_ABORT_OK)
    jf.wait(0)
    post_encode(jf, 0, 1024, code=1)
    post_job(jf, Job(jf, 1, 1024))


def profile_codec_demap_errors(jf, args):
    # Data starts 1 MB into the window and the jobs below take about 1.1 MB,
    # so the window ends at 4 MB to keep the jobs that must pass inside it.
    jf.queue(0, decode=0x1024, window_limit=window_base(0) + 0x40_0000)
    jf.queue(1, decode=0x1024)
    jf.queue(2, decode=0x1024)
    q = jf.queues[0]
    status = records_status
    # queue reset in the middle of a long demap job while other queues decode
    post_demap(jf, 0, 4, 60000, flags=FLAG_RESET_UNIT | FLAG_ABORT_OK)
    for _ in range(6):
        post_job(jf, Job(jf, 1, 1024))
        post_job(jf, Job(jf, 2, 512, code=1))
    jf.wait(0)
    # output crossing the window limit
    post_demap(jf, 0, 3, 3000, status=status("WINDOW"), output=q.window_limit - 0x2000)
    # input crossing the window limit
    post_demap(jf, 0, 2, 2000, status=status("WINDOW"), flags=FLAG_NO_OUTPUT,
               input=q.window_limit - 0x1000)
    # bus error on the input
    post_demap(jf, 0, 4, 2000, status=status("BUS"), flags=FLAG_BUS_INPUT)
    jf.wait(0)
    post_demap(jf, 0, 2, 100)
    post_demap(jf, 0, 5, 700)


def profile_codec_dr10(jf, args):
    jf.queue(0, decode=0x1024, sched=0x801)
    jf.queue(1, decode=0x1022, sched=0x801)
    # the same symbol-input decode job, alone and then beside the demap stream
    job = SymbolJob(jf, 1, 2048, 2, snr=14.0, export=0)
    _, f = post_job(jf, job)
    words, out = job.expect(job.outputs(dict(f)), again=True)
    jf.post(1, jf.result(out.status, out.half_iterations, out.output), words, 0)
    for _ in range(args.jobs):
        post_demap(jf, 0, 2, 20000)


def profile_codec_rate(jf, args):
    jf.queue(0, decode=0x1024)
    post_demap(jf, 0, 2, args.symbols)


def profile_codec_roundtrip(jf, args):
    """Pairs of an encode job and a decode job whose input the testbench makes from its output."""
    jf.queue(0, decode=0x1024, colperm=jf.rng.permutation(32))
    rng = jf.rng
    q = jf.queues[0]
    for K, code, table in ((1024, 0, False), (512, 1, True), (6144, 0, False), (40, 1, False)):
        Ncb = rate.CircularBuffer(K).Ncb
        filler = 16 if K > 100 else 0
        k0 = int(rng.integers(0, Ncb))
        E = 3 * K + 19
        out, f, bits = post_encode(jf, 0, K, code, table=table, filler=filler, k0=k0, E=E)
        jf.wait(0)
        bits = bits.copy()
        bits[:filler] = 0
        sent = rate.unpack_bits(np.frombuffer(out.output, dtype=np.uint8), E)
        llr = np.where(sent == 1, -100, 100)
        table_data = jf.last_table if table else None
        d = dict(op=0, code=code, ilv=int(table), format=0, k=K, filler=filler, e=E, k0=k0,
                 f1=f["f1"], f2=f["f2"], table=f.get("table", 0), export=1)
        d["input"] = q.data(E)
        d["output"] = q.data(K // 8)
        d["llr"] = q.data(K)
        jf.tag += 1
        d["tag"] = jf.tag
        words = records.pack_descriptor(d)
        assert records.descriptor_ok(words)
        result = jobs.run(words, q.settings, jobs.to_bytes(llr), table=table_data)
        assert result.status == 0 and np.array_equal(
            rate.unpack_bits(np.frombuffer(result.output, dtype=np.uint8), K), bits), \
            "model round trip of K %d fails" % K
        jf.post(0, jf.result(result.status, result.half_iterations, result.output,
                             result.llr), words, FLAG_FROM_ENCODE)
        jf.wait(0)


FLAG_FROM_ENCODE = 0x400


def profile_codec_stats(jf, args):
    rng = jf.rng
    for q in range(4):
        codec_queue(jf, q, decode=0x1024 | (int(rng.integers(0, 3)) << 4))
    for n in range(args.jobs):
        queue = int(rng.integers(0, 4))
        kind = 0.0 if args.decode_only else rng.random()
        if kind < 0.45:
            random_job(jf, queue)
        elif kind < 0.7:
            K = random_k(rng, 40, 2048)
            post_encode(jf, queue, K, int(rng.integers(0, 2)), table=bool(rng.integers(0, 2)),
                        E=int(rng.integers(1, 4 * K)))
        else:
            post_demap(jf, queue, int(rng.integers(1, 6)), int(rng.integers(1, 1500)))
    for q in range(4):
        jf.wait(q)
    # after a queue reset of queue 0, more jobs of every kind
    for _ in range(4):
        random_job(jf, 0)
        if not args.decode_only:
            post_encode(jf, 0, 1024, 1)
            post_demap(jf, 0, 3, 200)
def table_job(jf, queue, K, pi, reuse=0, address=None, flags=0, **kwargs):
    """A table-mode job whose table is preloaded at address (a new place when None)."""
    job = Job(jf, queue, K, table=pi, **kwargs)
    job.table = np.asarray(pi).astype("<u2").tobytes()
    if address is None:
        address = jf.queues[queue].data(len(job.table))
    jf.preload(address, job.table)
    out, f = post_job(jf, job, flags=flags, table=address, reuse=reuse)
    return out, f, address


def one_bank_table(K):
    """Interleaved step t of unit j reads natural position 8 t + j, so the eight units
    of a step meet in one bank wherever eight consecutive positions share a bank."""
    M = K // 8
    pi = np.empty(K, dtype=np.int64)
    for j in range(8):
        pi[j * M + np.arange(M)] = 8 * np.arange(M) + j
    assert codes.is_permutation(pi, K)
    return pi


def half_bank_table(K, rng):
    """A table that puts the sixteen writes of every pair cycle into one half-bank in
    both decoders. Position b M + 2 c + h is row 2 b + h (its half-bank) and column c
    (the pair cycle of step 2 c), so a cycle writes one whole column. The table maps
    16 x 16 blocks of the grid, with block B to block order[B] and (row r, column
    16 B + k) to (row rows[B][k], column 16 order[B] + columns[B][r]): every column
    goes into one row, and every row onto whole columns, so the inverse also sends
    each column into one row."""
    M = K // 8
    assert M % 64 == 0
    blocks = M // 32
    order = rng.permutation(blocks)
    rows = [rng.permutation(16) for _ in range(blocks)]
    columns = [rng.permutation(16) for _ in range(blocks)]

    def position(row, column):
        return (row // 2) * M + 2 * column + row % 2

    pi = np.empty(K, dtype=np.int64)
    for block in range(blocks):
        for row in range(16):
            for k in range(16):
                pi[position(row, 16 * block + k)] = position(
                    rows[block][k], 16 * order[block] + columns[block][row])
    assert codes.is_permutation(pi, K)

    inverse = np.empty(K, dtype=np.int64)
    inverse[pi] = np.arange(K)
    for t in range(0, M, 2):
        cycle = np.array([j * M + t + lane for j in range(8) for lane in range(2)])
        for targets in (pi[cycle], inverse[cycle]):
            assert len({(int(x) // M, int(x) % M % 2) for x in targets}) == 1
    return pi


def profile_half_bank_conflict(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1123, crc_length=16)
    rng = jf.rng
    for queue, K, code, harq in ((0, 2048, 0, records.HARQ_NONE), (1, 1024, 1, records.HARQ_STORE),
                                 (0, 6144, 1, records.HARQ_NONE), (1, 4096, 0, records.HARQ_NONE)):
        table_job(jf, queue, K, half_bank_table(K, rng), code=code, snr=0.5, export=1, harq=harq)


def profile_qpp_odd(jf, args):
    """QPP jobs with K / 8 odd, where pi(t) mod M and pi(t + 1) mod M mostly share
    their parity, with two segments and as short sub-blocks."""
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1123, crc_length=16)
    cases = [
        # queue, K, code, pair (None for a random one), format, HARQ, early termination
        (0, 1032, 0, (905, 774), 0, records.HARQ_NONE, 0),
        (1, 1032, 1, None, 1, records.HARQ_STORE, 0),
        (0, 8920, 0, (1003, 6690), 0, records.HARQ_STORE, 0),
        (1, 8920, 1, None, 0, records.HARQ_NONE, 1),
        (0, 8920, 1, (1003, 6690), 1, records.HARQ_NONE, 0),
        (1, 1032, 0, None, 0, records.HARQ_NONE, 1),
        (0, 1000, 1, None, 0, records.HARQ_NONE, 0),
        (1, 40, 0, None, 0, records.HARQ_NONE, 0),
    ]

    def colliding(K, f1, f2):
        M = K // 8
        pi = codes.qpp_indices(K, f1, f2)
        return sum(pi[t] % M % 2 == pi[t + 1] % M % 2 for t in range(0, M - 1, 2))

    for queue, K, code, pair, fmt, harq, et in cases:
        assert K // 8 % 2 == 1
        f1, f2 = pair or qpp_pairs(jf.rng, K, 1)[0]
        while colliding(K, f1, f2) < K // 32:
            f1, f2 = qpp_pairs(jf.rng, K, 1)[0]
        post_job(jf, Job(jf, queue, K, code=code, fmt=fmt, f1=f1, f2=f2, harq=harq, et=et,
                         snr=2.0 if et else 0.8, export=1))


def profile_bank_conflict(jf, args):
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1123, crc_length=16)
    for queue, K, code in ((0, 1024, 0), (1, 2048, 1), (0, 1000, 1), (1, 6144, 0)):
        table_job(jf, queue, K, one_bank_table(K), code=code, snr=0.5, export=1)


def profile_crc_first(jf, args):
    jf.queue(0, decode=0x1026, crc_length=24)
    jf.queue(1, decode=0x1124, crc_length=16, crc_init=0x5A5A)
    for queue, K, code, filler in ((0, 1024, 0, 0), (1, 2048, 1, 0), (0, 6144, 1, 0),
                                   (1, 512, 0, 0)):
        out, _ = post_job(jf, Job(jf, queue, K, code=code, filler=filler, snr=20.0, et=1))
        assert out.status == 0 and out.half_iterations == 1, (K, out.status,
                                                               out.half_iterations)



def profile_modes(jf, args):
    """Each code with each interleaver mode and each HARQ mode, on two queues."""
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1123, crc_length=16, colperm=jf.rng.permutation(32))
    rng = jf.rng
    for code in (0, 1):
        for table in (False, True):
            for harq in (records.HARQ_NONE, records.HARQ_COMBINE, records.HARQ_STORE):
                queue = int(rng.integers(0, 2))
                K = random_k(rng, 256, 1024)
                if table:
                    table_job(jf, queue, K, rng.permutation(K), code=code, harq=harq, snr=1.0)
                else:
                    post_job(jf, Job(jf, queue, K, code=code, harq=harq, snr=1.0))

def profile_limits(jf, args):
    """Queue iteration caps of 0 and CRC lengths of 25 and 31, for both codes."""
    jf.queue(0, decode=0x1020)
    jf.queue(1, decode=0x1020, crc_length=25, crc_init=0xC3A55A)
    jf.queue(2, decode=0x1026, crc_length=31, crc_init=0x0F1E2D)
    jf.queue(3, decode=0x1124, crc_length=25)
    jf.queue(4, decode=0x1020, crc_length=31, crc_init=0xFFFFFF)
    cases = [
        # queue, K, code, format, SNR, early termination, descriptor cap
        (0, 1024, 0, 0, 0.5, 0, 0),
        (0, 512, 1, 1, 0.5, 2, 3),
        (0, 2048, 1, 0, 1.0, 0, 15),
        (1, 1024, 0, 1, 6.0, 1, 0),
        (1, 776, 1, 0, 6.0, 3, 0),
        (1, 512, 0, 0, -1.5, 1, 2),
        (2, 1024, 0, 0, 2.0, 1, 0),
        (2, 2048, 1, 1, 1.5, 3, 0),
        (2, 512, 1, 0, -2.0, 1, 2),
        (3, 640, 1, 0, 2.0, 1, 0),
        (3, 1536, 0, 1, -1.0, 1, 0),
        (4, 320, 0, 0, 5.0, 1, 0),
        (4, 1024, 1, 1, 0.0, 1, 4),
    ]
    for queue, K, code, fmt, snr, et, iterations in cases:
        post_job(jf, Job(jf, queue, K, code=code, fmt=fmt, snr=snr, et=et, iterations=iterations))


def profile_crc_poly(jf, args):
    """CRC_POLY and CRC_LENGTH written with bits above the field and above L."""
    # queue, CRC_POLY, CRC_LENGTH, CRC_INIT as written
    queues = [
        (0, 0xFFABCD00, 0x28, 0x35A),
        (1, 0x005A1021, 16, 0xFFFF),
        (2, 0x8F5A5A35, 0xE5, 0x1F),
        (3, 0x00F0F386, 11, 0xFF0006A5),
        (4, 0x00800089, 23, 0x7FFFFF),
        (5, 0x00FFFFFF, 0, 0),
        (6, 0x00FFF000, 12, 0x5ABC),
        (7, 0xFFFFFFFE, 0x21, 1),
    ]
    for queue, poly, length, init in queues:
        jf.queue(queue, decode=0x1024, crc_poly=poly, crc_length=length, crc_init=init)

    # The L low coefficients of queues 0, 6 and 7 are zero, so G(x) = x^L and
    # every word passes. Their words end in 1 so that a register that kept the
    # coefficients above L would not read 0.
    for queue, K, code, fmt, snr, et in ((0, 1024, 0, 0, 0.0, 1), (0, 776, 1, 1, 6.0, 3),
                                         (6, 2048, 1, 0, 6.0, 1), (6, 512, 0, 1, -1.0, 3),
                                         (7, 640, 0, 0, 6.0, 1), (7, 1024, 1, 0, 6.0, 3)):
        bits = jf.rng.integers(0, 2, K)
        bits[-1] = 1
        out, _ = post_job(jf, Job(jf, queue, K, code=code, fmt=fmt, snr=snr, et=et, bits=bits))
        assert out.status == 0, (queue, K, out.status)
        if et == 1:
            assert out.half_iterations == 1, (queue, K, out.half_iterations)

    # queue, K, code, format, SNR, early termination
    cases = [
        (1, 1024, 0, 0, 2.0, 1),
        (1, 640, 1, 1, -2.0, 1),
        (2, 512, 1, 0, 3.0, 1),
        (2, 1024, 0, 1, 1.5, 3),
        (3, 776, 1, 0, 2.5, 1),
        (3, 1024, 0, 0, -2.0, 3),
        (4, 1024, 1, 1, 2.0, 3),
        (4, 2048, 0, 0, -1.5, 1),
        (5, 384, 0, 0, 3.0, 1),
    ]
    statuses = set()
    for queue, K, code, fmt, snr, et in cases:
        out, _ = post_job(jf, Job(jf, queue, K, code=code, fmt=fmt, snr=snr, et=et))
        statuses.add(out.status)
    assert statuses == {0, 1}, statuses


def profile_harq_saturation(jf, args):
    """HARQ inputs on the rails and saturated channel LLRs, so sums clip at both ends."""
    jf.queue(0, decode=0x1023)
    rng = jf.rng
    for K, fmt, E in ((1024, 1, 0), (1024, 0, 2 * 3 * 1024), (2048, 0, 2000), (504, 0, 4000)):
        job = Job(jf, 0, K, fmt=fmt, E=E or None, snr=12.0, harq=records.HARQ_COMBINE,
                  minus128=K // 4)
        harq_in = rng.choice([127, -128, 127, -128, 1, -1, 0], job.harq_size)
        harq_in = harq_in + rng.integers(-3, 4, job.harq_size) * (np.abs(harq_in) < 2)
        harq_bytes = jobs.to_bytes(harq_in)
        q = jf.queues[0]
        offset = q.harq(job.harq_size)
        jf.preload(harq_base(0) + offset, harq_bytes)
        out, _ = post_job(jf, job, harq_source=(harq_bytes, offset))
        soft = jobs.signed_bytes(out.harq)
        if fmt == 1:
            received = jobs.signed_bytes(job.input)
            total = harq_in + received
            assert np.any(total > 127) and np.any(total < -127)
            assert np.array_equal(soft, np.clip(total, -127, 127))
        assert np.any(soft == 127) and np.any(soft == -127)
        jf.wait(0)


def profile_window_edge(jf, args):
    """Buffers that end exactly at the window or partition limit, and one beat past it.
    Queue 2 has its own window for the tables, because preloads land before any job."""
    window = records_status("WINDOW")
    K = 512
    for queue in (0, 2):
        jf.queue(queue, decode=0x1022, window_limit=window_base(queue) + 0x20_0000,
                 harq_limit=harq_base(queue) + 0x10_000)
    jf.queue(1, decode=0x1022)

    def edge(queue, status, flags=0, **place):
        q = jf.queues[queue]
        job = Job(jf, queue, K, harq=records.HARQ_STORE if "harq_out" in place else 0)
        f = job.outputs(dict(job.fields))
        f["input"] = place.pop("input", None) or q.data(len(job.input))
        if status is None:
            jf.preload(f["input"], job.input)
        f.update(place)
        words, out = job.expect(f)
        if status is None:
            number = jf.result(out.status, out.half_iterations, out.output, out.llr or b"",
                               out.harq or b"")
        else:
            number = jf.result(status)
        jf.post(queue, number, words, flags)
        jf.wait(queue)

    def beats(n):
        return -(-n // BEAT) * BEAT

    limit = jf.queues[0].window_limit
    ncb = rate.CircularBuffer(K).Ncb
    # input first, later outputs near the limit overwrite it
    edge(0, None, input=limit - beats(3 * K + 12))
    edge(0, window, FLAG_NO_OUTPUT, input=limit - beats(3 * K + 12) + BEAT)
    edge(0, window, FLAG_NO_OUTPUT, input=window_base(0) - BEAT)
    edge(0, None, output=limit - K // 8)
    edge(0, window, output=limit - K // 8 + BEAT)
    edge(0, None, llr=limit - K)
    edge(0, window, llr=limit - K + BEAT)
    # the refused HARQ job first, the write log of the other covers its area
    edge(0, records_status("HARQ"), FLAG_NO_OUTPUT, harq_out=0x10_000 - beats(ncb) + BEAT)
    edge(0, None, harq_out=0x10_000 - beats(ncb))

    limit = jf.queues[2].window_limit
    for extra, status in ((0, None), (BEAT, window)):
        pi = jf.rng.permutation(K)
        job = Job(jf, 2, K, table=pi)
        job.table = pi.astype("<u2").tobytes()
        address = limit - 2 * K + extra
        if status is None:
            jf.preload(address, job.table)
        post_job(jf, job, table=address, status=status,
                 flags=FLAG_NO_OUTPUT if status is not None else 0)
        jf.wait(2)
    post_job(jf, Job(jf, 1, 1024, harq=records.HARQ_STORE))


def profile_reset_mid(jf, args):
    """Queue 0's long job is reset mid-iteration while queues 1 to 3 keep the other
    engines busy. A last job of queue 0 then decodes."""
    jf.queue(0, decode=0x1026)
    for q in (1, 2, 3):
        jf.queue(q, decode=0x1026, sched=0x201)
    # Three jobs a queue keep their engines decoding and writing past the reset,
    # because the output of a job is written within a few hundred cycles of its
    # end.
    for q in (1, 2, 3):
        for K in (6144, 6144, 2048):
            post_job(jf, Job(jf, q, K, code=q % 2, snr=1.0, export=1))
    post_job(jf, Job(jf, 0, 6144, snr=1.0, export=1), flags=FLAG_RESET_DECODE | FLAG_ABORT_OK)
    jf.wait(0)
    post_job(jf, Job(jf, 0, 1024, code=1, snr=1.0, export=1))


def profile_reset_traffic(jf, args):
    """Long jobs on five queues before the reset, enough for every slot of the four
    engines, and short jobs of queues 0 and 5 that are posted after it."""
    for q in range(5):
        jf.queue(q, decode=0x1026, sched=0x201)
        for n in range(2):
            post_job(jf, Job(jf, q, 6144 if n == 0 else 3072, code=n, snr=1.0, export=1),
                     flags=FLAG_BEFORE_RST | FLAG_ABORT_OK)
    jf.queue(5, decode=0x1024)
    for q in (0, 5):
        for K, code in ((1024, 0), (512, 1)):
            post_job(jf, Job(jf, q, K, code=code, snr=1.0, harq=records.HARQ_STORE))


def profile_table_abort(jf, args):
    """A K = 8,960 table job whose load is aborted, then a table job and a QPP job."""
    jf.queue(0, decode=0x1023)
    jf.queue(1, decode=0x1023)
    rng = jf.rng
    table_job(jf, 0, 8960, rng.permutation(8960), flags=FLAG_ABORT_OK, snr=1.0, export=0)
    table_job(jf, 0, 2048, rng.permutation(2048), code=1, snr=1.0)
    post_job(jf, Job(jf, 1, 1024, snr=1.0))


def profile_reset_load(jf, args):
    """Queue 0 and queue 1 each post three table jobs and three QPP jobs of K = 136 to
    288. A reset of queue 0 catches its jobs at the start of their load."""
    rng = jf.rng
    for q in (0, 1):
        jf.queue(q, decode=0x1022)
    for table in (True, False):
        for q in (0, 1):
            for n in range(3):
                K = 192 if q == 0 and n == 0 else random_k(rng, 136, 288)
                fmt = 1 if q == 0 and n == 0 else int(rng.integers(0, 2))
                flags = FLAG_ABORT_OK if q == 0 else 0
                if table:
                    table_job(jf, q, K, rng.permutation(K), reuse=int(n > 0), flags=flags,
                              fmt=fmt, code=n % 2, snr=1.0)
                else:
                    post_job(jf, Job(jf, q, K, fmt=fmt, code=n % 2, snr=1.0), flags=flags)


def profile_demap_reset(jf, args):
    """A 16-QAM demap job of 4,000 symbols (E = 16,000) that a queue reset catches
    once its reads are requested."""
    jf.queue(0, decode=0x1021)
    post_demap(jf, 0, 2, 4000, status=records_status("ABORTED"), k=1024, f1=31, f2=64)


def profile_bad_qpp_crc(jf, args):
    """A QPP pair that is not a permutation (f2 lacks the factor 5 of K = 1,000) on a
    clean channel, so that the CRC passes at half-iteration 1, with HARQ store."""
    q = jf.queue(0, decode=0x1023, crc_length=24)
    assert q.crc_poly == 0x864CFB and q.crc_init == 0
    K, f1, f2 = 1000, 3, 2
    assert not codes.is_permutation(codes.qpp_indices(K, f1, f2), K)
    job = Job(jf, 0, K, fmt=records.FORMAT_NATURAL, harq=records.HARQ_STORE, et=1, snr=20.0,
              f1=f1, f2=f2)
    out, f = post_job(jf, job, flags=FLAG_NO_OUTPUT)
    assert out.status == records_status("TABLE")
    good = dict(f, f1=codes.find_qpp(K)[0], f2=codes.find_qpp(K)[1])
    check = jobs.run(records.pack_descriptor(good), q.settings, job.input)
    assert check.status == records_status("OK") and check.half_iterations == 1


def profile_harq_preempt(jf, args):
    """Queue 1 runs four long jobs, latency queue 6 preloads three engines, queue 0's
    HARQ combine job is the only preload that can be preempted, by latency queue 7."""
    jf.queue(0, decode=0x1026, sched=0x801)
    jf.queue(1, decode=0x1026, sched=0x401)
    jf.queue(6, decode=0x1026, sched=0x10301)
    jf.queue(7, decode=0x1026, sched=0x10101)
    for _ in range(4):
        post_job(jf, Job(jf, 1, 6144, snr=1.0, export=0))
    for _ in range(3):
        post_job(jf, Job(jf, 6, 2048, code=1, snr=1.0, export=0))
    post_job(jf, Job(jf, 0, 6144, E=2 * (3 * 6144 + 12), k0=100, snr=-1.0,
                     harq=records.HARQ_COMBINE, export=1))
    post_job(jf, Job(jf, 7, 1024, snr=1.0, export=1), flags=FLAG_LATENCY)


def profile_single_queue(jf, args):
    jf.queue(0, decode=0x1026, sched=0x801)
    job = Job(jf, 0, 6144, E=3 * 6144 + 12, snr=1.0, export=0)
    f = job.place()
    for _ in range(args.jobs):
        words, out = job.expect(job.outputs(dict(f)), again=True)
        assert out.half_iterations == 12
        jf.post(0, jf.result(out.status, out.half_iterations, out.output), words, 0)


def profile_latency_pair(jf, args):
    for q in (0, 1):
        jf.queue(q, decode=0x1026, sched=0x10101)
    for q in range(2, 8):
        jf.queue(q, decode=0x1026, sched=0x201)
        job = Job(jf, q, 6144, snr=1.0, export=0)
        f = job.place()
        for _ in range(args.jobs):
            words, out = job.expect(job.outputs(dict(f)), again=True)
            jf.post(q, jf.result(out.status, out.half_iterations, out.output), words, 0)
    for _ in range(args.samples):
        for q in (0, 1):
            post_job(jf, Job(jf, q, 1024, code=q, snr=1.0), flags=FLAG_LATENCY)
            jf.wait(q)


def profile_table_early(jf, args, qpp=False):
    """Back-to-back CCSDS K = 8,920 table jobs with early termination, each its own table."""
    for q in range(4):
        jf.queue(q, decode=0x1026, sched=0x801, crc_length=24)
    rng = jf.rng
    for n in range(args.jobs):
        q = n % 4
        pi = rng.permutation(8920)
        if qpp:
            out, _ = post_job(jf, Job(jf, q, 8920, code=1, snr=2.5, et=3, export=0))
        else:
            out, _, _ = table_job(jf, q, 8920, pi, code=1, snr=2.5, et=3, export=0)
        assert out.half_iterations < 12


def profile_early_qpp(jf, args):
    """The jobs of table_early with the QPP interleaver, for comparison."""
    profile_table_early(jf, args, qpp=True)


def profile_export_errors(jf, args):
    """Queue 0 exports with one LLR beat answered SLVERR in the middle of its area,
    then one with DECERR on its last beat, beside exports of queue 1 up to
    K = 8,960. Queue 0 then exports normally, behind the failing jobs and after them."""
    rng = jf.rng
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1024)
    BUS = records_status("BUS")
    middle = int(rng.integers(6144 // BEAT // 3, 2 * 6144 // BEAT // 3))
    post_job(jf, Job(jf, 1, 2056, fmt=1, snr=1.0, harq=records.HARQ_STORE))
    post_job(jf, Job(jf, 1, 8960, code=1, snr=1.0))
    post_job(jf, Job(jf, 0, 6144, snr=1.0), status=BUS,
             flags=FLAG_BUS_EXPORT | middle << FLAG_BEAT_SHIFT)
    post_job(jf, Job(jf, 0, 8960, code=1, snr=1.0), status=BUS,
             flags=FLAG_BUS_EXPORT | FLAG_DECERR | (8960 // BEAT - 1) << FLAG_BEAT_SHIFT)
    post_job(jf, Job(jf, 0, 1032, snr=1.0))
    for K, code in ((6144, 0), (4104, 1), (8960, 0)):
        post_job(jf, Job(jf, 1, K, code=code, snr=1.0))
    jf.wait(0)
    post_job(jf, Job(jf, 0, 8960, snr=1.0))


def profile_export_queue_reset(jf, args):
    """Queue 0 is reset twice while it exports, once after its first LLR write and
    once after a quarter or less of them, while queue 1 exports beside it. Two
    jobs of queue 0 then export normally."""
    rng = jf.rng
    jf.queue(0, decode=0x1024)
    jf.queue(1, decode=0x1024)
    for K, code in ((2056, 0), (6144, 1), (8960, 0)):
        post_job(jf, Job(jf, 1, K, code=code, snr=1.0))
    post_job(jf, Job(jf, 0, 8960, snr=1.0),
             flags=FLAG_RESET_EXPORT | FLAG_ABORT_OK | 1 << FLAG_BEAT_SHIFT)
    jf.wait(0)
    for K, code in ((4104, 1), (8960, 1)):
        post_job(jf, Job(jf, 1, K, code=code, snr=1.0))
    quarter = int(rng.integers(6144 // BEAT // 8, 6144 // BEAT // 4 + 1))
    post_job(jf, Job(jf, 0, 6144, code=1, snr=1.0),
             flags=FLAG_RESET_EXPORT | FLAG_ABORT_OK | quarter << FLAG_BEAT_SHIFT)
    jf.wait(0)
    post_job(jf, Job(jf, 0, 8960, code=1, snr=1.0))
    post_job(jf, Job(jf, 0, 1032, snr=1.0))


# The testbench copies the staged table over the first one before posting the second job
TABLE_STAGING_OFFSET = 0x10000


def profile_table_rewrite(jf, args):
    """Table T1 at X on engine 0, T2 written at X and loaded on another engine while a
    long job of queue 1 holds engine 0, then a reuse job of X back on engine 0."""
    jf.queue(3, decode=0x1023)
    jf.queue(1, decode=0x1026)
    rng = jf.rng
    K = 2048
    address = jf.queues[3].data(2 * TABLE_STAGING_OFFSET, 4096)
    first = rng.permutation(K)
    second = rng.permutation(K)
    jf.preload(address + TABLE_STAGING_OFFSET, second.astype("<u2").tobytes())
    table_job(jf, 3, K, first, address=address, code=1, snr=1.0)
    jf.wait(3)
    post_job(jf, Job(jf, 1, 6144, snr=1.0, export=0))
    for reuse in (0, 1):
        job = Job(jf, 3, K, table=second, code=1, snr=1.0)
        job.table = second.astype("<u2").tobytes()
        post_job(jf, job, table=address, reuse=reuse)
        jf.wait(3)
        if reuse == 0:
            jf.wait(1)


# Wide random draw
def wide_queue(jf, number):
    """A queue with any iteration cap, correction, scale, CRC length and priority class."""
    rng = jf.rng
    cap = int(rng.choice([0, 1, 1, 2, 3, 4, 5, 6, 8, 10, 15]))
    scale = int(rng.choice([0, 31])) if rng.random() < 0.1 else int(rng.integers(8, 25))
    decode = cap | (int(rng.integers(0, 4)) << 4) | (scale << 8)
    roll = rng.random()
    if roll < 0.3:
        crc_length = 0
    elif roll < 0.6:
        crc_length = int(rng.choice([8, 16, 24]))
    elif roll < 0.95:
        crc_length = int(rng.integers(1, 25))
    else:
        crc_length = int(rng.integers(25, 32))
    crc_poly = int(rng.integers(0, 1 << 24)) | 1 if crc_length and rng.random() < 0.3 else None
    crc_init = int(rng.integers(0, 1 << 24)) if crc_length and rng.random() < 0.5 else 0
    colperm = rng.permutation(32) if rng.random() < 0.5 else None
    weight = int(rng.choice([1, 2, 8, 64, 255]))
    sched = weight | (int(rng.integers(0, 9)) << 8) | (int(rng.random() < 0.25) << 16)
    return jf.queue(number, decode=decode, sched=sched, crc_length=crc_length, crc_init=crc_init,
                    crc_poly=crc_poly, colperm=colperm)


def wide_k(rng):
    roll = rng.random()
    if roll < 0.08:
        return 40
    if roll < 0.16:
        return 8960
    if roll < 0.26:
        return 16 * int(rng.integers(384, 560)) + 8
    if roll < 0.66:
        return random_k(rng, 40, 1024)
    if roll < 0.86:
        return random_k(rng, 1032, 4096)
    return random_k(rng, 4104, 8960)


def wide_e(rng, nonnull, Ncb):
    roll = rng.random()
    if roll < 0.03:
        return int(rng.integers(1, 17))
    if roll < 0.18:
        return int(rng.integers(max(1, nonnull // 3), nonnull // 3 + nonnull // 8 + 2))
    if roll < 0.28:
        return nonnull + int(rng.integers(-1, 2))
    if roll < 0.38:
        return min(int(rng.integers(nonnull, 8 * Ncb)), (1 << 20) - 1)
    if roll < 0.39:
        return (1 << 20) - 1
    return int(rng.integers(nonnull // 3 + 12, int(2.2 * nonnull)))


def wide_pair(rng, K):
    roll = rng.random()
    if roll < 0.4:
        return qpp_pairs(rng, K, 1)[0]
    if roll < 0.45:
        return 1, 0
    if roll < 0.5:
        while True:
            f1 = 2 * int(rng.integers(0, K // 2)) + 1
            if np.gcd(f1, K) == 1:
                return f1, 0
    return None, None


def wide_bad_pair(rng, K):
    """An odd f1 and even f2 below K that do not permute, or None when none is drawn."""
    for _ in range(50):
        f1 = 2 * int(rng.integers(0, K // 2)) + 1
        f2 = 2 * int(rng.integers(0, K // 2))
        if not codes.is_permutation(codes.qpp_indices(K, f1, f2), K):
            return f1, f2
    return None


def wide_job(jf, queue, tables):
    """One decode job of the wide draw, posted with its expected result."""
    rng = jf.rng
    q = jf.queues[queue]
    K = wide_k(rng)
    code = int(rng.integers(0, 2))
    roll = rng.random()
    fmt = 0 if roll < 0.55 else 1 if roll < 0.85 else 2
    L = q.settings.crc_length
    filler = 0
    if rng.random() < 0.25:
        filler = int(rng.integers(0, K - L)) if K > L else 0
        if rng.random() < 0.5:
            filler -= filler % 8
    cb = rate.CircularBuffer(K, filler, q.colperm)
    nonnull = int((~cb.null).sum())
    E = wide_e(rng, nonnull, cb.Ncb)
    k0 = int(rng.choice([0, cb.Ncb - 1])) if rng.random() < 0.2 else int(rng.integers(0, cb.Ncb))
    harq = int(rng.choice([0, 0, 1, 1, 2]))
    export = int(rng.integers(0, 2))
    et = int(rng.integers(0, 4))
    iterations = int(rng.choice([0, 0, 0, 1, 2, 3, 4, 6, 8, 15]))
    snr = float(rng.uniform(-1.0, 4.0))
    if L and et & 1 and rng.random() < 0.5:
        snr = float(rng.uniform(0.0, 1.2))
    overrides = {}

    if fmt == 2:
        b = int(rng.integers(1, 6))
        E = max(2 * b, min(E, 4 * cb.Ncb))
        job = SymbolJob(jf, queue, K, b, code=code, E=E, k0=k0, filler=filler,
                        snr=float(rng.uniform(2.0, 6.0 * b)), harq=harq, export=export, et=et)
        job.fields["iter"] = iterations
        roll = rng.random()
        if roll < 0.05:
            overrides["k0"] = int(rng.integers(cb.Ncb, 1 << 15))
        elif roll < 0.08:
            overrides["e"] = 0
        return post_job(jf, job, **overrides)

    pair = wide_pair(rng, K)
    table = None
    table_bytes = None
    flags = 0
    if rng.random() < 0.03:
        pair = wide_bad_pair(rng, K) or pair
        if pair[0] is not None:
            flags = FLAG_NO_OUTPUT
    elif rng.random() < 0.03:
        table = rng.permutation(K)
        bad = table.copy()
        victim = int(rng.integers(0, K))
        bad[victim] = bad[(victim + 1) % K] if rng.random() < 0.5 else \
            K + int(rng.integers(0, (1 << 16) - K))
        table_bytes = bad.astype("<u2").tobytes()
        overrides["table"] = q.data(2 * K)
        overrides["reuse"] = int(rng.integers(0, 2))
        jf.preload(overrides["table"], table_bytes)
        flags = FLAG_NO_OUTPUT
    elif rng.random() < 0.3:
        known = [t for t in tables[queue] if t[1] == K]
        if known and rng.random() < 0.4:
            address, _, table = known[int(rng.integers(0, len(known)))]
            overrides["reuse"] = int(rng.integers(0, 2))
        else:
            table = rng.permutation(K)
            address = q.data(2 * K)
            jf.preload(address, table.astype("<u2").tobytes())
            tables[queue].append((address, K, table))
            overrides["reuse"] = int(rng.random() < 0.5)
        overrides["table"] = address
    job = Job(jf, queue, K, code=code, fmt=fmt, E=E, k0=k0, filler=filler, snr=snr, harq=harq,
              export=export, et=et, iterations=iterations, f1=pair[0], f2=pair[1],
              minus128=int(rng.integers(0, 4)), table=table)
    if table is not None:
        job.table = table_bytes or table.astype("<u2").tobytes()
    if table is not None and rng.random() < 0.2:
        overrides["f1"] = int(rng.integers(0, K))
        overrides["f2"] = int(rng.integers(0, K))
    if fmt == 1 and rng.random() < 0.1:
        overrides["e"] = int(rng.integers(0, 1 << 20))
        overrides["k0"] = int(rng.integers(0, 1 << 15))
    return post_job(jf, job, flags=flags, **overrides)


def wide_harq_pair(jf, queue):
    """A HARQ store and a combine of the same word at another k0, in order on one queue."""
    rng = jf.rng
    q = jf.queues[queue]
    K = random_k(rng, 40, 4096)
    code = int(rng.integers(0, 2))
    Ncb = rate.CircularBuffer(K, 0, q.colperm).Ncb
    E = int(rng.integers(K // 2 + 1, 2 * K))
    bits = None
    harq_source = None
    for mode in (records.HARQ_STORE, records.HARQ_COMBINE):
        job = Job(jf, queue, K, code=code, E=E, k0=int(rng.integers(0, Ncb)), snr=-1.0,
                  bits=bits, harq=mode, export=int(rng.integers(0, 2)), et=int(rng.integers(0, 4)))
        bits = job.bits
        out, f = post_job(jf, job, harq_source=harq_source)
        jf.wait(queue)
        if out.harq is None:
            return
        harq_source = (out.harq, f["harq_out"])


def wide_late_job(jf, queue):
    """A CRC-terminated job whose CRC first passes after the second half-iteration. The
    SNR climbs from -1 dB until the model decodes that way, and the last one is used
    when none does."""
    rng = jf.rng
    q = jf.queues[queue]
    K = random_k(rng, 40, 2048)
    code = int(rng.integers(0, 2))
    fmt = int(rng.random() < 0.3)
    table = rng.permutation(K) if rng.random() < 0.3 else None
    pair = (None, None) if table is not None else wide_pair(rng, K)
    E = int(rng.integers(K + 12, 3 * K + 12))
    k0 = int(rng.integers(0, rate.CircularBuffer(K, 0, q.colperm).Ncb))
    et = int(rng.choice([1, 3]))
    bits = None
    for snr in np.arange(-1.0, 2.5, 0.25):
        job = Job(jf, queue, K, code=code, fmt=fmt, E=E, k0=k0, snr=float(snr), et=et,
                  export=int(rng.integers(0, 2)), harq=int(rng.choice([0, 2])),
                  f1=pair[0], f2=pair[1], table=table, bits=bits)
        bits = job.bits
        if table is not None:
            job.table = table.astype("<u2").tobytes()
        trial = records.pack_descriptor(dict(job.fields, reuse=0))
        out = jobs.run(trial, q.settings, job.input, table=job.table)
        if out.status == 0 and out.half_iterations > 2:
            break
    overrides = {}
    if table is not None:
        overrides["table"] = q.data(2 * K)
        jf.preload(overrides["table"], job.table)
    return post_job(jf, job, **overrides)


def profile_wide_random(jf, args):
    """Random decode jobs over the whole descriptor range on all eight queues: K from
    40 to 8,960, both codes with QPP (a new pair on most jobs) and table
    interleavers, table reuse, all three input formats, fillers, rates from far
    above 1 to heavy repetition, every iteration cap, early termination mode and
    HARQ mode, export with combining, and queues of either priority class."""
    for q in range(8):
        wide_queue(jf, q)
    tables = {q: [] for q in range(8)}
    late = [q for q in range(8) if jf.queues[q].settings.crc_length and
            max(jf.queues[q].settings.iteration_cap, 1) >= 3]
    for _ in range(args.jobs):
        queue = int(jf.rng.integers(0, 8))
        roll = jf.rng.random()
        if roll < 0.05:
            wide_harq_pair(jf, queue)
        elif roll < 0.15 and late:
            wide_late_job(jf, late[int(jf.rng.integers(0, len(late)))])
        else:
            wide_job(jf, queue, tables)


# Repetition over many laps
E_MAX = (1 << 20) - 1


def lap_k0s(cb, rng):
    """k0 of the four redundancy versions (R (24 rv + 2) on the 32-column matrix), the ends
    of the buffer and two random positions."""
    return [cb.rows * (24 * rv + 2) for rv in range(4)] + \
        [0, cb.Ncb - 1] + [int(k) for k in rng.integers(0, cb.Ncb, 2)]


def lap_values(rng, kind, E, nonnull, signs, channel):
    """E input values of one kind. A walk is large values of random sign, so every lap
    saturates somewhere. A switch pushes each position against its coded bit with large
    values up to a lap of its own and then towards it with small ones, so only adds in
    the order of m bring the sum back across zero."""
    if kind == "channel":
        return channel
    if kind == "walk":
        rails = rng.choice([127, -128], E)
        return np.where(rng.random(E) < 0.4, rails, rng.integers(-128, 128, E))
    laps = -(-E // nonnull)
    column = np.arange(E) % nonnull
    switch = rng.integers(1, max(2, laps // 2) + 1, nonnull)
    before = np.arange(E) // nonnull < switch[column]
    big = rng.integers(60, 129, E)
    small = rng.integers(1, min(127, max(2, 2000 // laps)) + 1, E)
    return np.where(before, -signs * np.minimum(big, 127 + (signs > 0)), signs * small)


def harq_rails(rng, size):
    values = rng.choice([127, -128, 127, -128, 126, -127, 0], size)
    return values + rng.integers(-3, 4, size) * (np.abs(values) < 2)


def post_laps(jf, queue, K, laps, kind, k0, harq, filler=0, extra=None):
    """One format 0 job of E = laps N + extra, with rails in its HARQ input."""
    rng = jf.rng
    q = jf.queues[queue]
    cb = rate.CircularBuffer(K, filler, q.colperm)
    nonnull = int((~cb.null).sum())
    if extra is None:
        extra = int(rng.choice([0, 1, nonnull - 1, int(rng.integers(0, nonnull))]))
    E = min(laps * nonnull + extra, E_MAX)
    job = Job(jf, queue, K, code=int(rng.integers(0, 2)), E=E, k0=k0, filler=filler,
              snr=float(rng.uniform(2.0, 9.0)), harq=harq, export=int(rng.integers(0, 2)),
              et=int(rng.integers(0, 4)), minus128=int(rng.integers(0, 8)))
    f1, f2 = job.fields["f1"], job.fields["f2"]
    sent = rate.encode_job(job.bits, job.fields["code"], codes.qpp_indices(K, f1, f2), filler, k0,
                           E, q.colperm)
    values = lap_values(rng, kind, E, nonnull, 1 - 2 * sent, jobs.signed_bytes(job.input))
    job.input = jobs.to_bytes(values)
    harq_source = None
    if harq == records.HARQ_COMBINE:
        harq_bytes = jobs.to_bytes(harq_rails(rng, job.harq_size))
        offset = q.harq(job.harq_size)
        jf.preload(harq_base(queue) + offset, harq_bytes)
        harq_source = (harq_bytes, offset)
    out, _ = post_job(jf, job, harq_source=harq_source)
    soft = jobs.signed_bytes(out.harq) if out.harq else None
    print("K %d N %d E %d (%.1f laps) k0 %d %s harq %d: status %d%s" % (
        K, nonnull, E, E / nonnull, k0, kind, harq, out.status,
        "" if soft is None else ", %d of %d HARQ bytes at +-127" % (
            int((np.abs(soft) == 127).sum()), soft.size)))
    return out


def profile_laps(jf, args):
    """Format 0 jobs of many laps at the sizes given, over two queues. Each job takes its
    k0 from the redundancy versions, the buffer ends and random positions, and its kind
    of input and HARQ mode in turn, so nine jobs cover every pair."""
    jf.queue(0, decode=0x1023, crc_length=24)
    jf.queue(1, decode=0x1032, colperm=jf.rng.permutation(32))
    rng = jf.rng
    kinds = ["walk", "switch", "channel"]
    modes = [records.HARQ_COMBINE, records.HARQ_NONE, records.HARQ_STORE]
    budget = args.lap_budget
    for n in range(args.jobs):
        K = args.sizes[n] if n < len(args.sizes) else \
            args.sizes[int(rng.integers(0, len(args.sizes)))]
        queue = n % 2
        filler = 0
        if queue == 1 and args.fillers:
            filler = args.fillers[(n // 2) % len(args.fillers)]
        cb = rate.CircularBuffer(K, filler, jf.queues[queue].colperm)
        nonnull = int((~cb.null).sum())
        most = min(args.laps[1], E_MAX // nonnull, max(args.laps[0], budget // nonnull))
        laps = int(rng.integers(args.laps[0], most + 1))
        k0s = lap_k0s(cb, rng)
        post_laps(jf, queue, K, laps, kinds[n % 3], k0s[n % len(k0s)], modes[(n // 3) % 3],
                  filler=filler)


def profile_long_e(jf, args):
    """One combining job of E = 2^20 - 1 at K = 40, about 7,943 laps, alone."""
    jf.queue(0, decode=0x1023, crc_length=24)
    cb = rate.CircularBuffer(40)
    post_laps(jf, 0, 40, E_MAX // 132, "switch", cb.rows * 26, records.HARQ_COMBINE,
              extra=E_MAX % 132)


PROFILES = {name[len("profile_"):]: value for name, value in globals().items()
            if name.startswith("profile_")}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("profile", choices=sorted(PROFILES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=24)
    parser.add_argument("--samples", type=int, default=1)
    parser.add_argument("--templates", type=int, default=6)
    parser.add_argument("--cap", type=int, default=6)
    parser.add_argument("--symbols", type=int, default=65536)
    parser.add_argument("--decode-only", action="store_true")
    parser.add_argument("--harq-combine", action="store_true")
    parser.add_argument("--export-llr", action="store_true")
    parser.add_argument("--export-weights", type=int, nargs="*", default=[],
                        help="fairness queues of these weights export their LLRs")
    parser.add_argument("--outside-window", action="store_true",
                        help="failing_tenant: queue 0 writes its hard decisions outside its window")
    parser.add_argument("--heavy-jobs", type=int, default=12,
                        help="heavy_load: jobs of the heavy queue")
    parser.add_argument("--weights", type=int, nargs="*", default=[0, 1],
                        help="drr_zero: weight of each queue")
    parser.add_argument("--sizes", type=int, nargs="*", default=[40, 48, 104],
                        help="laps: K of the jobs, in turn")
    parser.add_argument("--fillers", type=int, nargs="*", default=[],
                        help="laps: filler bits of the jobs of queue 1, in turn")
    parser.add_argument("--laps", type=int, nargs=2, default=[20, 400],
                        help="laps: fewest and most laps of a job")
    parser.add_argument("--lap-budget", type=int, default=E_MAX,
                        help="laps: E above which a job takes the fewest laps")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    jf = JobFile(args.seed)
    PROFILES[args.profile](jf, args)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    jf.write(args.out)


if __name__ == "__main__":
    main()
