"""SC pre-screen: node decisions, P, M and the verdict, hand-computed cases and
consistency with the list decoder's own path metric."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import construct, decoder, rate_recovery, scramble, screen  # noqa: E402
from cmrmodel.construct import NODE_R0, NODE_R1, NODE_REP, NODE_SPC  # noqa: E402

C_INIT = 0x2A5F3C1


def _one_node(kind, alpha):
    """P and u of a node list holding one node over the whole buffer."""
    size_log = len(alpha).bit_length() - 1
    result = screen.screen_decode(np.array(alpha), [(kind, size_log, 0, 0)])
    beta = decoder.transform(result["u"][None, :])[0]
    return result["p"], [int(b) for b in beta]


def _noisy_channel(a, al, seed, scale=12, shift=0):
    code = construct.construct(a, 108 * al)
    rng = np.random.default_rng(seed)
    soft = np.clip(np.rint(rng.normal(shift, scale, code["e"])), -31, 31).astype(int)
    return code, rate_recovery.recover(soft, C_INIT, code["k"], code["e"], code["n"])


# worked examples of the decoding specification

def test_worked_example_rate0_leaf():
    assert _one_node(NODE_R0, [-9]) == (9, [0])


def test_worked_example_parity_node():
    p, beta = _one_node(NODE_SPC, [5, -3, 7, 2])
    assert (p, beta) == (2, [0, 1, 0, 1])


# one node of each kind

def test_rate0():
    assert _one_node(NODE_R0, [3, -4, 0, -1]) == (5, [0, 0, 0, 0])
    assert _one_node(NODE_R0, [3, 4, 0, 1]) == (0, [0, 0, 0, 0])


def test_repetition_ones_cheaper():
    # p0 = 5 + 3 = 8, p1 = 2 + 1 = 3
    assert _one_node(NODE_REP, [-5, 2, -3, 1]) == (3, [1, 1, 1, 1])


def test_repetition_tie_goes_to_zeros():
    # p0 = p1 = 4
    assert _one_node(NODE_REP, [4, -4, 0, 0]) == (4, [0, 0, 0, 0])


def test_repetition_zeros_cheaper():
    # p0 = 1, p1 = 6 + 2 = 8
    assert _one_node(NODE_REP, [6, -1, 2, 0]) == (1, [0, 0, 0, 0])


def test_rate1():
    assert _one_node(NODE_R1, [5, -3, 0, -3]) == (0, [0, 1, 0, 1])
    assert _one_node(NODE_R1, [-1]) == (0, [1])


def test_parity_gamma_zero():
    assert _one_node(NODE_SPC, [-4, 7, 2, -9]) == (0, [1, 0, 0, 1])


def test_parity_gamma_one():
    assert _one_node(NODE_SPC, [9, -6, -8, 4, 7, -5, 3, 11]) == (3, [0, 1, 1, 0, 0, 1, 1, 0])


def test_parity_tie_goes_to_lower_position():
    # magnitudes 3 at positions 0, 1 and 4, so position 0 is inverted
    assert _one_node(NODE_SPC, [3, -3, 6, -5, 3, 8, -7, 9]) == (3, [1, 1, 0, 1, 0, 0, 1, 0])

    # a tie between a positive and a negative LLR
    assert _one_node(NODE_SPC, [-2, 2, 5, 6]) == (2, [0, 0, 0, 0])
    assert _one_node(NODE_SPC, [2, -2, -5, -6]) == (2, [1, 1, 1, 1])


def test_parity_zero_llr_inverted_at_no_cost():
    assert _one_node(NODE_SPC, [0, -3, 4, 5]) == (0, [1, 1, 0, 0])


def test_parity_node_leaves_even_parity():
    rng = np.random.default_rng(5)
    for _ in range(200):
        alpha = rng.integers(-127, 128, 8)
        _, beta = _one_node(NODE_SPC, list(alpha))
        assert sum(beta) % 2 == 0


# f, g and partial sums across nodes

def test_two_nodes_through_f_and_g():
    y = [3, -5, -2, 4]
    # left f(3, -2) = -2, f(-5, 4) = -4, rate-0 adds 6 and leaves beta 0,
    # right g = b + a = (1, -1), rate-1 adds nothing
    assert screen.screen_metric(y, [(NODE_R0, 1, 0, 0), (NODE_R1, 1, 2, 0)]) == 6

    # a repetition node on (-2, -4) takes all ones at no cost, so the right
    # child is b - a = (-5, 9) and a rate-0 node there adds 5
    result = screen.screen_decode(y, [(NODE_REP, 1, 0, 0), (NODE_R0, 1, 2, 1)])
    assert result["p"] == 5
    assert result["penalties"] == [0, 5]
    assert list(result["u"]) == [0, 1, 0, 0]


def test_g_saturates_and_minus_128_reads_as_minus_127():
    # f(-100, -60) = 60, then g(-100, -60, 0) = sat(-160) = -127
    assert screen.screen_metric([-100, -60], [(NODE_R0, 0, 0, 0), (NODE_R0, 0, 1, 0)]) == 127
    assert screen.screen_metric([-128], [(NODE_R0, 0, 0, 0)]) == 127
    assert screen.conf_sum([-128, 5], []) == 132


def test_penalty_order_of_leaves():
    # eight leaves of size 1 over y: every decision feeds the next g
    y = [7, -3, 2, -8, -1, 4, 6, -2]
    nodes = [(NODE_R0, 0, i, 0) if i in (0, 1, 2, 4) else (NODE_R1, 0, i, 0) for i in range(8)]
    result = screen.screen_decode(y, nodes)
    assert result["p"] == decoder.path_metric(y, {"nodes": nodes, "n": 8, "n_log": 3},
                                              result["u"])


# P saturation and the range of M

def test_metric_saturates_at_16_bits():
    # P cannot exceed 127 N = 65,024 on a node list of 512 positions, so the
    # saturation is shown on a list of 1,024 positions
    assert screen.screen_metric(np.full(512, -127), [(NODE_R0, 9, 0, 0)]) == 127 * 512
    assert screen.screen_metric(np.full(1024, -127), [(NODE_R0, 10, 0, 0)]) == 65535

    # left f(-127, -127) = 127 costs nothing, right g(-127, -127, 0) = -127
    nodes = [(NODE_R1, 10, 0, 0), (NODE_R0, 10, 1024, 0)]
    result = screen.screen_decode(np.full(2048, -127), nodes)
    assert result["penalties"] == [0, 127 * 1024]
    assert result["p"] == 65535


def test_confidence_sum_never_saturates_at_512():
    code = construct.construct(40, 108 * 16)
    assert code["n"] == 512 and code["mode"] == construct.REPETITION
    soft = np.where(scramble.prbs(C_INIT, code["e"]) == 1, -31, 31)
    llr = rate_recovery.recover(soft, C_INIT, code["k"], code["e"], code["n"])

    # E = 1,728 = 3 x 512 + 192, so 192 positions take four soft bits of 31
    # and 320 take three
    assert screen.conf_sum(llr, screen.code_shortened(code)) == 93 * 320 + 124 * 192
    assert screen.conf_sum(np.full(512, 127), []) == 65024
    assert screen.conf_sum(np.full(512, -128), []) == 65024


def test_confidence_sum_leaves_out_shortened_positions():
    assert screen.conf_sum([5, -3, 127, 0], [2]) == 8
    code = construct.construct(40, 108)
    assert code["mode"] == construct.SHORTENING
    shortened = screen.code_shortened(code)
    assert len(shortened) == code["n"] - code["e"]
    _, llr = _noisy_channel(40, 1, 3)
    assert np.all(llr[shortened] == 127)
    assert screen.conf_sum(llr, shortened) \
        == int(np.abs(llr[: code["n"]]).sum()) - 127 * len(shortened)


def test_confidence_sum_of_punctured_job():
    code, llr = _noisy_channel(140, 4, 4)
    assert code["mode"] == construct.PUNCTURING
    assert len(screen.code_shortened(code)) == 0
    assert screen.conf_sum(llr, []) == int(np.abs(llr[: code["n"]]).sum())


# verdict

def test_verdict_boundaries():
    assert not screen.verdict(255, 256, 255)
    assert screen.verdict(256, 256, 255)
    assert not screen.verdict(0, 0, 0)
    assert screen.verdict(1, 65024, 0)
    assert not screen.verdict(0, 65024, 0)
    assert screen.verdict(65535, 65535, 255)
    assert not screen.verdict(65024, 65280, 255)


def test_screen_job_returns_p_m_and_verdict():
    code, llr = _noisy_channel(40, 8, 11)
    p = screen.screen_metric(llr, code["nodes"])
    m = screen.conf_sum(llr, screen.code_shortened(code))
    for t in (0, 1, 17, 128, 255):
        assert screen.screen_job(llr, code["nodes"], screen.code_shortened(code), t) \
            == (p, m, 256 * p > t * m)
        assert screen.screen_code(llr, code, t) == (p, m, 256 * p > t * m)


# consistency with the list decoder

def _jobs():
    cases = [(40, 1), (40, 2), (40, 4), (40, 8), (40, 16), (140, 2), (140, 4), (60, 16), (12, 1)]
    for index, (a, al) in enumerate(cases):
        for scale, shift in ((12, 0), (8, 6), (4, 14)):
            yield _noisy_channel(a, al, 100 + index, scale, shift)


def test_metric_equals_decoder_path_metric():
    for code, llr in _jobs():
        result = screen.screen_decode(llr, code["nodes"])
        assert result["total"] == decoder.path_metric(llr, code, result["u"])
        assert result["p"] == min(result["total"], 65535)
        assert result["total"] <= 127 * code["n"]


def test_metric_matches_decoder_node_rules_at_list_size_one():
    # At L = 1 a parity node runs no round, so the core's rules charge nothing
    # for its parity fix; the screen charges m_0. Every other decision and
    # penalty is the core's.
    for code, llr in _jobs():
        result = screen.screen_decode(llr, code["nodes"])
        state = decoder.new_state(llr, code, 1, 1)
        parity_fix = 0
        for node, penalty in zip(code["nodes"], result["penalties"]):
            before = state["offset"]
            decoder.run_node(state, node, code)
            if node[0] == NODE_SPC:
                parity_fix += penalty
                assert state["offset"] == before
            else:
                assert state["offset"] - before == penalty
        assert state["metric"][0] == 0
        assert list(state["u"][0]) == list(result["u"])
        assert state["offset"] + parity_fix == result["total"]


def test_clean_codeword_passes():
    code = construct.construct(40, 108 * 8)
    llr = np.zeros(512, dtype=int)
    llr[: code["n"]] = 40
    p, m, reject = screen.screen_code(llr, code, 1)
    assert (p, m, reject) == (0, 40 * code["n"], False)
