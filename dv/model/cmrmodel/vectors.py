"""Text vectors for the unit testbenches, read with $readmemh.

Every file holds one hexadecimal value per line, without prefix, in upper
case and zero-padded to the width of its field. Negative values are written
in two's complement of that width. Multi-line records have a fixed number of
lines, listed below in order. Lines never hold comments, so a file can be
read straight into an array of the field's width.

llr.hex (512 lines, 2 digits)
    Channel LLR buffer entry i, 8-bit two's complement. Entries from N on are 0.

llr_words.hex (64 lines, 16 digits)
    Channel LLR buffer word w. LLR 8w + j is in bits 8j + 7 to 8j.

frozen.hex (512 lines, 1 digit)
    1 when u index i is frozen. Indices from N on read 1.

nodes.hex (256 lines, 6 digits) and node_count.hex (1 line, 3 digits)
    Node list entry i packed as node_t: kind in bits 22:21 (0 R0, 1 R1,
    2 REP, 3 SPC), size_log in 20:17, start in 16:8, k0 in 7:0. Lines past
    the count are 0.

pi.hex (164 lines, 2 digits), crc_col.hex (164 lines, 6 digits)
    pi[k] and the syndrome column of decoding index k (row j in bit j).
    Lines from K on are 0.

crc_init.hex (1 line, 6 digits)
    Syndrome of the 24 leading ones.

job.hex (7 lines)
    a (2 digits), k (2), e (3), n_log (1), list code (1: 1 = 2, 2 = 4, 3 = 8,
    4 = 16 paths), et_en (1), RNTI mask (2).

rnti.hex (8 lines, 4 digits)
    RNTI register values 0 to 7.

core_expect.hex (83 lines)
    aborted (1 digit), early_term (1), offset (6), then for each slot 0 to 15:
    occupied (1), alive (1), mask (2), metric (3) and info (41 digits, bit k
    = information bit k, 164 bits).

record_expect.hex (5 lines)
    status (1 digit: 0 DCI, 1 NO_DCI), RNTI index (1, F without a DCI),
    metric (5 digits, 20-bit saturated, 0 without a DCI), slot (1, F without
    a DCI), payload (35 digits, 140 bits, payload bit a_i in bit 139 - i,
    0 without a DCI).

sorter.hex, one record of 51 lines per decision
    list code (1 digit), occupied (4 digits, bit s = slot s), cand_valid
    (8 digits, bit c = candidate c), metric of slots 0 to 15 (3 digits each),
    penalty of candidates 0 to 31 (4 digits each).

sorter_expect.hex, one record of 34 lines per decision
    surv_valid (4 digits, bit r = survivor r present), candidate of
    survivors 0 to 15 (2 digits each), metric of survivors 0 to 15 (3 digits
    each), best metric (5 digits). Absent survivors are written as 0 and
    are not defined by the sorter, so a testbench compares only present ones.

tracker_start.hex (11 lines)
    crc_init (6 digits), RNTI mask (2), a (2), then RNTI 0 to 7 (4 digits).

tracker_events.hex, one record of 35 lines per event
    parent of new slots 0 to 15 (1 digit each), occupied (4 digits), k0 (2),
    nbits (2), then the bits of new slots 0 to 15 (8 digits each, bit j =
    information bit k0 + j).

tracker_expect.hex, one record of 18 lines per event
    alive (4 digits, bit s = slot s), mask of slots 0 to 15 (2 digits each),
    any_alive (1 digit).

soft.hex (E lines, 2 digits)
    The job's channel soft bits as received, in soft-bit order, 6-bit values
    sign-extended to 8 bits.

count.hex (1 line, 4 digits)
    Number of records in the sorter or tracker files of the same folder.
"""

from pathlib import Path

import numpy as np

from . import decoder
from .construct import N_LOG_MAX
from .tables import N_MAX

K_MAX = 164
A_MAX = 140
NODE_MAX = 256
LIST_CODE = {2: 1, 4: 2, 8: 3, 16: 4}


def hex_line(value, digits):
    value = int(value) & ((1 << (4 * digits)) - 1)
    return f"{value:0{digits}X}"


def write_hex(path, values, digits):
    """One value per line, `digits` hexadecimal digits each."""
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(hex_line(v, digits) + "\n" for v in values))


def pack_bits(bits):
    return int(sum(int(b) << i for i, b in enumerate(bits)))


def pack_node(node):
    kind, size_log, start, k0 = node
    return (kind << 21) | (size_log << 17) | (start << 8) | k0


def write_llr(folder, channel):
    folder = Path(folder)
    values = list(np.asarray(channel, dtype=np.int64)[:N_MAX]) + [0] * (N_MAX - len(channel))
    write_hex(folder / "llr.hex", values, 2)
    words = [sum((int(values[8 * w + j]) & 0xFF) << (8 * j) for j in range(8)) for w in range(N_MAX // 8)]
    write_hex(folder / "llr_words.hex", words, 16)


def write_code_tables(folder, code):
    folder = Path(folder)
    frozen = [1] * N_MAX
    frozen[: code["n"]] = [int(v) for v in code["frozen"]]
    write_hex(folder / "frozen.hex", frozen, 1)
    nodes = [pack_node(node) for node in code["nodes"]]
    write_hex(folder / "nodes.hex", nodes + [0] * (NODE_MAX - len(nodes)), 6)
    write_hex(folder / "node_count.hex", [len(nodes)], 3)
    k = code["k"]
    write_hex(folder / "pi.hex", list(code["pi"]) + [0] * (K_MAX - k), 2)
    write_hex(folder / "crc_col.hex", list(code["crc_col"]) + [0] * (K_MAX - k), 6)
    write_hex(folder / "crc_init.hex", [code["crc_init"]], 6)
    assert code["n_log"] <= N_LOG_MAX


def write_job(folder, code, job, rntis):
    folder = Path(folder)
    values = [(code["a"], 2), (code["k"], 2), (code["e"], 3), (code["n_log"], 1),
              (LIST_CODE[job.get("list_size", 8)], 1), (job.get("et_en", 0), 1), (job["rnti_mask"], 2)]
    (folder / "job.hex").write_text("".join(hex_line(v, d) + "\n" for v, d in values))
    write_hex(folder / "rnti.hex", rntis, 4)


def write_core_expect(folder, report):
    lines = [hex_line(report["aborted"], 1), hex_line(report["early_term"], 1), hex_line(report["offset"], 6)]
    for slot in range(decoder.LMAX):
        lines += [hex_line(report["occupied"][slot], 1), hex_line(report["alive"][slot], 1),
                  hex_line(report["mask"][slot], 2), hex_line(report["metric"][slot], 3),
                  hex_line(pack_bits(report["info"][slot]), 41)]
    Path(folder, "core_expect.hex").write_text("".join(line + "\n" for line in lines))


def write_record_expect(folder, result):
    if result["status"] == "DCI":
        payload = sum(int(b) << (A_MAX - 1 - i) for i, b in enumerate(result["payload"]))
        values = [(0, 1), (result["rnti_index"], 1), (result["metric"], 5), (result["slot"], 1), (payload, 35)]
    else:
        values = [(1, 1), (15, 1), (0, 5), (15, 1), (0, 35)]
    Path(folder, "record_expect.hex").write_text("".join(hex_line(v, d) + "\n" for v, d in values))


def write_sorter_cases(folder, sorts):
    """sorts: sorter inputs and outputs as recorded in a decoder trace."""
    inputs = []
    expect = []
    for sort in sorts:
        inputs += [hex_line(LIST_CODE[sort["list_size"]], 1), hex_line(pack_bits(sort["occupied"]), 4),
                   hex_line(pack_bits(sort["cand_valid"]), 8)]
        inputs += [hex_line(v, 3) for v in sort["metric"]]
        inputs += [hex_line(v, 4) for v in sort["penalty"]]
        count = len(sort["survivors"])
        expect.append(hex_line((1 << count) - 1, 4))
        expect += [hex_line(v, 2) for v in list(sort["survivors"]) + [0] * (decoder.LMAX - count)]
        expect += [hex_line(v, 3) for v in list(sort["new_metrics"]) + [0] * (decoder.LMAX - count)]
        expect.append(hex_line(sort["best"], 5))
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "sorter.hex").write_text("".join(line + "\n" for line in inputs))
    (folder / "sorter_expect.hex").write_text("".join(line + "\n" for line in expect))
    write_hex(folder / "count.hex", [len(sorts)], 4)


def write_tracker_case(folder, code, rnti_mask, rntis, trace):
    """Tracker start, events and expected outputs of one decoder trace."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    start = [hex_line(code["crc_init"], 6), hex_line(rnti_mask, 2), hex_line(code["a"], 2)]
    start += [hex_line(r, 4) for r in rntis]
    events = []
    expect = []
    for entry in trace:
        events += [hex_line(p, 1) for p in entry["parents"]]
        nbits = len(entry["bits"][0])
        events += [hex_line(pack_bits(entry["occupied"]), 4), hex_line(entry["k0"], 2), hex_line(nbits, 2)]
        events += [hex_line(pack_bits(row), 8) for row in entry["bits"]]
        expect.append(hex_line(pack_bits(entry["alive"]), 4))
        expect += [hex_line(m, 2) for m in entry["mask"]]
        expect.append(hex_line(entry["any_alive"], 1))
    (folder / "tracker_start.hex").write_text("".join(line + "\n" for line in start))
    (folder / "tracker_events.hex").write_text("".join(line + "\n" for line in events))
    (folder / "tracker_expect.hex").write_text("".join(line + "\n" for line in expect))
    write_hex(folder / "count.hex", [len(trace)], 4)


def write_core_case(folder, soft_bits, job, rntis):
    """Decode one job and write everything a core or result testbench needs.

    Returns the decode_job result."""
    trace = []
    result = decoder.decode_job(soft_bits, job, rntis, trace)
    code = result["code"]
    write_llr(folder, result["channel"])
    write_code_tables(folder, code)
    write_job(folder, code, job, rntis)
    write_core_expect(folder, result["report"])
    write_record_expect(folder, result)
    write_hex(Path(folder) / "soft.hex", soft_bits, 2)
    result["trace"] = trace
    return result
