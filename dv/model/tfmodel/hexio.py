"""Hex text files of fixed-width fields."""

import numpy as np


def pack(fields):
    """Concatenate (value, width) pairs, the first pair most significant."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def write_words(path, words, digits):
    with open(path, "w") as out:
        for word in words:
            out.write("%0*x\n" % (digits, word))


def read_words(path):
    with open(path) as src:
        return [int(line, 16) for line in src if line.strip()]


def vector_word(values, width):
    """State vector as one integer, state s at [width*s +: width]."""
    word = 0
    for s, v in enumerate(np.asarray(values).ravel()):
        word |= (int(v) & ((1 << width) - 1)) << (width * s)
    return word
