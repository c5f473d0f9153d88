"""Fixed-point decoder: worked examples, round trips and corner cases."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import bler, channel, construct, crc, decoder, encode, float_scl, scramble  # noqa: E402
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
    assert list(state["occupied"]) == [1] * 4 + [0] * (decoder.LMAX - 4)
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
        live = [s for s in range(decoder.LMAX) if report["occupied"][s] and report["alive"][s]]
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
        assert on["report"]["occupied"] == [0] * decoder.LMAX and on["report"]["offset"] == 0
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


# List size 16


def _flipped(alpha, positions):
    beta = (np.array(alpha) < 0).astype(int)
    beta[list(positions)] ^= 1
    return list(beta)


def test_rate1_sixteen_paths_fifteen_rounds():
    # every magnitude 1, so p_t = t and each flip costs 1
    alpha = [1, -1, 1, 1, -1, 1, -1, -1, 1, 1, 1, -1, 1, -1, 1, 1]
    state, code = _node_state(alpha, 16, 0)
    sorts = []
    decoder.run_node(state, (NODE_R1, 4, 0, 0), code, sorts)
    assert len(sorts) == 15
    # the empty flip set and the 15 single flips of p_0 to p_14 have metric 0 or 1,
    # and the newest single flip always ranks first among them (c = 1)
    assert list(state["occupied"]) == [1] * 16
    assert list(state["metric"]) == [0] + [1] * 15 and state["offset"] == 0
    betas = [list(row) for row in decoder.transform(state["u"])]
    assert betas[0] == _flipped(alpha, [])
    for slot in range(1, 16):
        assert betas[slot] == _flipped(alpha, [15 - slot]), slot


def test_parity_sixteen_paths_fifteen_rounds():
    # alpha[0] = 0 is the parity position (m_0 = 0), gamma = 0, every other magnitude 1
    alpha = [0, -1, 1, 1, -1, 1, -1, -1, 1, 1, 1, -1, 1, -1, 1, 1]
    assert sum(a < 0 for a in alpha) % 2 == 0
    state, code = _node_state(alpha, 16, 7)
    sorts = []
    decoder.run_node(state, (NODE_SPC, 4, 0, 0), code, sorts)
    assert len(sorts) == 15
    assert list(state["metric"]) == [0] + [1] * 15 and state["offset"] == 7
    betas = [list(row) for row in decoder.transform(state["u"])]
    assert betas[0] == _flipped(alpha, [])
    for slot in range(1, 16):
        assert betas[slot] == _flipped(alpha, [16 - slot, 0]), slot
        assert sum(betas[slot]) % 2 == 0


def test_parity_sixteen_paths_odd_parity():
    # gamma = 1: p_0 is inverted before round 1, whose choice 0 then costs m_0 = 2
    alpha = [3, -2, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18]
    state, code = _node_state(alpha, 16, 0)
    sorts = []
    decoder.run_node(state, (NODE_SPC, 4, 0, 0), code, sorts)
    assert len(sorts) == 15
    assert sorts[0]["penalty"][:2] == [2, 3] and sorts[0]["best"] == 2
    # round 2 flips p_2 (position 2): choice 1 costs m_2 - m_0 on slot 0, whose p_0 was
    # inverted for the parity, and m_2 + m_0 on slot 1, whose p_0 was put back
    assert sorts[1]["penalty"][:4] == [0, 3, 0, 7]
    betas = [list(row) for row in decoder.transform(state["u"])]
    assert betas[0] == _flipped(alpha, [1]) and state["metric"][0] == 0
    assert all(sum(row) % 2 == 0 for row in betas)


def test_round_counts_at_sixteen():
    expected = {NODE_R1: {0: 1, 1: 2, 2: 4, 3: 8, 4: 15, 5: 15},
                NODE_SPC: {2: 3, 3: 7, 4: 15, 5: 15}}
    generator = np.random.default_rng(16)
    for kind, counts in expected.items():
        for size_log, rounds in counts.items():
            alpha = generator.integers(-127, 128, 1 << size_log)
            state, code = _node_state(alpha, 16, 0)
            sorts = []
            decoder.run_node(state, (kind, size_log, 0, 0), code, sorts)
            assert len(sorts) == rounds, (kind, size_log)
            assert state["occupied"].sum() == min(16, 1 << rounds)


def _full_list(metrics):
    code = {"n": 4, "n_log": 2, "k": 4, "crc_init": 0}
    state = decoder.new_state(np.zeros(4), code, 1, 16)
    state["occupied"][:] = 1
    state["metric"][:] = metrics
    return state


def test_ties_across_slots_eight_to_fifteen():
    offered = np.ones((16, 2), dtype=np.int64)

    # all 32 candidates at one metric: the 16 lowest indices survive
    state = _full_list([5] * 16)
    parents, choices = decoder.sort_round(state, np.zeros((16, 2)), offered, {})
    assert parents == [c // 2 for c in range(16)] and choices == [0, 1] * 8
    assert list(state["metric"]) == [0] * 16 and state["offset"] == 5

    # slots 8 to 15 keep at 0, then slots 0 to 7 keeping tie with slots 8 to 15
    # flipping at 3, and the lower candidate index wins each tie
    state = _full_list([3] * 8 + [0] * 8)
    penalty = np.array([[0, 3]] * 16)
    trace = []
    parents, choices = decoder.sort_round(state, penalty, offered, {}, trace)
    assert trace[0]["survivors"] == list(range(16, 32, 2)) + list(range(0, 16, 2))
    assert parents == list(range(8, 16)) + list(range(8))
    assert list(state["metric"]) == [0] * 8 + [3] * 8

    # the last place: slot 8 and slot 15 keeping tie at 30, and slot 8 (c = 16) takes it
    state = _full_list([0] * 8 + [30] + [50] * 6 + [30])
    penalty = np.array([[0, 20]] * 7 + [[0, 40]] + [[0, 99]] * 8)
    trace = []
    parents, _ = decoder.sort_round(state, penalty, offered, {}, trace)
    assert trace[0]["survivors"] == list(range(0, 16, 2)) + list(range(1, 15, 2)) + [16]
    assert parents == list(range(8)) + list(range(7)) + [8]
    assert list(state["metric"]) == [0] * 8 + [20] * 7 + [30]


def test_all_paths_killed_at_sixteen():
    # a wrong CRC bit on a noise-free frame: some of the 16 paths pass the first CRC
    # row by flipping a bit, so the list dies a few nodes later, well before the end
    a, e = 40, 864
    code = construct.construct(a, e)
    node_index, row = _first_crc_node(code)
    generator = channel.rng("first_crc_bit_l16")
    for attempt in range(100):
        payload = generator.integers(0, 2, a)
        c = crc.dci_attach(payload, RNTIS[0])
        c[a + row] ^= 1
        x = encode.polar_transform(encode.place(encode.interleave(c), code))
        sent = scramble.scramble_bits(encode.bit_select(encode.subblock_interleave(x), code["k"], e), C_INIT)
        soft = channel.noiseless(sent, 31)
        on = decoder.decode_job(soft, _job(a, e, mask=0x01, list_size=16, et_en=1), RNTIS)
        if not node_index < on["report"]["nodes_run"] < len(code["nodes"]):
            continue
        off = decoder.decode_job(soft, _job(a, e, mask=0x01, list_size=16, et_en=0), RNTIS)
        assert on["status"] == "NO_DCI" and _record(on) == _record(off)
        assert on["report"]["early_term"] == 1 and off["report"]["early_term"] == 0
        assert on["report"]["occupied"] == [0] * 16 and on["report"]["offset"] == 0
        assert off["report"]["nodes_run"] == len(code["nodes"])
        assert sum(off["report"]["occupied"]) == 16 and not any(off["report"]["alive"])
        return
    raise AssertionError("no payload in 100 where every path dies before the last node")


def test_round_trip_at_sixteen():
    generator = channel.rng("round_trip_l16")
    count = 0
    for al in (1, 2, 4, 8, 16):
        sizes = sorted({12, 13, 140, 108 * al - 24} | set(range(16, 140, 9)))
        for a in sizes:
            if 12 <= a <= 140 and a + 24 <= 108 * al:
                result = _round_trip(a, 108 * al, generator, 16, et_en=count % 2)
                assert sum(result["report"]["occupied"]) >= 9, (a, al)
                count += 1
    assert count >= 60


def test_sixteen_against_float_baseline_noise_free():
    generator = channel.rng("float_l16")
    for a, al, amplitude in ((12, 1, 4), (40, 4, 3), (40, 8, 2), (84, 8, 2), (140, 16, 1), (64, 2, 5)):
        e = 108 * al
        payload = generator.integers(0, 2, a)
        sent = encode.job_bits(payload, RNTIS[4], e, C_INIT)
        soft = channel.noiseless(sent, amplitude)
        fixed = decoder.decode_job(soft, _job(a, e, 0x10, 16), RNTIS)
        assert fixed["status"] == "DCI" and np.array_equal(fixed["payload"], payload), (a, al)
        assert fixed["metric"] == 0 and fixed["slot"] == 0
        # the float baseline on the same channel LLRs, recovered in every rate-matching mode
        code = fixed["code"]
        floating, index = float_scl.decode_dci(fixed["channel"][:code["n"]].astype(float), code,
                                               [RNTIS[4]], 16)
        assert index == 0 and np.array_equal(floating, payload), (a, al)


def test_sixteen_not_worse_than_eight():
    count = 150
    errors = {8: 0, 16: 0}
    worse = 0
    for payload, llr in bler.realizations(8, -8.6, count, name="l16_against_l8"):
        ok = {size: bler.fixed_frame_ok(payload, llr, 8, size) for size in errors}
        for size in errors:
            errors[size] += not ok[size]
        worse += ok[8] and not ok[16]
    # the sample must be noisy enough to tell the list sizes apart
    assert errors[8] >= 10, errors
    assert errors[16] <= errors[8] and worse <= 2, (errors, worse)
