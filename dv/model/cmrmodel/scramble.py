"""PDCCH scrambling sequence (3GPP TS 38.211 sections 5.2.1 and 7.3.2.3), from py3gpp."""

from functools import lru_cache

import numpy as np
from py3gpp import nrPRBS


@lru_cache(maxsize=64)
def _sequence(c_init, length):
    return tuple(int(v) for v in nrPRBS(int(c_init), int(length)))


def prbs(c_init, length):
    """Gold sequence c(0..length-1) of c_init."""
    return np.array(_sequence(c_init, length), dtype=int)


def scramble_bits(bits, c_init):
    """Rate-matched bits XOR c(n), restarted at the job's first bit."""
    bits = np.asarray(bits, dtype=int)
    return bits ^ prbs(c_init, len(bits))


def descramble_soft(soft, c_init):
    """Soft bits with the sign inverted where c(n) = 1."""
    soft = np.asarray(soft, dtype=np.int64)
    return np.where(prbs(c_init, len(soft)) == 1, -soft, soft)
