"""The generated PBCH constant package against the model's PBCH path."""

import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import construct, pbch  # noqa: E402
from cmrmodel import encode as polar  # noqa: E402

REPO = Path(__file__).resolve().parents[3]
CELLS = (0, 1, 2, 17, 321, 512, 1006, 1007)


def _package():
    path = REPO / "rtl" / "common" / "cmr_pbch_pkg.sv"
    assert path.exists(), "generated PBCH package not found"
    return path.read_text()


def _values(text, name):
    # Every literal of the table in order, nested tables flattened
    match = re.search(r"\b" + name + r"\b[^=]*=\s*(?:'\{(.*?)\};|(\d+'[hd][0-9a-fA-F]+);)", text, re.S)
    assert match, f"{name} missing from the PBCH package"
    body = match.group(1) if match.group(1) is not None else match.group(2)
    return [int(digits, 16 if base == "h" else 10)
            for base, digits in re.findall(r"\d+'([hd])([0-9a-fA-F]+)", body)]


def _parity(value):
    return bin(value).count("1") & 1


def _gold_from_states(x1, x2, count):
    s1 = [(x1 >> i) & 1 for i in range(31)]
    s2 = [(x2 >> i) & 1 for i in range(31)]
    for n in range(count):
        s1.append(s1[n] ^ s1[n + 3])
        s2.append(s2[n] ^ s2[n + 1] ^ s2[n + 2] ^ s2[n + 3])
    return [s1[n] ^ s2[n] for n in range(count)]


def test_payload_interleaving():
    text = _package()
    assert _values(text, "PBCH_G_PERM") == list(pbch.G_PERM)
    assert _values(text, "PBCH_G_INV") == list(pbch.G_INVERSE)


def test_first_scrambling():
    text = _package()
    masks = _values(text, "PBCH_SCR_MASK")
    steps = _values(text, "PBCH_M")
    j_table = _values(text, "PBCH_SCR_J")
    assert len(j_table) == 2 * pbch.A
    for index, lmax in enumerate((pbch.LMAX_8, pbch.LMAX_64)):
        assert steps[index] == pbch.m_step(lmax)
        for v_prime in range(4):
            chip_of = pbch.chip_index(lmax, v_prime)
            assert masks[index] == sum(1 << m for m in chip_of)
            for m, n in chip_of.items():
                assert v_prime * steps[index] + j_table[index * pbch.A + m] == n
    assert masks[0] == sum(1 << m for m in pbch.chip_index(pbch.LMAX_4, 0))


def test_chips_of_cell_identity():
    text = _package()
    x1_part = _values(text, "PBCH_CHIP_X1")[0]
    masks = _values(text, "PBCH_CHIP_NID")
    assert len(masks) == pbch.CHIP_COUNT
    for n_id in CELLS:
        mine = [((x1_part >> n) & 1) ^ _parity(masks[n] & n_id) for n in range(pbch.CHIP_COUNT)]
        assert mine == pbch.chips(n_id), n_id


def test_second_scrambling_states():
    text = _package()
    x1_adv = _values(text, "PBCH_X1_ADV")
    x2_adv = _values(text, "PBCH_X2_ADV")
    width = len(x2_adv) // 8
    assert width == 10
    for v in range(8):
        for n_id in CELLS:
            x2 = 0
            for b in range(width):
                if (n_id >> b) & 1:
                    x2 ^= x2_adv[v * width + b]
            assert _gold_from_states(x1_adv[v], x2, 96) == pbch.second_chips(n_id, v, 96), (v, n_id)


def test_code_positions_columns_and_rows():
    text = _package()
    code = pbch.base_code()
    u_of = {int(m): int(u) for m, u in zip(code["pi"], code["info_set"])}
    u_pos = _values(text, "PBCH_U_POS")
    columns = _values(text, "PBCH_CRC_COL")
    rows = _values(text, "PBCH_GN_ROW")
    for m in range(pbch.A):
        assert u_pos[m] == u_of[m], m
        assert columns[m] == construct.payload_column(pbch.A, m), m
        unit = np.zeros(pbch.N, dtype=int)
        unit[u_pos[m]] = 1
        row = polar.polar_transform(unit)
        assert rows[m] == sum(int(bit) << x for x, bit in enumerate(row)), m
