"""Tables, CRC and scrambling against py3gpp and the generated constant package."""

import re
import sys
from pathlib import Path

import numpy as np
from py3gpp import nrCRCEncode, nrPRBS
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import construct, crc, scramble, tables  # noqa: E402

REPO = Path(__file__).resolve().parents[3]
RNTIS = [0x4601, 0xFFFF, 0x0000, 0x8001, 0x1234]


def test_reliability_matches_ranking():
    for n_log in range(5, 10):
        n = 1 << n_log
        order = tables.reliability(n)
        assert sorted(order.tolist()) == list(range(n))
        for k in sorted({1, 12, min(36, n), min(64, n), min(100, n), min(164, n)}):
            _, info = generate_5g_ranking(k, n)
            assert np.array_equal(np.sort(order[n - k:]), info)


def test_crc_interleaver():
    assert len(tables.CRC_INTERLEAVER_MAX) == 164
    assert sorted(tables.CRC_INTERLEAVER_MAX.tolist()) == list(range(164))
    for k in range(36, 165):
        pattern = tables.crc_interleaver(k)
        assert sorted(pattern.tolist()) == list(range(k))


def test_subblock_pattern():
    for n_log in range(5, 10):
        n = 1 << n_log
        assert np.array_equal(tables.subblock_indices(n), subblock_interleaving(np.arange(n)))


def test_crc24c_polynomial():
    # D^24 + D^23 + D^21 + D^20 + D^17 + D^15 + D^13 + D^12 + D^8 + D^4 + D^2 + D + 1
    terms = [24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0]
    assert tables.CRC24C_POLY == sum(1 << t for t in terms)


def test_dci_crc_against_py3gpp():
    generator = np.random.default_rng(11)
    for a in (12, 13, 40, 64, 100, 139, 140):
        for rnti in RNTIS:
            payload = generator.integers(0, 2, a)
            reference = nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload]), "24C", mask=rnti)[:, 0]
            c = crc.dci_attach(payload, rnti)
            assert np.array_equal(reference[24:], c)
            assert crc.dci_check(c, rnti)
            assert not crc.dci_check(c, rnti ^ 0x0100)
            assert crc.syndrome(c) == crc.rows_to_int(crc.rnti_rows(rnti))


def test_rnti_scrambles_msb_first():
    payload = np.zeros(40, dtype=int)
    plain = crc.dci_crc(payload, 0)
    scrambled = crc.dci_crc(payload, 0x4601)
    difference = plain ^ scrambled
    # 0x4601 = 0100 0110 0000 0001: p_9, p_13, p_14 and p_23
    assert np.flatnonzero(difference).tolist() == [9, 13, 14, 23]


def _gold_reference(c_init, length):
    # 3GPP TS 38.211 section 5.2.1, written out independently of py3gpp
    nc = 1600
    x1 = [1] + [0] * 30
    x2 = [(c_init >> i) & 1 for i in range(31)]
    for n in range(nc + length):
        x1.append((x1[n + 3] + x1[n]) % 2)
        x2.append((x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) % 2)
    return np.array([(x1[n + nc] + x2[n + nc]) % 2 for n in range(length)])


def test_prbs_against_independent_lfsr():
    for c_init in (0, 1, 0x4601, (1 << 31) - 1, 123456789):
        assert np.array_equal(scramble.prbs(c_init, 300), _gold_reference(c_init, 300))
        assert np.array_equal(scramble.prbs(c_init, 300), nrPRBS(c_init, 300).astype(int))


def _const_array(text, name):
    match = re.search(name + r"\s*\[[^\]]*\]\s*=\s*'\{(.*?)\};", text, re.S)
    assert match, f"{name} missing from the constant package"
    values = []
    for word in match.group(1).split(","):
        literal = word.strip().split("'")[1]
        values.append(int(literal[1:], 16 if literal[0] == "h" else 10))
    return values


def test_constant_package_agrees():
    path = REPO / "rtl" / "common" / "cmr_const_pkg.sv"
    assert path.exists(), "generated constant package not found"
    text = path.read_text()
    assert _const_array(text, "CMR_Q_REL") == tables.reliability(512).tolist()
    assert _const_array(text, "CMR_PI_IL_MAX") == tables.CRC_INTERLEAVER_MAX.tolist()
    assert _const_array(text, "CMR_SBI_PERM") == tables.SUBBLOCK_PATTERN.tolist()
    poly = re.search(r"CMR_CRC24C_POLY\s*=\s*24'h([0-9a-fA-F]+)", text)
    assert poly and int(poly.group(1), 16) == tables.CRC24C_POLY & 0xFFFFFF
    init = _const_array(text, "CMR_CRC_INIT")
    for a in range(12, 141):
        assert init[a] == construct.crc_init(a), a
