"""QPSK over AWGN and 6-bit soft-bit quantization on named seeds."""

import zlib

import numpy as np

CH_MIN = -32
CH_MAX = 31

# One unit of exact LLR is SOFT_SCALE soft-bit steps. Of the scales 2, 4, 8 and
# 16, 8 gave the fewest block errors at A = 40 (AL 8 at -7.5 dB and AL 16 at
# -10.5 dB, 400 frames each).
SOFT_SCALE = 8.0


def rng(name):
    """NumPy generator whose seed is the CRC-32 of a fixed name."""
    return np.random.default_rng(zlib.crc32(name.encode()))


def qpsk_awgn_llr(bits, snr_db, generator):
    """Exact LLRs of bits sent as unit-energy QPSK over AWGN at Es/N0 = snr_db.

    Bit 2i goes on I and bit 2i+1 on Q, as in 3GPP TS 38.211 section 5.1.3.
    An odd count is padded with a bit that is then dropped.
    """
    bits = np.asarray(bits, dtype=int)
    padded = np.concatenate([bits, np.zeros(len(bits) % 2, dtype=int)])
    n0 = 10.0 ** (-snr_db / 10.0)
    amplitude = (1 - 2 * padded) / np.sqrt(2.0)
    noise = generator.normal(0.0, np.sqrt(n0 / 2.0), len(padded))
    received = amplitude + noise
    llr = 4.0 * received / (np.sqrt(2.0) * n0)
    return llr[: len(bits)]


def quantize(llr, scale=SOFT_SCALE):
    """6-bit two's-complement soft bits: round(scale * llr) clipped to -32..31."""
    return np.clip(np.rint(scale * np.asarray(llr)), CH_MIN, CH_MAX).astype(np.int64)


def noiseless(bits, amplitude=CH_MAX):
    """Soft bits of error-free reception: +amplitude for 0, -amplitude for 1."""
    return np.where(np.asarray(bits, dtype=int) == 1, -amplitude, amplitude).astype(np.int64)
