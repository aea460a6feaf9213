#!/usr/bin/env python3
"""Eb/N0 sweep of the bit-true decoder against floating-point Log-MAP decoders."""

import argparse
import concurrent.futures as futures
import multiprocessing
import os
import sys
import time

# one thread per process, because the points run in parallel processes
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tfmodel import channel, codes, decoder, fixed, qpp_table  # noqa: E402

TARGET_FER = 1e-2

# The float decoders see the unquantized channel LLRs, so the gap includes the
# 8-bit input quantization.
DECODERS = ("fixed", "float_schedule", "float_block")

# Schedule options of the bit-true decoder, compared on the same frames with
# --schedules. Training lengths and the first-pass window are in steps.
SCHEDULES = {
    "window32": {"single_max": 0},
    "first_window64": {"single_max": 0, "first_window": 64},
    "beta_training32": {"single_max": 0, "beta_training": 32},
    "alpha_training32": {"single_max": 0, "alpha_training": 32},
    "training32": {"single_max": 0, "beta_training": 32, "alpha_training": 32},
    "first_window64_alpha_training32": {"single_max": 0, "first_window": 64, "alpha_training": 32},
    "window64": {"single_max": 0, "window": 64},
    "units4": {"units": 4, "single_max": 0},
    "segment_window": {"single_max": 0, "window": 1 << 13},
    "units4_first_window64": {"units": 4, "first_window": 64, "single_max": 0},
    "first_window128": {"single_max": 0, "first_window": 128},
    "split1_window64": {"single_max": 0, "split": 1, "window": 64},
    "split1_window128": {"single_max": 0, "split": 1, "window": 128},
    "single128": {"single_max": 128, "single_window": 128},
}


def run_point(args, ebn0, frames, rng, pi, f1, f2, names=DECODERS):
    """Frame errors of the named decoders on the same frames."""
    K = args.k
    job = decoder.Job(code=args.code, K=K, f1=f1, f2=f2, correction=args.correction,
                      scale=args.scale, cap=args.iterations)
    errors = dict.fromkeys(names, 0)
    done = 0
    while done < frames:
        count = min(args.batch, frames - done)
        bits = rng.integers(0, 2, (count, K))
        streams = codes.turbo_encode(bits, args.code, pi)
        llrs = [channel.bpsk_llr(s, ebn0, rng) for s in streams]
        runs = {
            "fixed": (decoder.FixedArithmetic(args.correction, args.scale),
                      decoder.Schedule.hardware(K), [channel.quantize(x) for x in llrs]),
            "float_schedule": (decoder.FloatArithmetic(args.scale / 16.0),
                               decoder.Schedule.hardware(K), llrs),
            "float_block": (decoder.FloatArithmetic(1.0), decoder.Schedule.full_block(K), llrs),
        }
        for name in args.schedules:
            runs["fixed_" + name] = (decoder.FixedArithmetic(args.correction, args.scale),
                                     decoder.Schedule.hardware(K, **SCHEDULES[name]),
                                     runs["fixed"][2])
        for name in names:
            arith, sched, inputs = runs[name]
            result = decoder.decode(job, *inputs, arith=arith, schedule=sched)
            errors[name] += int(np.any(result.hard != bits, axis=1).sum())
        done += count
        if args.point is not None:
            print("  %d frames %s" % (done, " ".join("%s=%d" % kv for kv in errors.items())),
                  flush=True)
    return errors


# sweep workers

WORKER = {}


def start_worker(args):
    f1, f2 = qpp_table.pair(args.k)
    WORKER.update(args=args, f1=f1, f2=f2, pi=codes.qpp_indices(args.k, f1, f2))


def batch_seed(seed, ebn0, batch):
    return [seed, int(round(ebn0 * 1000)), batch]


def run_batch(ebn0, batch):
    """Frame errors of every decoder in one batch of a point.

    Every batch draws from its own generator, seeded by the base seed, the
    Eb/N0 in mdB and the batch number, so the frames of a point do not depend
    on how the batches are spread over the processes.
    """
    w = WORKER
    rng = np.random.default_rng(batch_seed(w["args"].seed, ebn0, batch))
    return ebn0, batch, run_point(w["args"], ebn0, w["args"].batch, rng, w["pi"], w["f1"], w["f2"])


class Point:
    def __init__(self, ebn0):
        self.ebn0 = ebn0
        self.batches = 0
        self.frames = 0
        self.errors = dict.fromkeys(DECODERS, 0)
        self.refined = False
        self.failed = False

    def fer(self, name):
        return self.errors[name] / self.frames

    def add(self, errors, frames):
        for name, count in errors.items():
            self.errors[name] += count
        self.batches += 1
        self.frames += frames


class Sweep:
    def __init__(self, args, pool):
        self.args = args
        self.pool = pool
        self.grid = [float(x) for x in
                     np.round(np.arange(args.start, args.stop + args.step / 2, args.step), 3)]
        self.points = {}
        self.dropped = {}

    def rows(self):
        return [self.points[x] for x in sorted(self.points)]

    def bracket(self, name):
        """Two neighbouring points with FER at or above the target, then below."""
        rows = self.rows()
        for p0, p1 in zip(rows, rows[1:]):
            if p0.fer(name) >= TARGET_FER > p1.fer(name):
                return p0, p1
        return None

    def crossing(self, name):
        pair = self.bracket(name)
        if pair is None or pair[1].errors[name] == 0:
            return None
        p0, p1 = pair
        y0, y1 = np.log10(p0.fer(name)), np.log10(p1.fer(name))
        return p0.ebn0 + (np.log10(TARGET_FER) - y0) * (p1.ebn0 - p0.ebn0) / (y1 - y0)

    def coarse(self, ebn0s):
        """Coarse batches of new points, in parallel."""
        tasks = []
        for ebn0 in ebn0s:
            if ebn0 in self.dropped:
                self.points[ebn0] = self.dropped.pop(ebn0)
                continue
            self.points[ebn0] = Point(ebn0)
            tasks += [(ebn0, b) for b in range(self.args.coarse_batches)]
        if not tasks:
            return
        for ebn0, _, errors in self.pool.map(run_batch, *zip(*tasks)):
            self.points[ebn0].add(errors, self.args.batch)
        for ebn0 in sorted({ebn0 for ebn0, _ in tasks}):
            point = self.points[ebn0]
            print("coarse %.2f dB %d frames %s" % (ebn0, point.frames, point.errors), flush=True)

    def coarse_sweep(self):
        """Coarse points from the start up to the first where every decoder is below the target.

        Points beyond that one are dropped, so the set does not depend on the
        number of processes.
        """
        wave = max(1, -(-self.args.jobs // self.args.coarse_batches))
        index = 0
        while index < len(self.grid):
            self.coarse(self.grid[index:index + wave])
            index += wave
            for x in self.grid[:index]:
                if all(self.points[x].fer(n) < TARGET_FER for n in DECODERS):
                    for y in self.grid[self.grid.index(x) + 1:index]:
                        self.dropped[y] = self.points.pop(y)
                    return

    def needs(self, point):
        return any(point.errors[n] < self.args.min_errors for n in DECODERS)

    def refine(self, targets):
        """More batches at the targets until every decoder has min_errors there.

        Batches are sent ahead of the count, to the point with the most work
        left, and the count stops at the first batch that meets the rule, so
        the result is that of a serial run.
        """
        args = self.args
        limit = -(-args.max_frames // args.batch)
        sent = {p.ebn0: p.batches for p in targets}
        pending = {p.ebn0: {} for p in targets}
        running = set()
        open_points = [p for p in targets if self.needs(p)]
        for point in targets:
            point.refined = True

        def work_left(point):
            left = 0.0
            for name in DECODERS:
                missing = args.min_errors - point.errors[name]
                if missing > 0:
                    rate = (point.errors[name] + 1) / (point.frames + args.batch)
                    left = max(left, missing / rate / args.batch)
            return left - (sent[point.ebn0] - point.batches)

        while open_points or running:
            while len(running) < args.jobs:
                ready = [p for p in open_points if sent[p.ebn0] < limit]
                if not ready:
                    break
                point = max(ready, key=work_left)
                running.add(self.pool.submit(run_batch, point.ebn0, sent[point.ebn0]))
                sent[point.ebn0] += 1
            finished, running = futures.wait(running, return_when=futures.FIRST_COMPLETED)
            for future in finished:
                ebn0, batch, errors = future.result()
                point = self.points[ebn0]
                if point not in open_points:
                    continue
                pending[ebn0][batch] = errors
                while point.batches in pending[ebn0] and self.needs(point):
                    point.add(pending[ebn0].pop(point.batches), args.batch)
                    if point.batches % 10 == 0:
                        print("  %.2f dB %d frames %s" % (ebn0, point.frames, point.errors),
                              flush=True)
                if not self.needs(point):
                    open_points.remove(point)
                    print("fine %.2f dB %d frames %s" % (ebn0, point.frames, point.errors),
                          flush=True)
                elif point.batches >= limit:
                    open_points.remove(point)
                    point.failed = True
                    print("fine %.2f dB stopped at %d frames %s"
                          % (ebn0, point.frames, point.errors), flush=True)

    def run(self):
        """Refine bracketing points, lowest first, until the brackets stay where they are.

        One point is refined at a time, with all processes on its batches,
        because a refined point often moves a bracket and frees its neighbour.
        """
        self.coarse_sweep()
        while True:
            targets = []
            for name in DECODERS:
                pair = self.bracket(name)
                if pair is None:
                    rows = self.rows()
                    if rows[0].fer(name) < TARGET_FER:
                        return "%s is below FER %.0e at %.2f dB" % (name, TARGET_FER,
                                                                   rows[0].ebn0)
                    above = [x for x in self.grid if x > rows[-1].ebn0]
                    if not above:
                        return "%s does not reach FER %.0e by %.2f dB" % (name, TARGET_FER,
                                                                         rows[-1].ebn0)
                    self.coarse([above[0]])
                    break
                targets += [p for p in pair if not p.refined]
            else:
                if not targets:
                    break
                self.refine([min(targets, key=lambda p: p.ebn0)])
        short = sorted({p.ebn0 for name in DECODERS for p in self.bracket(name) if p.failed})
        if short:
            return "fewer than %d errors in %d frames at %s dB" % (
                self.args.min_errors, self.args.max_frames, ", ".join("%.2f" % x for x in short))
        return None


def sweep(args):
    started = time.time()
    f1, f2 = qpp_table.pair(args.k)
    context = multiprocessing.get_context("spawn")
    with futures.ProcessPoolExecutor(args.jobs, mp_context=context, initializer=start_worker,
                                     initargs=(args,)) as pool:
        run = Sweep(args, pool)
        problem = run.run()

    lines = ["K %d, code %d, %d iterations, correction %d, scale %d, QPP (%d, %d)"
             % (args.k, args.code, args.iterations, args.correction, args.scale, f1, f2),
             "seed %d, batches of %d frames, at least %d frame errors per decoder at a "
             "bracketing point, at most %d frames" % (args.seed, args.batch, args.min_errors,
                                                      args.max_frames),
             "",
             "Eb/N0  frames  " + "  ".join("%-24s" % (n + " errors (FER)") for n in DECODERS)]
    for point in run.rows():
        lines.append("%5.2f  %6d  " % (point.ebn0, point.frames) + "  ".join(
            "%-24s" % ("%d (%.3e)" % (point.errors[n], point.fer(n))) for n in DECODERS)
            + ("  refined" if point.refined else "") + ("  short" if point.failed else ""))
    lines.append("")
    cross = {name: run.crossing(name) for name in DECODERS}
    for name in DECODERS:
        pair = run.bracket(name)
        lines.append("%-15s FER %.0e at %s dB, between %s" % (
            name, TARGET_FER, "n/a" if cross[name] is None else "%.3f" % cross[name],
            "n/a" if pair is None else "%.2f and %.2f dB" % (pair[0].ebn0, pair[1].ebn0)))
    gaps = {}
    for ref in ("float_block", "float_schedule"):
        if cross["fixed"] is not None and cross[ref] is not None:
            gaps[ref] = cross["fixed"] - cross[ref]
            lines.append("gap of fixed to %s: %.3f dB" % (ref, gaps[ref]))
        else:
            lines.append("gap of fixed to %s: not resolved" % ref)
    if problem is None and "float_block" not in gaps:
        problem = "crossing not resolved"
    if problem is None and gaps["float_block"] > args.limit:
        problem = "gap %.3f dB is above %.2f dB" % (gaps["float_block"], args.limit)
    lines.append("result: %s" % ("pass, gap at most %.2f dB" % args.limit if problem is None
                                 else "FAIL, " + problem))
    lines.append("run time %.0f s with %d processes" % (time.time() - started, args.jobs))
    text = "\n".join(lines)
    print(text)
    if args.report:
        with open(args.report, "w") as out:
            out.write(text + "\n")
    return problem is None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--code", type=int, choices=[0, 1], default=codes.CODE_LTE)
    parser.add_argument("--iterations", type=int, default=6)
    parser.add_argument("--correction", type=int, default=fixed.CORR_BESTFIT)
    parser.add_argument("--scale", type=int, default=16)
    parser.add_argument("--start", type=float, default=0.5)
    parser.add_argument("--stop", type=float, default=2.0)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--batch", type=int, default=400)
    parser.add_argument("--coarse-batches", type=int, default=1,
                        help="batches per point of the coarse sweep")
    parser.add_argument("--min-errors", type=int, default=100,
                        help="frame errors of every decoder at a bracketing point")
    parser.add_argument("--max-frames", type=int, default=60000,
                        help="frames at which a bracketing point gives up")
    parser.add_argument("--limit", type=float, default=0.1,
                        help="largest gap to the full-block reference in dB")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--report", default=None)
    parser.add_argument("--frames", type=int, default=3000, help="frames of a --point run")
    parser.add_argument("--schedules", default="",
                        help="comma-separated schedule options to compare: "
                        + ", ".join(SCHEDULES))
    parser.add_argument("--point", type=float, default=None,
                        help="run --frames frames at this Eb/N0 only and print the errors")
    parser.add_argument("--options-only", action="store_true",
                        help="with --point, run only the schedule options")
    parser.add_argument("--with-reference", action="store_true",
                        help="with --options-only, run float_block too")
    args = parser.parse_args()
    args.schedules = [n for n in args.schedules.split(",") if n]
    for name in args.schedules:
        if name not in SCHEDULES:
            parser.error("unknown schedule %s" % name)
    if args.schedules and args.point is None:
        parser.error("--schedules needs --point")

    if args.point is None:
        sys.exit(0 if sweep(args) else 1)

    rng = np.random.default_rng(args.seed)
    f1, f2 = qpp_table.pair(args.k)
    pi = codes.qpp_indices(args.k, f1, f2)
    names = ["float_block", "float_schedule", "fixed"]
    if args.options_only:
        names = ["float_block"] if args.with_reference else []
    names += ["fixed_" + n for n in args.schedules]
    errors = run_point(args, args.point, args.frames, rng, pi, f1, f2, names)
    print("point %.2f dB frames %d seed %d %s" % (args.point, args.frames, args.seed,
                                                " ".join("%s=%d" % kv for kv in errors.items())))


if __name__ == "__main__":
    main()
