"""PBCH model: encoder against py3gpp, known bits, the flip method and the PBCH record."""

import sys
from pathlib import Path

import numpy as np
from py3gpp.nrBCH import nrBCH
from py3gpp.nrBCHDecode import nrBCHDecode
from py3gpp.nrPBCH import nrPBCH
from py3gpp.nrPBCHPRBS import nrPBCHPRBS

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import channel, construct, crc, float_scl, pbch, records, scramble  # noqa: E402

LMAX_SSB = {pbch.LMAX_4: 4, pbch.LMAX_8: 8, pbch.LMAX_64: 64}
SFN_AND_HALF_FRAME = sum(1 << i for i in pbch.SFN_BITS + (pbch.HALF_FRAME,))


def make_payload(mib, sfn, half_frame, extra=0):
    """a_0..a_31 from the 24 MIB bits (a_1..a_6 taken from sfn), SFN, half-frame bit
    and a_29..a_31."""
    payload = sum(int(b) << i for i, b in enumerate(mib))
    payload &= ~(0x3F << 1)
    for k in range(6):
        payload |= ((sfn >> (9 - k)) & 1) << (1 + k)
    for k in range(4):
        payload |= ((sfn >> (3 - k)) & 1) << (24 + k)
    return payload | (half_frame << 28) | (extra << 29)


def random_payload(generator, lmax_extra=True):
    payload = int(generator.integers(0, 1 << 32))
    return payload if lmax_extra else payload & 0x1FFFFFFF


def noisy_soft(payload, n_id, lmax, v, snr_db, generator):
    sent = pbch.encode(payload, n_id, lmax, v)
    return channel.quantize(channel.qpsk_awgn_llr(sent, snr_db, generator))


def qpsk_bits(symbols):
    symbols = np.asarray(symbols)
    bits = np.empty(2 * len(symbols), dtype=int)
    bits[0::2] = symbols.real < 0
    bits[1::2] = symbols.imag < 0
    return bits


def popcount(value):
    return bin(value).count("1")


def test_payload_interleaving():
    assert sorted(pbch.G_PERM) == list(range(32))
    # SFN MSBs, then the four LSBs, the half-frame bit and a_29..a_31
    assert [pbch.G_PERM[i] for i in range(1, 7)] == [16, 23, 18, 17, 8, 30]
    assert [pbch.G_PERM[i] for i in range(24, 32)] == [10, 6, 24, 7, 0, 5, 3, 2]
    assert pbch.G_PERM[0] == 1 and pbch.G_PERM[7] == 4 and pbch.G_PERM[23] == 31
    for lmax in pbch.LMAX_CODES:
        index = pbch.chip_index(lmax, 3)
        assert len(index) == 32 - len(pbch.unscrambled(lmax)) == pbch.m_step(lmax)
        assert sorted(index.values()) == list(range(3 * pbch.m_step(lmax), 4 * pbch.m_step(lmax)))
    assert max(pbch.chip_index(pbch.LMAX_8, 3).values()) == pbch.CHIP_COUNT - 1


def test_gold_sequences_match_py3gpp():
    for n_id in (0, 1, 2, 321, 1007):
        assert pbch.chips(n_id, 300) == [int(v) for v in scramble.prbs(n_id, 300)]
        for v in range(8):
            reference = [int(c) for c in nrPBCHPRBS(n_id, v, 864)]
            assert pbch.second_chips(n_id, v) == reference


def test_bch_chain_matches_py3gpp():
    # py3gpp leaves a_29..a_31 at zero, so they are zero here too
    generator = channel.rng("pbch_py3gpp")
    compared = 0
    for trial in range(48):
        lmax = (pbch.LMAX_4, pbch.LMAX_8, pbch.LMAX_64)[trial % 3]
        mib = generator.integers(0, 2, 24)
        sfn = int(generator.integers(0, 1024))
        half_frame = int(generator.integers(0, 2))
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        payload = make_payload(mib, sfn, half_frame)
        mib_with_sfn = [(payload >> i) & 1 for i in range(24)]
        reference = nrBCH(np.array(mib_with_sfn), sfn, half_frame, LMAX_SSB[lmax], 0, n_id)
        steps = pbch.encode_steps(payload, n_id, lmax, v)
        assert np.array_equal(reference, steps["e_bits"]), trial
        effective = pbch.v_effective(v, lmax)
        assert np.array_equal(qpsk_bits(nrPBCH(n_id, effective, reference)), steps["sent"]), trial
        compared += 1
    assert compared == 48


def test_unscrambled_positions_carry_payload():
    generator = channel.rng("pbch_unscrambled")
    for lmax in pbch.LMAX_CODES:
        for _ in range(20):
            payload = random_payload(generator)
            n_id = int(generator.integers(0, 1008))
            c32 = pbch.crc_input(payload, n_id, lmax)
            for i in pbch.unscrambled(lmax):
                assert c32[pbch.G_PERM[i]] == (payload >> i) & 1
            v_prime = 2 * ((payload >> 25) & 1) + ((payload >> 26) & 1)
            sequence = pbch.chips(n_id)
            for m, n in pbch.chip_index(lmax, v_prime).items():
                assert c32[m] == ((payload >> pbch.G_INVERSE[m]) & 1) ^ sequence[n]
            assert pbch.descramble(c32, lmax, sequence) == payload


def test_noiseless_round_trip():
    generator = channel.rng("pbch_round_trip")
    for trial in range(24):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        soft = channel.noiseless(pbch.encode(payload, n_id, lmax, v), 12)
        result = pbch.decode(soft, n_id, lmax, v, 0, 0, list_size=(2, 4, 8)[trial % 3])
        assert result.found and result.payload == payload, trial
        assert pbch.crc_ok(result.c) and result.metric == 0
        assert result.v == pbch.v_effective(v, lmax)
        assert result.v_prime == 2 * ((payload >> 25) & 1) + ((payload >> 26) & 1)


def test_tables_without_known_bits_are_the_pdcch_tables():
    code = construct.construct(32, 864)
    tabs = pbch.tables(5, pbch.LMAX_8, 0, 0xFFFFFFFF)
    assert tabs["n"] == 512 and tabs["k"] == 56 and tabs["crc_init"] == 0
    assert np.array_equal(tabs["frozen"], code["frozen"])
    assert np.array_equal(tabs["pi"], code["pi"])
    assert np.array_equal(tabs["crc_col"], code["crc_col"])
    assert tabs["nodes"] == code["nodes"]
    assert not any(tabs["flip"])
    assert tabs["pbch_buf"]["chips"] == pbch.from_bits(pbch.chips(5))


def test_known_setup_matches_encoder():
    generator = channel.rng("pbch_known_setup")
    for trial in range(60):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        mask = int(generator.integers(0, 1 << 32))
        if trial % 2:
            mask |= 3 << 25
        setup = pbch.known_setup(n_id, lmax, mask, payload)
        if trial % 2:
            assert setup["applied_mask"] == mask
            assert setup["v_prime"] == 2 * ((payload >> 25) & 1) + ((payload >> 26) & 1)
        else:
            free = sum(1 << i for i in pbch.unscrambled(lmax))
            applied = mask if (mask >> 25) & 3 == 3 else mask & free
            assert setup["applied_mask"] == applied
        c32 = pbch.crc_input(payload, n_id, lmax)
        assert popcount(setup["known_pos"]) == popcount(setup["applied_mask"])
        for i in range(32):
            m = pbch.G_PERM[i]
            assert (setup["known_pos"] >> m) & 1 == (setup["applied_mask"] >> i) & 1
            if (setup["known_pos"] >> m) & 1:
                assert (setup["known_bits"] >> m) & 1 == c32[m]

        # tables: frozen map, CRC start and flip pattern
        tabs = pbch.tables(n_id, lmax, mask, payload)
        steps = pbch.encode_steps(payload, n_id, lmax, 0)
        assert tabs["k"] == 56 - popcount(setup["known_pos"]) == len(tabs["info_set"])
        assert int(np.sum(tabs["frozen"] == 0)) == tabs["k"]
        u_known = np.where(tabs["frozen"] != construct.construct(32, 864)["frozen"], steps["u"], 0)
        assert np.array_equal(u_known, tabs["u_known"])
        assert np.array_equal(construct.node_list(tabs["frozen"]), tabs["nodes"])
        syndrome = 0
        for m in range(32):
            if (setup["known_pos"] >> m) & 1 and (setup["known_bits"] >> m) & 1:
                syndrome ^= construct.payload_column(32, m)
        assert tabs["crc_init"] == syndrome
        # the decided bits of the sent path restore the whole CRC input
        info = steps["u"][tabs["info_set"]]
        assert np.array_equal(pbch.restore(info, tabs), steps["c"])
        assert pbch.extract(info, tabs) == payload


def test_tracker_syndrome_is_the_restored_syndrome():
    # for any decided bits, crc_init and crc_col give the syndrome of the restored
    # CRC input, so a path that passes all 24 rows restores a block whose CRC passes
    generator = channel.rng("pbch_syndrome")
    for trial in range(40):
        lmax = trial % 3
        n_id = int(generator.integers(0, 1008))
        mask = int(generator.integers(0, 1 << 32)) | ((3 << 25) if trial % 2 else 0)
        tabs = pbch.tables(n_id, lmax, mask, int(generator.integers(0, 1 << 32)))
        info = generator.integers(0, 2, tabs["k"])
        tracked = tabs["crc_init"]
        for k in np.flatnonzero(info):
            tracked ^= int(tabs["crc_col"][k])
        c = pbch.restore(info, tabs)
        parity = crc.register_to_bits(crc.crc24c_register(c[:32]))
        assert tracked == crc.rows_to_int(parity ^ c[32:]), trial


def test_review_row_13_transmitted_known_value():
    # N_ID 2, L_max 8, SFN 8: a_24 (SFN bit 3) is 1 and sits at CRC-input position
    # 10, whose chip c(8) is 1, so it is sent as 0
    n_id, lmax = 2, pbch.LMAX_8
    mib = channel.rng("pbch_row13_mib").integers(0, 2, 24)
    payload = make_payload(mib, 8, 1)
    assert (payload >> 24) & 1 == 1 and pbch.G_PERM[24] == 10
    assert pbch.chip_index(lmax, 0)[10] == 8 and pbch.chips(n_id)[8] == 1
    setup = pbch.known_setup(n_id, lmax, SFN_AND_HALF_FRAME, payload)
    assert setup["applied_mask"] == SFN_AND_HALF_FRAME
    assert (setup["known_pos"] >> 10) & 1 == 1 and (setup["known_bits"] >> 10) & 1 == 0

    generator = channel.rng("pbch_row13")
    for snr in (20.0, 0.0, -3.0):
        soft = noisy_soft(payload, n_id, lmax, 3, snr, generator)
        result = pbch.decode(soft, n_id, lmax, 3, SFN_AND_HALF_FRAME, payload)
        assert result.found and result.payload == payload, snr
        assert pbch.crc_ok(result.c)
        assert result.applied_mask == SFN_AND_HALF_FRAME


def test_contradicting_known_bits_never_give_a_failing_crc():
    generator = channel.rng("pbch_contradict")
    found = 0
    not_found = 0
    for trial in range(36):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        mask = SFN_AND_HALF_FRAME | int(generator.integers(0, 1 << 24))
        choices = [i for i in range(32) if (mask >> i) & 1]
        wrong = payload ^ (1 << int(generator.choice(choices)))
        snr = (30.0, 0.0, -4.0)[trial % 3]
        soft = noisy_soft(payload, n_id, lmax, v, snr, generator)
        result = pbch.decode(soft, n_id, lmax, v, mask, wrong)
        if result.found:
            found += 1
            assert pbch.crc_ok(result.c), trial
            assert result.payload & result.applied_mask == wrong & result.applied_mask, trial
            assert result.payload != payload
        else:
            not_found += 1
    # a contradiction must not be silently absorbed every time
    assert not_found > found, (found, not_found)


def test_mask_without_sfn_bits_applies_unscrambled_bits_only():
    generator = channel.rng("pbch_partial_mask")
    for trial in range(12):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        mask = 0xFFFFFFFF & ~(1 << (25 + trial % 2))
        free = sum(1 << i for i in pbch.unscrambled(lmax))
        soft = noisy_soft(payload, n_id, lmax, 1, 2.0, generator)
        result = pbch.decode(soft, n_id, lmax, 1, mask, payload)
        assert result.applied_mask == mask & free
        assert result.found and result.payload == payload
        # a wrong scrambled bit outside the applied mask changes nothing
        other = pbch.decode(soft, n_id, lmax, 1, mask, payload ^ 0x00FF00FF)
        assert other.found and other.payload == payload and other.metric == result.metric


def test_v_bit_2_is_ignored_at_lmax_4():
    generator = channel.rng("pbch_v_bit2")
    payload = random_payload(generator)
    soft = noisy_soft(payload, 77, pbch.LMAX_4, 1, 1.0, generator)
    low = pbch.decode(soft, 77, pbch.LMAX_4, 1, 0, 0)
    high = pbch.decode(soft, 77, pbch.LMAX_4, 5, 0, 0)
    assert low.v == high.v == 1
    assert low.found and low.payload == high.payload == payload and low.metric == high.metric
    wrong = pbch.decode(soft, 77, pbch.LMAX_8, 5, 0, 0)
    assert not wrong.found or wrong.payload != payload


def test_early_termination_gives_the_same_result():
    generator = channel.rng("pbch_et")
    for trial in range(10):
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        mask = (SFN_AND_HALF_FRAME if trial % 2 else 0)
        soft = noisy_soft(payload, n_id, pbch.LMAX_8, 2, (-6.0, -3.0)[trial % 2], generator)
        plain = pbch.decode(soft, n_id, pbch.LMAX_8, 2, mask, payload)
        early = pbch.decode(soft, n_id, pbch.LMAX_8, 2, mask, payload, et_en=1)
        assert (plain.found, plain.payload, plain.metric) == \
            (early.found, early.payload, early.metric)


def test_flip_equals_freezing_at_value_in_float():
    # min-sum SCL is symmetric under a codeword flip, so both ways must give the
    # same metrics and, after removing u_known, the same paths
    generator = channel.rng("pbch_flip_float")
    for trial in range(6):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        mask = int(generator.integers(0, 1 << 32)) | (3 << 25)
        sent = pbch.encode_steps(payload, n_id, lmax, 0)
        llr = channel.qpsk_awgn_llr(sent["x"], -1.0, generator)
        tabs = pbch.tables(n_id, lmax, mask, payload)
        flip = np.array(tabs["flip"])
        at_value, metric_value = float_scl.decode(llr, tabs["frozen"], 8, tabs["u_known"])
        flipped, metric_flipped = float_scl.decode(np.where(flip == 1, -llr, llr),
                                                   tabs["frozen"], 8)
        assert np.array_equal(metric_value, metric_flipped)
        assert np.array_equal(at_value, flipped ^ tabs["u_known"][None, :])


def test_fixed_and_float_agree_at_high_snr():
    generator = channel.rng("pbch_fixed_float")
    for trial in range(18):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        mask = (0, SFN_AND_HALF_FRAME, int(generator.integers(0, 1 << 32)))[(trial // 3) % 3]
        soft = noisy_soft(payload, n_id, lmax, v, 0.0, generator)
        fixed = pbch.decode(soft, n_id, lmax, v, mask, payload)
        llr = pbch.llrs(soft, n_id, pbch.v_effective(v, lmax))
        found, decoded = pbch.float_decode(llr, n_id, lmax, mask, payload)
        assert fixed.found and found, trial
        assert fixed.payload == decoded == payload, trial


def test_decode_agrees_with_py3gpp_bch_decode():
    # py3gpp's decoder assumes L_max 8 and reads a_0..a_28 only
    generator = channel.rng("pbch_py3gpp_decode")
    compared = 0
    for trial in range(16):
        payload = random_payload(generator, lmax_extra=False)
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        sent = pbch.encode(payload, n_id, pbch.LMAX_8, v)
        llr = channel.qpsk_awgn_llr(sent, (-2.0, -6.0)[trial % 2], generator)
        descrambled = np.where(np.array(pbch.second_chips(n_id, v)) == 1, -llr, llr)
        _, crc_result, mib, sfn_lsb, half_frame, _ = nrBCHDecode(descrambled, 8, 8, n_id)
        result = pbch.decode(channel.quantize(llr), n_id, pbch.LMAX_8, v, 0, 0)
        if int(np.asarray(crc_result).ravel()[0]) != 0:
            continue
        compared += 1
        theirs = [int(b) for b in mib] + [int(b) for b in sfn_lsb] + [int(half_frame)]
        assert result.found and [(result.payload >> i) & 1 for i in range(29)] == theirs, trial
    assert compared >= 12, compared


def test_known_bits_lower_the_error_count():
    # the same 80 realizations at -9.5 dB with no known bits and with the SFN
    # and half-frame bits known, in the fixed-point model and the float baseline
    generator = channel.rng("pbch_known_gain")
    errors = {"fixed": [0, 0], "float": [0, 0]}
    masks = (0, SFN_AND_HALF_FRAME)
    for _ in range(80):
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        llr = channel.qpsk_awgn_llr(pbch.encode(payload, n_id, pbch.LMAX_8, v), -9.5, generator)
        soft = channel.quantize(llr)
        combined = pbch.float_llrs(llr, n_id, v)
        for index, mask in enumerate(masks):
            fixed = pbch.decode(soft, n_id, pbch.LMAX_8, v, mask, payload)
            errors["fixed"][index] += not (fixed.found and fixed.payload == payload)
            found, decoded = pbch.float_decode(combined, n_id, pbch.LMAX_8, mask, payload)
            errors["float"][index] += not (found and decoded == payload)
    for kind in errors:
        assert errors[kind][1] < errors[kind][0], errors
    assert errors["fixed"][0] >= 3, errors
    assert errors["fixed"][1] <= errors["float"][1] + 3, errors


def test_noise_only_is_never_found_with_a_failing_crc():
    generator = channel.rng("pbch_noise")
    for trial in range(12):
        soft = np.clip(np.rint(generator.normal(0.0, 12.0, 864)), -32, 31).astype(np.int64)
        result = pbch.decode(soft, 9, trial % 3, 0, (0, SFN_AND_HALF_FRAME)[trial % 2], 0)
        if result.found:
            assert pbch.crc_ok(result.c)


def test_pbch_record_layout():
    payload = 0x80000001 | (1 << 24)
    mask = (1 << 25) | (1 << 26) | 1
    beats = records.pbch_record(7, 3, 39, 2, 88, 5, 1, records.FOUND, payload, mask, 1234, 600)
    assert len(beats) == 3
    assert beats[0] >> 60 == 3 and (beats[0] >> 58) & 3 == 0
    assert (beats[0] >> 18) & 0x3F == 39 and (beats[0] >> 12) & 3 == 2
    assert (beats[0] >> 5) & 0x7F == 88 and beats[0] & 7 == 5
    assert beats[1] >> 56 == 32 and (beats[1] >> 52) & 3 == 1
    assert (beats[1] >> 16) & 0xFFFFF == 1234 and beats[1] & 0xFFFF == 600
    assert beats[2] >> 63 == 1 and (beats[2] >> 32) & 1 == 1 and (beats[2] >> (63 - 24)) & 1 == 1
    assert (beats[2] >> 31) & 1 == 1 and (beats[2] >> (31 - 25)) & 1 == 1
    fields = records.unpack(beats)
    assert fields["PAYLOAD"] == payload and fields["MASK"] == mask and fields["V"] == 5
    assert "FOUND" in records.describe(beats)

    missed = records.unpack(records.pbch_record(7, 3, 1, 0, 0, 0, 2, records.NOT_FOUND,
                                                payload, mask, 99, 500))
    assert missed["PAYLOAD"] == 0 and missed["MASK"] == mask and missed["METRIC"] == 0
    assert missed["CYCLES"] == 500
    late = records.pbch_record(7, 3, 1, 0, 0, 0, 2, records.DEADLINE, payload, mask, 99, 500)
    assert late[2] == 0 and late[1] & 0xFFFFF == 0

    summary = records.summary_record(7, 3, jobs=4, pbchs=3)
    assert (summary[1] >> 32) & 7 == 3
    assert records.unpack(summary)["PBCHS"] == 3
    assert records.summary_record(7, 3, jobs=4) == records.summary_record(7, 3, jobs=4, pbchs=0)


def test_list_of_sixteen():
    generator = channel.rng("pbch_l16")
    for trial in range(6):
        lmax = trial % 3
        payload = random_payload(generator)
        n_id = int(generator.integers(0, 1008))
        v = int(generator.integers(0, 8))
        mask = SFN_AND_HALF_FRAME if trial % 2 else 0
        clean = channel.noiseless(pbch.encode(payload, n_id, lmax, v), 12)
        result = pbch.decode(clean, n_id, lmax, v, mask, payload, list_size=16)
        assert result.found and result.payload == payload and result.metric == 0, trial
        assert sum(result.report["occupied"]) == 16
        # noisy: records equal with early termination on and off
        soft = noisy_soft(payload, n_id, lmax, v, -4.0, generator)
        plain = pbch.decode(soft, n_id, lmax, v, mask, payload, list_size=16)
        early = pbch.decode(soft, n_id, lmax, v, mask, payload, list_size=16, et_en=1)
        assert (plain.found, plain.payload, plain.metric) == \
            (early.found, early.payload, early.metric), trial
