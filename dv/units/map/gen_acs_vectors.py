#!/usr/bin/env python3
"""Pair vectors for tb_map_acs, from two radix-2 steps of the model arithmetic."""

import argparse
import os
import random
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from tfmodel import codes, fixed  # noqa: E402

STATES = 16
A_MAX = 383
B_MIN = -128
B_MAX = 127
# distances steered onto level 1 and level 2: x1 and x2 of the best fit and
# their neighbours, the constant's threshold, a tie and the wrap point
TARGETS = [22, 58, 21, 23, 57, 59, 24, 25, 0, 4096]
COVERED = (22, 58)

# Word layout, most significant field first
FIELDS = [("first_a", 10), ("first_b", 8), ("second_a", 10), ("second_b", 8), ("init", 1),
          ("init_metrics", 208), ("expect_in", 208), ("expect_mid", 208),
          ("expect_metrics", 208)]
WORD_BITS = sum(width for _, width in FIELDS)
HEX_DIGITS = (WORD_BITS + 3) // 4


def branch_gamma(a, b):
    """gamma(u, p) at index 2 u + p."""
    return np.array([a + b, a, b, 0], dtype=np.int64)


class Step:
    """One radix-2 step of the 1.0 arithmetic, candidate 0 first."""

    def __init__(self, code, backward, correction):
        self.tr = codes.trellis(code)
        self.states = self.tr.states
        self.correction = correction
        if backward:
            self.source = self.tr.next
            self.label = 2 * np.arange(2)[None, :] + self.tr.parity
        else:
            self.source = self.tr.prev
            self.label = 2 * self.tr.prev_input + self.tr.prev_parity

    def candidates(self, vector, a, b):
        gamma = branch_gamma(a, b)
        return fixed.wrap13(vector[self.source] + gamma[self.label])

    def differences(self, vector, a, b):
        cand = self.candidates(vector, a, b)
        return fixed.signed13(cand[:, 0] - cand[:, 1])

    def apply(self, vector, a, b):
        cand = self.candidates(vector, a, b)
        return fixed.maxstar13(cand[:, 0], cand[:, 1], self.correction)


def pack(values):
    word = 0
    for name, width in FIELDS:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return "%0*x" % (HEX_DIGITS, word)


def vector_word(vector):
    word = 0
    for state in reversed(range(STATES)):
        word = (word << 13) | int(vector[state])
    return word


def draw_branch(rng):
    kind = rng.random()
    if kind < 0.25:
        return rng.choice([-A_MAX, A_MAX]), rng.choice([B_MIN, B_MAX])
    if kind < 0.35:
        return rng.choice([-A_MAX, A_MAX]), rng.randint(B_MIN, B_MAX)
    if kind < 0.45:
        return rng.randint(-A_MAX, A_MAX), rng.choice([B_MIN, B_MAX])
    return rng.randint(-A_MAX, A_MAX), rng.randint(B_MIN, B_MAX)


def draw_init(rng, states):
    kind = rng.random()
    vector = np.zeros(STATES, dtype=np.int64)
    if kind < 0.15:
        pass
    elif kind < 0.3:
        vector[:] = fixed.wrap13(-fixed.KNOWN_STATE_OFFSET)
        vector[0] = 0
    elif kind < 0.5:
        # any wrapped values, so compares wrap either way
        vector = np.array([rng.randrange(8192) for _ in range(STATES)], dtype=np.int64)
    else:
        # a realistic spread around a base anywhere on the circle
        base = rng.randrange(8192)
        spread = rng.choice([64, 256, 1024])
        vector = fixed.wrap13(np.array([base + rng.randint(-spread, spread)
                                        for _ in range(STATES)], dtype=np.int64))
    # the 8-state code leaves states 8 to 15 to the design
    if states == 8:
        vector[8:] = [rng.randrange(8192) for _ in range(8)]
    return vector


def steer(rng, vector, first_step, second_step, branches):
    """Moves source metrics so that one compare of the pair sees a chosen
    distance. A common shift of both sources of an intermediate state moves
    that state by exactly the shift, because max* commutes with it."""
    states = first_step.states
    first_a, first_b, second_a, second_b = branches
    target = rng.choice(TARGETS) * rng.choice([1, -1])
    vector = vector.copy()
    if rng.random() < 0.5:
        state = rng.randrange(states)
        source0, source1 = first_step.source[state]
        diff = first_step.differences(vector[:states], first_a, first_b)[state]
        vector[source0] = fixed.wrap13(vector[source0] + target - diff)
    else:
        state = rng.randrange(states)
        middle = first_step.apply(vector[:states], first_a, first_b)
        diff = second_step.differences(middle, second_a, second_b)[state]
        intermediate = second_step.source[state][0]
        for source in first_step.source[intermediate]:
            vector[source] = fixed.wrap13(vector[source] + target - diff)
    return vector


def generate(seed, code, correction, backward, pairs, init_rate, steer_rate):
    rng = random.Random(seed * 4 + backward)
    step = Step(code, backward, correction)
    states = step.states
    loop = [None, None]
    words = []
    hits = {(level, distance): 0 for level in (1, 2) for distance in COVERED}
    for index in range(pairs):
        segment = index % 2
        first_a, first_b = draw_branch(rng)
        if rng.random() < 0.1:
            # single step, fed as a pair with the second step at 0
            second_a, second_b = 0, 0
        else:
            second_a, second_b = draw_branch(rng)
        init = loop[segment] is None or rng.random() < init_rate
        init_vector = draw_init(rng, states)
        if init and rng.random() < steer_rate:
            for _ in range(rng.randint(1, 3)):
                init_vector = steer(rng, init_vector, step, step,
                                    (first_a, first_b, second_a, second_b))
        source = init_vector if init else loop[segment]

        middle = step.apply(source[:states], first_a, first_b)
        result = step.apply(middle, second_a, second_b)
        for level, diff in ((1, step.differences(source[:states], first_a, first_b)),
                            (2, step.differences(middle, second_a, second_b))):
            for distance in COVERED:
                hits[(level, distance)] += int(np.sum(np.abs(diff) == distance))

        full_middle = np.zeros(STATES, dtype=np.int64)
        full_result = np.zeros(STATES, dtype=np.int64)
        full_middle[:states] = middle
        full_result[:states] = result
        loop[segment] = full_result
        words.append(pack({
            "first_a": first_a, "first_b": first_b, "second_a": second_a,
            "second_b": second_b, "init": int(init),
            "init_metrics": vector_word(init_vector), "expect_in": vector_word(source),
            "expect_mid": vector_word(full_middle), "expect_metrics": vector_word(full_result),
        }))
    return words, hits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--code", choices=["lte", "ccsds"], required=True)
    parser.add_argument("--correction", type=int, choices=[0, 1, 2], required=True)
    parser.add_argument("--pairs", type=int, default=2000)
    parser.add_argument("--init-rate", type=float, default=0.1)
    parser.add_argument("--steer-rate", type=float, default=0.5)
    parser.add_argument("--out", required=True, help="folder for forward.hex and backward.hex")
    args = parser.parse_args()
    code = codes.CODE_LTE if args.code == "lte" else codes.CODE_CCSDS
    os.makedirs(args.out, exist_ok=True)
    missing = []
    for backward, name in ((0, "forward"), (1, "backward")):
        words, hits = generate(args.seed, code, args.correction, backward, args.pairs,
                               args.init_rate, args.steer_rate)
        with open(os.path.join(args.out, name + ".hex"), "w") as out:
            out.write("// generated by dv/units/map/gen_acs_vectors.py\n")
            out.write("\n".join(words) + "\n")
        summary = ", ".join("level %d at %d: %d" % (level, distance, count)
                            for (level, distance), count in sorted(hits.items()))
        print("%s: %s" % (name, summary))
        missing += ["%s level %d at %d" % (name, level, distance)
                    for (level, distance), count in hits.items() if count == 0]
    if missing:
        print("corner not reached: " + ", ".join(missing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
