"""Floating-point CA-SCL baseline against py3gpp's SC decoder."""

import sys
from pathlib import Path

import numpy as np
import py3gpp

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import channel, construct, encode, float_scl  # noqa: E402

RNTI = 0x4601


def _frames(name, count, a=40):
    generator = channel.rng(name)
    for index in range(count):
        al = (8, 16)[index % 2]
        e = 108 * al
        snr = (-9.0, -7.0, -5.0)[index % 3] - 3.0 * (al == 16)
        payload = generator.integers(0, 2, a)
        sent = encode.encode_dci(payload, RNTI, e)
        llr = channel.qpsk_awgn_llr(sent["e_bits"], snr, generator)
        recovered = py3gpp.nrRateRecoverPolar(llr, a + 24, 512, discardRepetition=False)
        yield payload, sent, recovered, e


def test_list_of_one_equals_py3gpp_sc():
    agree = 0
    wrong = 0
    for payload, sent, recovered, e in _frames("float_sc", 300):
        code = construct.construct(len(payload), e)
        reference = py3gpp.nrPolarDecode(recovered, code["k"], e, 8, iil=True)
        mine = float_scl.decode_sc_bits(recovered, code)
        agree += np.array_equal(reference, mine)
        wrong += not np.array_equal(reference, sent["c"])
    assert agree == 300
    # the frames must be noisy enough that SC makes errors
    assert wrong >= 30, wrong


def test_list_of_eight_beats_sc():
    list_errors = 0
    sc_errors = 0
    for payload, sent, recovered, e in _frames("float_scl8", 120):
        code = construct.construct(len(payload), e)
        decoded, index = float_scl.decode_dci(recovered, code, [RNTI])
        list_errors += decoded is None or not np.array_equal(decoded, payload)
        sc_errors += not np.array_equal(float_scl.decode_sc_bits(recovered, code), sent["c"])
    assert list_errors < sc_errors, (list_errors, sc_errors)


def test_list_keeps_noise_free_frame():
    generator = channel.rng("float_clean")
    for a, e in ((12, 108), (40, 216), (84, 432), (140, 864)):
        payload = generator.integers(0, 2, a)
        code = construct.construct(a, e)
        bits = encode.encode_dci(payload, RNTI, e, code)["x"]
        decoded, index = float_scl.decode_dci(1.0 - 2.0 * bits, code, [0x1111, RNTI])
        assert index == 1 and np.array_equal(decoded, payload)


def test_list_of_sixteen_against_eight():
    errors = {8: 0, 16: 0}
    worse = 0
    for payload, sent, recovered, e in _frames("float_scl16", 120):
        code = construct.construct(len(payload), e)
        ok = {}
        for size in errors:
            decoded, _ = float_scl.decode_dci(recovered, code, [RNTI], size)
            ok[size] = decoded is not None and np.array_equal(decoded, payload)
            errors[size] += not ok[size]
        worse += ok[8] and not ok[16]
    assert errors[8] >= 5, errors
    assert errors[16] <= errors[8] and worse <= 1, (errors, worse)


def test_list_of_sixteen_keeps_sixteen_paths():
    generator = channel.rng("float_sixteen")
    a, e = 40, 864
    payload = generator.integers(0, 2, a)
    code = construct.construct(a, e)
    bits = encode.encode_dci(payload, RNTI, e, code)["x"]
    u, metric = float_scl.decode(2.0 - 4.0 * bits, code["frozen"], 16)
    assert u.shape == (16, code["n"]) and metric[0] == 0.0
    assert list(metric) == sorted(metric) and metric[1] > 0.0
    decoded, index = float_scl.decode_dci(2.0 - 4.0 * bits, code, [RNTI], 16)
    assert index == 0 and np.array_equal(decoded, payload)
