"""QPP coefficient pairs used by the vector generators."""

from . import codes

# pairs of the LTE interleaver table for a few block lengths
KNOWN_PAIRS = {
    40: (3, 10),
    1024: (31, 64),
    6144: (263, 480),
}


def pair(K):
    """A valid (f1, f2) for K, from the table or found by search."""
    if K in KNOWN_PAIRS:
        f1, f2 = KNOWN_PAIRS[K]
        if codes.is_permutation(codes.qpp_indices(K, f1, f2), K):
            return f1, f2
    return codes.find_qpp(K)
