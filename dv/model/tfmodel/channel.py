"""BPSK over AWGN and channel LLR quantization."""

import numpy as np

from . import fixed


def noise_sigma(ebn0_db, rate):
    return np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def bpsk_llr(bits, ebn0_db, rng, rate=1.0 / 3.0):
    """Exact channel LLRs 2y / sigma^2 of bits sent as 1 - 2b."""
    sigma = noise_sigma(ebn0_db, rate)
    y = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    y = y + sigma * rng.standard_normal(y.shape)
    return 2.0 * y / sigma ** 2


def quantize(llr, frac_bits=fixed.FRAC_BITS, limit=fixed.LLR_MAX):
    """Round half up to the 8-bit format and saturate."""
    q = np.floor(np.asarray(llr) * (1 << frac_bits) + 0.5).astype(np.int64)
    return fixed.sat(q, limit)
