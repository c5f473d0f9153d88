"""Vector files: line counts and read-back of the fields."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import channel, encode, vectors  # noqa: E402

BUILD = Path(__file__).resolve().parents[3] / "build" / "model" / "vectors_selftest"
RNTIS = [0x4601, 0x1234, 0xFFFF, 0x0000, 0xABCD, 0x0001, 0x8000, 0x7777]


def _lines(name):
    return (BUILD / name).read_text().split("\n")[:-1]


def _signed(text, bits):
    value = int(text, 16)
    return value - (1 << bits) if value >> (bits - 1) else value


def test_core_case_files():
    generator = channel.rng("vectors")
    a, e = 40, 432
    payload = generator.integers(0, 2, a)
    llr = channel.qpsk_awgn_llr(encode.job_bits(payload, RNTIS[2], e, 77), 0.0, generator)
    soft = channel.quantize(llr)
    job = {"a": a, "e": e, "c_init": 77, "rnti_mask": 0b101, "list_size": 4, "et_en": 0}
    result = vectors.write_core_case(BUILD, soft, job, RNTIS)
    assert result["status"] == "DCI" and np.array_equal(result["payload"], payload)

    assert [_signed(v, 8) for v in _lines("llr.hex")] == [int(v) for v in result["channel"]]
    words = _lines("llr_words.hex")
    assert len(words) == 64
    assert _signed(words[3][-4:-2], 8) == result["channel"][25]
    assert len(_lines("frozen.hex")) == 512 and len(_lines("nodes.hex")) == 256
    count = int(_lines("node_count.hex")[0], 16)
    assert count == len(result["code"]["nodes"])
    first = int(_lines("nodes.hex")[0], 16)
    kind, size_log, start, k0 = result["code"]["nodes"][0]
    assert (first >> 21, (first >> 17) & 15, (first >> 8) & 511, first & 255) == (kind, size_log, start, k0)
    assert len(_lines("core_expect.hex")) == 3 + 5 * 16
    record = _lines("record_expect.hex")
    assert record[0] == "0" and int(record[1], 16) == 2
    bits = int(record[4], 16)
    assert [(bits >> (139 - i)) & 1 for i in range(a)] == list(payload)
    assert [_signed(v, 8) for v in _lines("soft.hex")] == list(soft)

    vectors.write_sorter_cases(BUILD / "sorter", [s for entry in result["trace"] for s in entry["sorts"]])
    sorts = int((BUILD / "sorter" / "count.hex").read_text(), 16)
    assert len((BUILD / "sorter" / "sorter.hex").read_text().split()) == 51 * sorts
    assert len((BUILD / "sorter" / "sorter_expect.hex").read_text().split()) == 34 * sorts

    vectors.write_tracker_case(BUILD / "tracker", result["code"], job["rnti_mask"], RNTIS, result["trace"])
    events = int((BUILD / "tracker" / "count.hex").read_text(), 16)
    assert events == count
    assert len((BUILD / "tracker" / "tracker_events.hex").read_text().split()) == 35 * events
    assert len((BUILD / "tracker" / "tracker_expect.hex").read_text().split()) == 18 * events
