"""DCI encoding chain of 3GPP TS 38.212 sections 7.3.2 to 7.3.4 for the model's own vectors."""

import numpy as np

from . import construct, crc
from .tables import subblock_indices


def polar_transform(u):
    """x = u F^(x)n with F = [[1, 0], [1, 1]] and no bit reversal."""
    x = np.array(u, dtype=int, copy=True)
    size = len(x)
    half = 1
    while half < size:
        view = x.reshape(size // (2 * half), 2, half)
        view[:, 0, :] ^= view[:, 1, :]
        half *= 2
    return x


def interleave(c):
    """CRC interleaver: c'_k = c_pi(k)."""
    c = np.asarray(c, dtype=int)
    return c[construct.pi_table(len(c))]


def place(c_interleaved, code):
    """u vector with c' on the information set in ascending u order."""
    u = np.zeros(code["n"], dtype=int)
    u[code["info_set"]] = c_interleaved
    return u


def subblock_interleave(x):
    """y_i = d_J(i)."""
    return np.asarray(x)[subblock_indices(len(x))]


def bit_select(y, k, e):
    """Rate matching by repetition, puncturing or shortening (TS 38.212 section 5.4.1.2)."""
    n = len(y)
    how = construct.mode(k, e, n)
    if how == construct.REPETITION:
        return y[np.arange(e) % n]
    if how == construct.PUNCTURING:
        return y[n - e:]
    return y[:e]


def encode_dci(payload, rnti, e, code=None):
    """Rate-matched (unscrambled) bits of a DCI payload for E = e, with the steps kept."""
    payload = np.asarray(payload, dtype=int)
    if code is None:
        code = construct.construct(len(payload), e)
    c = crc.dci_attach(payload, rnti)
    u = place(interleave(c), code)
    x = polar_transform(u)
    y = subblock_interleave(x)
    bits = bit_select(y, code["k"], e)
    return {"c": c, "u": u, "x": x, "y": y, "e_bits": bits, "code": code}


def job_bits(payload, rnti, e, c_init):
    """Scrambled rate-matched bits of one job, as they are sent."""
    from .scramble import scramble_bits

    return scramble_bits(encode_dci(payload, rnti, e)["e_bits"], c_init)
