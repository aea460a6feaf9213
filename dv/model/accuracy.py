#!/usr/bin/env python3
"""Eb/N0 sweep of the bit-true decoder against floating-point Log-MAP decoders."""

import argparse
import os
import sys
import time

import numpy as np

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


def fer(point, name):
    return point[name] / point.get(name + "_frames", point["frames"])


def crossing(points, name):
    """Eb/N0 where FER reaches the target, interpolated in log FER."""
    rows = sorted(points.items())
    for (x0, p0), (x1, p1) in zip(rows, rows[1:]):
        fer0 = fer(p0, name)
        fer1 = fer(p1, name)
        if fer0 >= TARGET_FER > fer1:
            if fer1 == 0:
                return None
            y0, y1 = np.log10(fer0), np.log10(fer1)
            return x0 + (np.log10(TARGET_FER) - y0) * (x1 - x0) / (y1 - y0)
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--k", type=int, default=1024)
    parser.add_argument("--code", type=int, choices=[0, 1], default=codes.CODE_LTE)
    parser.add_argument("--iterations", type=int, default=6)
    parser.add_argument("--correction", type=int, default=fixed.CORR_BESTFIT)
    parser.add_argument("--scale", type=int, default=16)
    parser.add_argument("--start", type=float, default=0.3)
    parser.add_argument("--stop", type=float, default=1.6)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--coarse-frames", type=int, default=400)
    parser.add_argument("--frames", type=int, default=3000,
                        help="frames of the points next to the crossing")
    parser.add_argument("--batch", type=int, default=400)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--report", default=None)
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

    started = time.time()
    rng = np.random.default_rng(args.seed)
    f1, f2 = qpp_table.pair(args.k)
    pi = codes.qpp_indices(args.k, f1, f2)
    if args.point is not None:
        names = ["float_block", "float_schedule", "fixed"]
        if args.options_only:
            names = ["float_block"] if args.with_reference else []
        names += ["fixed_" + n for n in args.schedules]
        errors = run_point(args, args.point, args.frames, rng, pi, f1, f2, names)
        print("point %.2f dB frames %d seed %d %s" % (args.point, args.frames, args.seed,
                                                    " ".join("%s=%d" % kv for kv in errors.items())))
        return
    grid = np.round(np.arange(args.start, args.stop + args.step / 2, args.step), 3)

    # coarse pass over the whole grid, stopping once every decoder is clean
    points = {}
    for ebn0 in grid:
        errors = run_point(args, ebn0, args.coarse_frames, rng, pi, f1, f2)
        points[ebn0] = dict(errors, frames=args.coarse_frames)
        print("coarse %.2f dB %s" % (ebn0, errors), flush=True)
        if all(errors[name] == 0 for name in DECODERS):
            break

    # more frames at the two points that bracket each decoder's crossing, again
    # when the added frames move the bracket
    for _ in range(3):
        moved = False
        for name in DECODERS:
            rows = sorted(points.items())
            for (x0, p0), (x1, p1) in zip(rows, rows[1:]):
                if fer(p0, name) >= TARGET_FER > fer(p1, name):
                    for ebn0, point in ((x0, p0), (x1, p1)):
                        frames = point["frames"]
                        if point.get(name + "_frames", frames) < args.frames:
                            extra = run_point(args, ebn0, args.frames - frames, rng, pi, f1, f2,
                                              (name,))
                            point[name] += extra[name]
                            point[name + "_frames"] = args.frames
                            moved = True
                            print("fine %.2f dB %s %d errors in %d frames"
                                  % (ebn0, name, point[name], args.frames), flush=True)
                    break
        if not moved:
            break

    lines = ["K %d, code %d, %d iterations, correction %d, scale %d, QPP (%d, %d), seed %d"
             % (args.k, args.code, args.iterations, args.correction, args.scale, f1, f2,
                args.seed),
             "Eb/N0   " + "   ".join("%-22s" % (n + " FER (frames)") for n in DECODERS)]
    for ebn0, point in sorted(points.items()):
        lines.append("%5.2f   " % ebn0 + "   ".join(
            "%-22s" % ("%.3e (%d)" % (fer(point, n), point.get(n + "_frames", point["frames"])))
            for n in DECODERS))
    cross = {name: crossing(points, name) for name in DECODERS}
    for name in DECODERS:
        lines.append("FER %.0e at %s dB for %s" % (
            TARGET_FER, "n/a" if cross[name] is None else "%.3f" % cross[name], name))
    for ref in ("float_block", "float_schedule"):
        if cross["fixed"] is not None and cross[ref] is not None:
            lines.append("gap of fixed to %s: %.3f dB" % (ref, cross["fixed"] - cross[ref]))
        else:
            lines.append("gap of fixed to %s: not resolved" % ref)
    lines.append("run time %.0f s" % (time.time() - started))
    text = "\n".join(lines)
    print(text)
    if args.report:
        with open(args.report, "w") as out:
            out.write(text + "\n")
    if any(v is None for v in cross.values()):
        print("FAIL crossing not resolved")
        sys.exit(1)


if __name__ == "__main__":
    main()
