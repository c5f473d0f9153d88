"""Code construction: N, pre-freezing, information set, node list and CRC tables."""

import math
import sys
from pathlib import Path

import numpy as np
from py3gpp.helper import generate_5g_ranking

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import construct as cc  # noqa: E402
from cmrmodel import crc, encode  # noqa: E402
from cmrmodel.tables import subblock_indices  # noqa: E402


def _n_log_text(k, e):
    # TS 38.212 section 5.3.1 as written, in floating point
    ceil_log_e = math.ceil(math.log2(e))
    if e <= (9 / 8) * 2 ** (ceil_log_e - 1) and k / e < 9 / 16:
        n1 = ceil_log_e - 1
    else:
        n1 = ceil_log_e
    n2 = math.ceil(math.log2(k / (1 / 8)))
    return max(min(n1, n2, 9), 5)


def test_n_log_rule():
    for k in range(12, 200):
        for e in range(k, 1800):
            assert cc.n_log(k, e) == _n_log_text(k, e), (k, e)


def test_n_log_for_jobs():
    for al, expected in ((1, 7), (2, 8), (4, 9), (8, 9), (16, 9)):
        for a in range(12, 141):
            if a + 24 <= 108 * al:
                assert cc.n_log(a + 24, 108 * al) == expected


def test_prefrozen_rules():
    for k, e in ((36, 108), (47, 108), (48, 108), (64, 216), (94, 216), (95, 216), (164, 432),
                 (64, 300), (64, 400), (64, 511)):
        n = 1 << cc.n_log(k, e)
        pre = set(cc.prefrozen_set(k, e, n).tolist())
        pattern = subblock_indices(n)
        how = cc.mode(k, e, n)
        if how == cc.PUNCTURING:
            assert 16 * k <= 7 * e
            assert set(pattern[: n - e].tolist()) <= pre
            low = math.ceil(3 * n / 4 - e / 2) if e >= 3 * n / 4 else math.ceil(9 * n / 16 - e / 4)
            assert set(range(low)) <= pre
            assert pre == set(pattern[: n - e].tolist()) | set(range(low))
        elif how == cc.SHORTENING:
            assert pre == set(pattern[e:].tolist())
        info = cc.information_set(k, e, n)
        assert len(info) == k and not (set(info.tolist()) & pre)


def test_information_set_without_prefreezing():
    # repetition with N below 512, where py3gpp's ranking applies directly
    for k, e in ((36, 270), (40, 280), (36, 512), (100, 864), (164, 1728)):
        n = 1 << cc.n_log(k, e)
        assert cc.mode(k, e, n) == cc.REPETITION
        _, info = generate_5g_ranking(k, n)
        assert np.array_equal(cc.information_set(k, e, n), info)


def _check_nodes(frozen, nodes):
    position = 0
    for kind, size_log, start, k0 in nodes:
        size = 1 << size_log
        assert start == position and start % size == 0
        assert k0 == int(len(frozen[:start]) - frozen[:start].sum())
        part = frozen[start:start + size]
        if kind == cc.NODE_R0:
            assert part.all()
        elif kind == cc.NODE_R1:
            assert not part.any() and size <= 32
        elif kind == cc.NODE_REP:
            assert 2 <= size <= 32 and part[:-1].all() and not part[-1]
        else:
            assert 4 <= size <= 32 and part[0] and not part[1:].any()
        position += size
    assert position == len(frozen)


def test_node_list_classification():
    generator = np.random.default_rng(3)
    for _ in range(200):
        n = 1 << int(generator.integers(5, 10))
        frozen = (generator.random(n) < generator.random()).astype(int)
        _check_nodes(frozen, cc.node_list(frozen))
    for a in (12, 40, 140):
        for al in (1, 2, 4, 8, 16):
            if a + 24 <= 108 * al:
                code = cc.construct(a, 108 * al)
                _check_nodes(code["frozen"], code["nodes"])


def test_node_list_order_of_rules():
    # all information in 64 positions splits, 32 positions give rate-1
    assert cc.node_list(np.zeros(64, dtype=int)) == [(cc.NODE_R1, 5, 0, 0), (cc.NODE_R1, 5, 32, 32)]
    assert cc.node_list(np.ones(32, dtype=int)) == [(cc.NODE_R0, 5, 0, 0)]
    frozen = np.array([1, 0, 1, 1, 1, 1, 1, 0] + [1] * 7 + [0] + [1] + [0] * 15, dtype=int)
    assert cc.node_list(frozen) == [
        (cc.NODE_REP, 1, 0, 0), (cc.NODE_R0, 1, 2, 1), (cc.NODE_REP, 2, 4, 1),
        (cc.NODE_REP, 3, 8, 2), (cc.NODE_SPC, 4, 16, 3)]


def test_crc_tables_give_rnti_syndrome():
    generator = np.random.default_rng(5)
    for a in (12, 40, 99, 140):
        code = cc.construct(a, 864)
        for rnti in (0x4601, 0xFFFF, 0):
            payload = generator.integers(0, 2, a)
            c = crc.dci_attach(payload, rnti)
            interleaved = encode.interleave(c)
            syndrome = code["crc_init"]
            for k, bit in enumerate(interleaved):
                if bit:
                    syndrome ^= int(code["crc_col"][k])
            assert syndrome == crc.rows_to_int(crc.rnti_rows(rnti))
            assert np.array_equal(interleaved, c[code["pi"]])


def test_crc_bits_follow_covered_bits():
    # every CRC row is decided after every payload bit that feeds it
    for a in range(12, 141):
        code = cc.construct(a, 864)
        for k, position in enumerate(code["pi"]):
            if position >= a:
                row = position - a
                later = [j for j in range(k + 1, code["k"]) if code["pi"][j] < a]
                assert not any((int(code["crc_col"][j]) >> row) & 1 for j in later), (a, row)


def test_first_crc_rows_at_512():
    code = cc.construct(40, 864)
    rows = [(int(code["info_set"][k]), int(code["pi"][k]) - 40) for k in range(code["k"]) if code["pi"][k] >= 40]
    assert rows[:3] == [(445, 0), (477, 1), (489, 2)]


def test_construction_worked_example():
    # A = 12 at AL 1: N = 128, punctured, T = 42
    code = cc.construct(12, 108)
    assert code["n"] == 128 and code["mode"] == cc.PUNCTURING
    assert code["prefrozen"].tolist() == list(range(42))
    assert code["info_set"].tolist() == [47, 55, 59, 61, 62, 63, 79, 87, 91, 92, 93, 94, 95, 103] \
        + list(range(105, 112)) + list(range(113, 128))
    assert code["nodes"] == [
        (cc.NODE_R0, 5, 0, 0), (cc.NODE_REP, 4, 32, 0), (cc.NODE_REP, 3, 48, 1), (cc.NODE_REP, 2, 56, 2),
        (cc.NODE_SPC, 2, 60, 3), (cc.NODE_REP, 4, 64, 6), (cc.NODE_REP, 3, 80, 7), (cc.NODE_REP, 2, 88, 8),
        (cc.NODE_R1, 2, 92, 9), (cc.NODE_REP, 3, 96, 13), (cc.NODE_SPC, 3, 104, 14), (cc.NODE_SPC, 4, 112, 21)]
    assert code["pi"][:17].tolist() == [1, 4, 6, 10, 11, 12, 0, 2, 5, 7, 13, 3, 8, 14, 9, 15, 16]
    assert code["pi"][17:].tolist() == list(range(17, 36))
    assert int(code["crc_col"][0]) == 0x340D6F and int(code["crc_col"][5]) == 0x000001
    assert code["crc_init"] == 0xC5AD5E


def test_node_count_bounds():
    largest = max(len(cc.construct(a, 108 * al)["nodes"])
                  for al in (1, 2, 4, 8, 16) for a in range(12, 141) if a + 24 <= 108 * al)
    assert largest == 50
