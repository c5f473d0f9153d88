"""Fixed-point decoder: worked examples, round trips and corner cases."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import channel, construct, crc, decoder, encode, scramble  # noqa: E402
from cmrmodel.construct import NODE_R1, NODE_SPC  # noqa: E402

RNTIS = [0x4601, 0x1234, 0xFFFF, 0x0000, 0xABCD, 0x0001, 0x8000, 0x7777]
C_INIT = 0x2A5F3C1


def _job(a, e, mask=0xFF, list_size=8, et_en=0, c_init=C_INIT):
    return {"a": a, "e": e, "c_init": c_init, "rnti_mask": mask, "list_size": list_size, "et_en": et_en}


def _record(result):
    payload = None if result["payload"] is None else tuple(int(b) for b in result["payload"])
    return (result["status"], result["rnti_index"], result["rnti"], result["metric"], payload)


def _node_state(alpha, list_size, metric):
    code = {"n": len(alpha), "n_log": len(alpha).bit_length() - 1, "k": len(alpha), "crc_init": 0}
    state = decoder.new_state(np.array(alpha), code, 1, list_size)
    state["metric"][0] = metric
    return state, code


def test_node_functions_examples():
    assert list(decoder.f_minsum(np.array([-5, -5, 0]), np.array([9, -9, -9]))) == [-5, 5, 0]
    assert list(decoder.g_node(np.array([100, 100, -100]), np.array([60, 60, -60]), np.array([0, 1, 0]))) \
        == [127, -40, -127]


def test_rate1_worked_example():
    state, code = _node_state([5, -3, 0, -3], 4, 0)
    decoder.run_node(state, (NODE_R1, 2, 0, 0), code)
    assert list(state["occupied"]) == [1, 1, 1, 1, 0, 0, 0, 0]
    assert list(state["metric"][:4]) == [0, 0, 3, 3] and state["offset"] == 0
    betas = [list(row) for row in decoder.transform(state["u"][:4])]
    assert betas == [[0, 1, 0, 1], [0, 1, 1, 1], [0, 1, 0, 0], [0, 1, 1, 0]]
    assert list(state["u"][0]) == [0, 0, 1, 1]


def test_parity_worked_example():
    state, code = _node_state([-4, 7, 2, -9], 2, 10)
    decoder.run_node(state, (NODE_SPC, 2, 0, 0), code)
    betas = [list(row) for row in decoder.transform(state["u"][:2])]
    assert betas == [[1, 0, 0, 1], [0, 0, 1, 1]]
    assert list(state["metric"][:2]) == [0, 6] and state["offset"] == 10


def test_channel_minus_128_reads_as_minus_127():
    state, _ = _node_state([-128, 5, 6, 7], 2, 0)
    assert state["channel"][0] == -127


def _round_trip(a, e, generator, list_size=8, et_en=0):
    payload = generator.integers(0, 2, a)
    index = int(generator.integers(0, 8))
    mask = (1 << index) | int(generator.integers(0, 256))
    # keep only hypotheses that differ from the sent RNTI so the index is exact
    mask &= ~sum(1 << h for h in range(8) if RNTIS[h] == RNTIS[index] and h != index)
    soft = channel.noiseless(encode.job_bits(payload, RNTIS[index], e, C_INIT))
    result = decoder.decode_job(soft, _job(a, e, mask, list_size, et_en), RNTIS)
    assert result["status"] == "DCI", (a, e)
    assert np.array_equal(result["payload"], payload), (a, e)
    assert result["rnti_index"] == index and result["rnti"] == RNTIS[index], (a, e)
    assert result["metric"] == 0, (a, e)
    assert not any(result["report"]["occupied"][list_size:])
    return result


def test_round_trip_every_al_and_size():
    generator = channel.rng("round_trip")
    count = 0
    for al in (1, 2, 4, 8, 16):
        for a in range(12, 141):
            if a + 24 <= 108 * al:
                _round_trip(a, 108 * al, generator)
                count += 1
    assert count == (84 - 11) + 4 * 129


def test_round_trip_list_sizes():
    generator = channel.rng("list_sizes")
    for list_size in (2, 4):
        for al in (1, 2, 4, 8, 16):
            for a in (12, 40, 84):
                if a + 24 <= 108 * al:
                    _round_trip(a, 108 * al, generator, list_size, et_en=1)


def _boundary_cases():
    cases = []
    # repetition and puncturing meet at E = N
    for k in (36, 64, 100, 164):
        for e in (511, 512, 513):
            cases.append((k - 24, e))
    for k in (36, 64, 100):
        n = 1 << construct.n_log(k, 255)
        for e in (n - 1, n, n + 1):
            cases.append((k - 24, e))
    # puncturing and shortening meet at 16 K = 7 E
    for e in (108, 216, 300, 432):
        k_edge = (7 * e) // 16
        for k in (k_edge - 1, k_edge, k_edge + 1):
            if 36 <= k <= 164 and k <= e:
                cases.append((k - 24, e))
    # the hardware's own sizes at the edge: A = 23 and 24 at AL 1, A = 70 and 71 at AL 2
    cases += [(22, 108), (23, 108), (24, 108), (25, 108), (69, 216), (70, 216), (71, 216), (72, 216)]
    # the first rule of N at E = 9/8 x 2^m
    for e in (143, 144, 145, 287, 288, 289):
        cases.append((36 - 24, e))
    return cases


def test_mode_boundaries():
    generator = channel.rng("boundaries")
    modes = set()
    for a, e in _boundary_cases():
        k = a + 24
        modes.add(construct.mode(k, e, 1 << construct.n_log(k, e)))
        _round_trip(a, e, generator)
    assert modes == {construct.REPETITION, construct.PUNCTURING, construct.SHORTENING}


def test_boundary_modes_as_expected():
    assert construct.mode(47, 108, 128) == construct.PUNCTURING
    assert construct.mode(48, 108, 128) == construct.SHORTENING
    assert construct.mode(94, 216, 256) == construct.PUNCTURING
    assert construct.mode(95, 216, 256) == construct.SHORTENING
    assert construct.mode(64, 511, 512) == construct.PUNCTURING
    assert construct.mode(64, 512, 512) == construct.REPETITION


def test_two_rntis_pass_on_different_paths():
    a, e = 40, 864
    generator = channel.rng("two_rntis")
    found = 0
    # these RNTI bits sit on CRC rows whose codewords differ in at most 108 of 864 bits
    for bit in (7, 11, 13, 14, 15):
        first, second = 0x4601, 0x4601 ^ (1 << bit)
        rntis = [first, second] + RNTIS[2:]
        payload = generator.integers(0, 2, a)
        bits_first = encode.encode_dci(payload, first, e)["e_bits"]
        bits_second = encode.encode_dci(payload, second, e)["e_bits"]
        # agreeing positions strong, disagreeing ones erased, so both codewords tie
        soft = np.where(bits_first == bits_second, np.where(bits_first == 1, -31, 31), 0)
        soft = np.where(scramble.prbs(C_INIT, e) == 1, -soft, soft)
        result = decoder.decode_job(soft, _job(a, e, mask=0b11), rntis)
        report = result["report"]
        live = [s for s in range(8) if report["occupied"][s] and report["alive"][s]]
        masks = {report["mask"][s] for s in live}
        assert masks == {0b01, 0b10}, (bit, masks)
        best = min(report["metric"][s] for s in live)
        chosen = min(s for s in live if report["metric"][s] == best)
        assert result["slot"] == chosen
        assert result["rnti_index"] == (report["mask"][chosen] & -report["mask"][chosen]).bit_length() - 1
        assert np.array_equal(result["payload"], payload)
        found += 1
    assert found == 5


def _first_crc_node(code):
    for index, (kind, size_log, start, k0) in enumerate(code["nodes"]):
        for k in range(k0, k0 + construct.node_bits(kind, size_log)):
            if code["pi"][k] >= code["a"]:
                return index, int(code["pi"][k]) - code["a"]
    raise AssertionError("no CRC bit")


def test_all_paths_killed_by_first_crc_bit():
    a, e = 40, 864
    code = construct.construct(a, e)
    node_index, row = _first_crc_node(code)
    assert row < 8
    generator = channel.rng("first_crc_bit")
    for attempt in range(400):
        payload = generator.integers(0, 2, a)
        c = crc.dci_attach(payload, RNTIS[0])
        c[a + row] ^= 1
        x = encode.polar_transform(encode.place(encode.interleave(c), code))
        sent = scramble.scramble_bits(encode.bit_select(encode.subblock_interleave(x), code["k"], e), C_INIT)
        soft = channel.noiseless(sent, 31)
        on = decoder.decode_job(soft, _job(a, e, mask=0x01, et_en=1), RNTIS)
        if on["report"]["nodes_run"] != node_index + 1:
            continue
        off = decoder.decode_job(soft, _job(a, e, mask=0x01, et_en=0), RNTIS)
        assert on["status"] == "NO_DCI" and _record(on) == _record(off)
        assert on["report"]["early_term"] == 1 and off["report"]["early_term"] == 0
        assert on["report"]["occupied"] == [0] * 8 and on["report"]["offset"] == 0
        assert off["report"]["nodes_run"] == len(code["nodes"])
        assert not any(off["report"]["alive"])
        return
    raise AssertionError("no payload in 400 where the first CRC bit kills every path")


def test_early_termination_keeps_records():
    generator = channel.rng("early_termination")
    for trial in range(24):
        al = (4, 8, 16)[trial % 3]
        a = (40, 12, 140, 64)[trial % 4]
        e = 108 * al
        if trial % 2:
            soft = generator.integers(-32, 32, e)
        else:
            payload = generator.integers(0, 2, a)
            llr = channel.qpsk_awgn_llr(encode.job_bits(payload, RNTIS[2], e, C_INIT), -3.0, generator)
            soft = channel.quantize(llr)
        list_size = (2, 4, 8)[trial % 3]
        off = decoder.decode_job(soft, _job(a, e, 0x0F, list_size, 0), RNTIS)
        on = decoder.decode_job(soft, _job(a, e, 0x0F, list_size, 1), RNTIS)
        assert _record(on) == _record(off), trial


def test_metric_matches_path_recomputation():
    generator = channel.rng("metric")
    checked = 0
    for trial in range(30):
        al = (2, 4, 8)[trial % 3]
        a = 40
        e = 108 * al
        payload = generator.integers(0, 2, a)
        llr = channel.qpsk_awgn_llr(encode.job_bits(payload, RNTIS[0], e, C_INIT), 1.0 - al / 2, generator)
        result = decoder.decode_job(channel.quantize(llr), _job(a, e, 0x01), RNTIS)
        if result["status"] != "DCI":
            continue
        code = result["code"]
        c = np.concatenate([result["payload"], crc.dci_crc(result["payload"], RNTIS[0])])
        u = encode.place(encode.interleave(c), code)
        assert result["metric"] == decoder.path_metric(result["channel"], code, u), trial
        checked += 1
    assert checked >= 20
