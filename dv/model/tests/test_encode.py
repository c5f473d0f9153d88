"""Encoder, rate matching and rate recovery, against py3gpp where it applies."""

import sys
from pathlib import Path

import numpy as np
import py3gpp

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import channel, construct, encode, rate_recovery, scramble  # noqa: E402
from cmrmodel.tables import subblock_indices  # noqa: E402


def test_encoder_against_py3gpp_at_512():
    generator = channel.rng("encoder_512")
    for a in (12, 24, 40, 64, 99, 140):
        for e in (512, 513, 864, 1728):
            payload = generator.integers(0, 2, a)
            result = encode.encode_dci(payload, 0x4601, e)
            assert result["code"]["n"] == 512
            x = py3gpp.nrPolarEncode(result["c"], e, nmax=9, iil=True)
            assert np.array_equal(result["x"], x)
            assert np.array_equal(result["e_bits"], py3gpp.nrRateMatchPolar(x, a + 24, e))


def test_rate_matching_against_py3gpp_below_512():
    # py3gpp's rate matching works for any N up to E
    generator = channel.rng("encoder_256")
    for a, e in ((12, 270), (16, 280), (12, 256)):
        payload = generator.integers(0, 2, a)
        result = encode.encode_dci(payload, 0xFFFF, e)
        assert result["code"]["n"] == 256 and result["code"]["mode"] == construct.REPETITION
        assert np.array_equal(result["e_bits"], py3gpp.nrRateMatchPolar(result["x"], a + 24, e))


def test_shortened_bits_are_zero():
    generator = channel.rng("shortening")
    for a, e in ((24, 108), (71, 216), (140, 216), (100, 200)):
        payload = generator.integers(0, 2, a)
        result = encode.encode_dci(payload, 0x4601, e)
        assert result["code"]["mode"] == construct.SHORTENING
        assert not result["y"][e:].any()


def test_rate_recovery_against_py3gpp():
    generator = channel.rng("recovery")
    for k, e in ((64, 512), (64, 864), (164, 1728), (36, 270)):
        n = 1 << construct.n_log(k, e)
        soft = generator.integers(-32, 32, e)
        c_init = int(generator.integers(0, 1 << 31))
        llr = rate_recovery.recover(soft, c_init, k, e, n)
        descrambled = scramble.descramble_soft(np.clip(soft, -31, 31), c_init)
        reference = py3gpp.nrRateRecoverPolar(descrambled.astype(float), k, n, discardRepetition=False)
        assert np.array_equal(np.clip(reference, -127, 127), llr[:n])
        assert not llr[n:].any()


def test_rate_recovery_rules():
    # puncturing: the first N - E sub-block positions read 0
    k, e = 36, 108
    n = 1 << construct.n_log(k, e)
    assert construct.mode(k, e, n) == construct.PUNCTURING
    llr = rate_recovery.recover(np.full(e, 5), 0, k, e, n)
    pattern = subblock_indices(n)
    assert not llr[pattern[: n - e]].any()
    sign = np.where(scramble.prbs(0, e) == 1, -5, 5)
    assert np.array_equal(llr[pattern[n - e:]], sign)

    # shortening: the last N - E sub-block positions read +127
    k = 48
    assert construct.mode(k, e, n) == construct.SHORTENING
    llr = rate_recovery.recover(np.full(e, -32), 0, k, e, n)
    assert (llr[pattern[e:]] == 127).all()
    assert np.array_equal(llr[pattern[:e]], np.where(scramble.prbs(0, e) == 1, 31, -31))


def test_saturation_order():
    # six copies of +31 saturate at 127 before the seventh copy of -31 arrives
    k, e, n = 36, 7 * 512, 512
    c_init = 0x4601
    sequence = scramble.prbs(c_init, e)
    soft = np.where(sequence == 1, -31, 31)
    soft[6 * n:] = -soft[6 * n:]
    llr = rate_recovery.recover(soft, c_init, k, e, n)
    assert (llr[:n] == 127 - 31).all()

    # -32 is clamped to -31 before descrambling
    soft = np.where(sequence == 1, 31, -32)[: 2 * n]
    llr = rate_recovery.recover(soft, c_init, k, 2 * n, n)
    assert (llr[:n] == -62).all()
