"""Path sorter and CRC tracker rules."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import construct, crc, encode, sorter, tracker  # noqa: E402

ALL = [1] * 8


def test_sorter_ties_on_candidate_index():
    survivors, metrics, best = sorter.select([5] * 8, ALL, [1] * 16, [0] * 16, 8)
    assert survivors == list(range(8)) and metrics == [0] * 8 and best == 5


def test_sorter_orders_by_metric():
    metrics = [0, 10, 20, 30, 40, 50, 60, 70]
    penalties = [100, 0] * 8
    survivors, new, best = sorter.select(metrics, ALL, [1] * 16, penalties, 8)
    assert survivors == [1, 3, 5, 7, 9, 11, 13, 15]
    assert new == [0, 10, 20, 30, 40, 50, 60, 70] and best == 0


def test_sorter_list_size_and_occupancy():
    occupied = [1, 1, 1, 1, 1, 0, 1, 1]
    survivors, new, best = sorter.select([3, 0, 7, 1, 2, 0, 0, 0], occupied, [1] * 16, [0, 4] * 8, 4)
    # slots 4 and above do not take part at L = 4
    assert survivors == [2, 6, 0, 3]
    assert new == [0, 1, 3, 4] and best == 0
    survivors, _, _ = sorter.select([0] * 8, [1, 0, 0, 0, 0, 0, 0, 0], [1] * 16, [0] * 16, 8)
    assert survivors == [0, 1]


def test_sorter_candidate_valid_and_saturation():
    valid = [1, 0] * 8
    survivors, new, best = sorter.select([0, 4095, 0, 0, 0, 0, 0, 0], [1, 1, 0, 0, 0, 0, 0, 0],
                                         valid, [0, 0, 9000, 0] + [0] * 12, 8)
    assert survivors == [0, 2] and new == [0, 4095] and best == 0
    survivors, new, best = sorter.select([4095] * 8, ALL, [1] * 16, [65535] * 16, 2)
    assert survivors == [0, 1] and new == [0, 0] and best == 4095 + 65535


def test_sorter_empty():
    assert sorter.select([0] * 8, [0] * 8, [1] * 16, [0] * 16, 8) == ([], [], 0)


def _rntis():
    return [0x4601, 0x4600, 0xFFFF, 0x0000, 0x1234, 0xC601, 0x4611, 0x0001]


def test_tracker_correct_path_passes_listed_rntis():
    a = 40
    code = construct.construct(a, 864)
    payload = np.random.default_rng(1).integers(0, 2, a)
    bits = encode.interleave(crc.dci_attach(payload, 0x4601))
    state = tracker.start(code["crc_init"], 0xFF)
    for kind, size_log, start, k0 in code["nodes"]:
        count = construct.node_bits(kind, size_log)
        state = tracker.event(state, [0] * 8, [1] + [0] * 7, k0, [list(bits[k0:k0 + count])] * 8,
                              code["crc_col"], code["pi"], a, _rntis())
    assert state["alive"][0] == 1
    # 0x4601 itself and 0x4611 differ in bit 4, 0xC601 in bit 15
    assert state["mask"][0] == 0b00000001
    assert list(state["alive"][1:]) == [0] * 7 and list(state["mask"][1:]) == [0] * 7


def test_tracker_plain_row_kills_and_children_stay_dead():
    a = 40
    code = construct.construct(a, 864)
    payload = np.zeros(a, dtype=int)
    c = crc.dci_attach(payload, 0x4601)
    c[a] ^= 1                                   # row 0 wrong
    bits = encode.interleave(c)
    state = tracker.start(code["crc_init"], 0x01)
    first_dead = None
    for index, (kind, size_log, start, k0) in enumerate(code["nodes"]):
        count = construct.node_bits(kind, size_log)
        state = tracker.event(state, [0, 0] + [0] * 6, [1, 1] + [0] * 6, k0,
                              [list(bits[k0:k0 + count])] * 8, code["crc_col"], code["pi"], a, _rntis())
        if first_dead is None and not tracker.any_alive(state):
            first_dead = index
    row0_node = [i for i, (kind, size_log, start, k0) in enumerate(code["nodes"])
                 if any(code["pi"][k] == a for k in range(k0, k0 + construct.node_bits(kind, size_log)))]
    assert first_dead == row0_node[0]
    assert list(state["alive"]) == [0] * 8 and state["mask"][0] == 1


def test_tracker_rnti_rows_remove_hypotheses():
    # one bit with row 8 (RNTI bit 15): syndrome 1 keeps RNTIs whose MSB is 1
    pi = np.array([0, 8])
    columns = np.array([0, 1 << 8])
    state = tracker.start(0, 0xFF)
    state = tracker.event(state, [0] * 8, [1, 1] + [0] * 6, 0, [[0, 1], [0, 0]] + [[]] * 6,
                          columns, pi, 0, _rntis())
    msb = [(r >> 15) & 1 for r in _rntis()]
    assert state["mask"][0] == sum(1 << h for h in range(8) if msb[h] == 1)
    assert state["mask"][1] == sum(1 << h for h in range(8) if msb[h] == 0)
    assert state["alive"][0] == 1 and state["alive"][1] == 1
    state = tracker.start(0, 0b00000100)        # only 0xFFFF
    state = tracker.event(state, [0] * 8, [1] + [0] * 7, 0, [[0, 0]] + [[]] * 7, columns, pi, 0, _rntis())
    assert state["alive"][0] == 0 and state["mask"][0] == 0
