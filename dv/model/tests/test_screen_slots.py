"""SC pre-screen at the slot level: registers, SCREENED records and summaries."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import (channel, construct, decoder, encode, rate_recovery,  # noqa: E402
                      records, scramble, screen, slots, topvec)

RNTI = 0x4601
C_INIT = 0x1234567
FAR = 1 << 30


def _decode(soft, job, rntis):
    return decoder.decode_job(soft, job, rntis)


def _model(descs, cfg=0x3, thresholds=None, pbch=()):
    """An instance whose first slot is open with PDCCH descriptors (CCE, AL code)
    of size 40 on RNTI 0, CFG cfg and the given thresholds."""
    model = slots.Instance(_decode)
    model.shadow.write(slots.CFG, cfg)
    model.shadow.write(slots.DCI_SIZE0, 40)
    model.shadow.write(slots.RNTI0, RNTI)
    model.shadow.write(slots.CINIT0, C_INIT)
    if thresholds is not None:
        low, high = slots.threshold_words(thresholds)
        model.shadow.write(slots.SCREEN_THR0, low)
        model.shadow.write(slots.SCREEN_THR1, high)
    for index, (cce, al_code) in enumerate(descs):
        model.shadow.write(slots.DESC0 + 4 * index, slots.desc_word(cce=cce, al_code=al_code))
    for index, (cce, v) in enumerate(pbch):
        model.shadow.write(slots.PBCH_DESC0 + 4 * index, slots.pbch_desc_word(1, cce, v))
    model.pending = True
    model.strobe(0)
    return model


def _send(model, soft):
    words = slots.pack_beats(soft)
    for index, word in enumerate(words):
        assert model.beat(slots.Beat(word, index == 0, model.seq & 0xF, index == len(words) - 1))


def _soft(jobs, total_cces=16):
    """Soft bits of the packet: a noiseless DCI on each (cce, al_code, True)
    entry, seeded noise on each (cce, al_code, False) entry."""
    soft = np.zeros(slots.SB_PER_CCE * total_cces, dtype=np.int64)
    generator = channel.rng("screen_slots")
    for cce, al_code, codeword in jobs:
        e = slots.SB_PER_CCE << al_code
        start = slots.SB_PER_CCE * cce
        if codeword:
            bits = encode.job_bits(generator.integers(0, 2, 40), RNTI, e, C_INIT)
            soft[start:start + e] = channel.noiseless(bits, 12)
        else:
            soft[start:start + e] = np.clip(np.rint(generator.normal(0, 10, e)), -31, 31)
    return soft


def _screen_of(soft, cce, al_code):
    e = slots.SB_PER_CCE << al_code
    code = construct.construct(40, e)
    start = slots.SB_PER_CCE * cce
    llr = rate_recovery.recover(soft[start:start + e], C_INIT, code["k"], e, code["n"])
    return screen.screen_code(llr, code, 255)[:2]


# records

class _Job:
    index, desc, cce, al_code, size_index, a = 5, 3, 16, 3, 1, 40


def test_screened_record_fields():
    beats = records.screened_record(9, 2, _Job, p=1234, m=40000, incomplete=True)
    assert len(beats) == 2
    assert (beats[0] >> 57) & 0x7 == records.SCREENED_FIELD
    fields = records.unpack(beats)
    assert (fields["TYPE"], fields["INCOMPLETE"], fields["SLOT"], fields["GEN"]) == (1, 1, 9, 2)
    assert (fields["JOB"], fields["DESC"], fields["CCE"], fields["AL"], fields["SIZE"]) \
        == (5, 3, 16, 3, 1)
    assert (fields["A"], fields["RIDX"], fields["RNTI"], fields["METRIC"], fields["CYCLES"]) \
        == (40, 15, 40000, 1234, 0)
    assert "SCREENED" in records.describe(beats, screened=True)


def test_screened_status_reads_as_no_dci_with_bit_57():
    # A SCREENED record is a NO_DCI record in bits 59:58 with bit 57 set, and no
    # other record sets bit 57
    screened = records.screened_record(9, 2, _Job, p=7, m=300)
    no_dci = records.job_record(9, 2, _Job, records.NO_DCI)
    assert (screened[0] >> 58) & 0x3 == records.NO_DCI
    assert screened[0] == no_dci[0] | (1 << 57)
    for status in (records.NO_DCI, records.DEADLINE, records.ABORTED):
        assert not (records.job_record(9, 2, _Job, status)[0] >> 57) & 1


def test_summary_screened_field():
    beats = records.summary_record(4, 1, jobs=6, screened=5)
    assert (beats[1] >> 6) & 0x3F == 5
    assert records.unpack(beats)["SCREENED"] == 5
    assert records.summary_record(4, 1, jobs=6)[1] == beats[1] & ~(0x3F << 6)


# registers

def test_register_values():
    assert slots.BANK_FIELDS[slots.CFG] == 0x1137
    assert slots.BANK_FIELDS[slots.SCREEN_THR0] == 0xFFFFFFFF
    assert slots.BANK_FIELDS[slots.SCREEN_THR1] == 0xFF
    assert slots.SCREEN_THR_RESET == [32, 52, 72, 76, 77]
    assert slots.BANK_RESET[slots.SCREEN_THR0] == 0x4C483420
    assert slots.BANK_RESET[slots.SCREEN_THR1] == 0x4D
    assert slots.BANK_RESET[slots.CFG] == 0x3
    assert slots.status_regs(False)[slots.VERSION] == 0x00010004
    assert slots.status_regs(False)[slots.CAPS] == 0x00000002
    assert slots.status_regs(True)[slots.CAPS] == 0x00002003
    for build in (False, True):
        assert slots.is_active(slots.SCREEN_THR0 + slots.ACTIVE_OFFSET, build)
        assert slots.is_active(0x45C, build)


def test_reset_thresholds_follow_the_package():
    assert slots.package_thresholds() == slots.SCREEN_THR_RESET
    assert slots.package_thresholds("SCREEN_THR_DEFAULT = {5{8'd255}};") == [255] * 5
    assert slots.package_thresholds("SCREEN_THR_DEFAULT = {8'd50, 8'd40, 8'd30, 8'd20, 8'd10};") \
        == [10, 20, 30, 40, 50]
    assert slots.package_thresholds("SCREEN_THR_DEFAULT = '{8'h32, 8'd40, 8'd30, 8'd20, 8'd10};") \
        == [10, 20, 30, 40, 50]
    for text in ("", "SCREEN_THR_DEFAULT = {4{8'd1}};", "SCREEN_THR_DEFAULT = {8'd256, 8'd1};"):
        try:
            slots.package_thresholds(text)
        except ValueError:
            continue
        raise AssertionError(f"'{text}' was read")


def test_threshold_fields():
    bank = slots.Bank()
    assert bank.screen_en == 0 and bank.screen_thr == slots.SCREEN_THR_RESET
    bank.write(slots.CFG, 0xFFFFFFFB)
    assert bank.image[slots.CFG] == 0x1133 and bank.screen_en == 1
    bank.write(slots.SCREEN_THR0, 0x08040201)
    bank.write(slots.SCREEN_THR1, 0xFFFFFF10)
    assert bank.image[slots.SCREEN_THR1] == 0x10
    assert bank.screen_thr == [1, 2, 4, 8, 16]
    assert slots.threshold_words([1, 2, 4, 8, 16]) == (0x08040201, 0x10)
    for value in (0, 0xFFFFFFFF):
        assert slots.legal_value(slots.SCREEN_THR0, value)
        assert slots.legal_value(slots.SCREEN_THR1, value)
    assert slots.legal_value(slots.CFG, 0x1003)


def test_screen_fields_are_refused_while_commit_pending():
    model = slots.Instance(_decode)
    model.strobe(0)
    assert model.apb_write(FAR, slots.CTRL, slots.CTRL_COMMIT) == 0
    assert model.apb_write(FAR, slots.SCREEN_THR0, 0x01020304) == 1
    assert model.apb_write(FAR, slots.CFG, 0x1003) == 1
    assert model.shadow.image[slots.SCREEN_THR0] == slots.BANK_RESET[slots.SCREEN_THR0]
    assert model.shadow.screen_en == 0


# scenario configuration

def test_case_configuration_writes():
    writes = dict(topvec.config_writes({"cfg": {"list": 8, "screen": 1},
                                        "screen_thr": [10, 20, 30, 40, 50]}))
    assert writes[slots.CFG] == 0x1003
    assert writes[slots.SCREEN_THR0] == 0x281E140A and writes[slots.SCREEN_THR1] == 50
    writes = dict(topvec.config_writes({"screen_thr": {"8": 7, "16": "0x11"}}))
    assert writes[slots.SCREEN_THR0] == 0x07483420 and writes[slots.SCREEN_THR1] == 0x11
    writes = dict(topvec.config_writes({"screen_thr": 0}))
    assert writes[slots.SCREEN_THR0] == 0 and writes[slots.SCREEN_THR1] == 0
    writes = topvec.config_writes({"cfg": {"list": 8}})
    assert writes == [(slots.CFG, 0x3)]
    assert [a for a, _ in topvec.config_writes({"cinit": [1, 2], "screen_thr": 1, "sizes": [40]})] \
        == [slots.CINIT0, slots.CINIT0 + 4, slots.SCREEN_THR0, slots.SCREEN_THR1, slots.DCI_SIZE0]


# slot model

JOBS = [(0, 2, True), (4, 1, False), (6, 1, True), (8, 3, False)]


def _records(cfg, thresholds=None, jobs=JOBS, pbch=()):
    model = _model([(cce, al) for cce, al, _ in jobs], cfg, thresholds, pbch)
    soft = _soft(jobs, 24 if pbch else 16)
    _send(model, soft)
    return model, soft, model.slot_records(model.last_open)


def test_provisional_thresholds_pass_noise():
    _, _, off = _records(0x3)
    _, _, on = _records(0x1003)
    assert [r.beats for r in off] == [r.beats for r in on]


def test_screen_off_ignores_thresholds():
    _, _, plain = _records(0x3)
    _, _, zero = _records(0x3, [0] * 5)
    assert [r.beats for r in plain] == [r.beats for r in zero]
    assert [r.masks for r in plain] == [r.masks for r in zero]


def test_screen_rejects_noise_and_passes_codewords():
    _, _, off = _records(0x3)
    # 256 P / M of the two noise jobs is about 34 and 72
    model, soft, on = _records(0x1003, [20] * 5)
    kinds = []
    for job, (cce, al_code, codeword), record_off, record_on in zip(
            model.last_open.jobs, JOBS, off, on):
        p, m = _screen_of(soft, cce, al_code)
        if 256 * p > 20 * m:
            assert record_on.beats == records.screened_record(
                model.last_open.seq, model.last_open.gen, job, p, m)
            assert record_on.masks == [records.WORD_MASK] * 2
            assert "SCREENED" in record_on.text
            kinds.append("screened")
        else:
            assert record_on.beats == record_off.beats and record_on.masks == record_off.masks
            kinds.append("passed")
        if codeword:
            assert p == 0
    assert kinds == ["passed", "screened", "passed", "screened"]
    summary = records.unpack(on[-1].beats)
    assert (summary["JOBS"], summary["DCIS"], summary["SCREENED"], summary["DEADLINE"]) \
        == (4, 2, 2, 0)
    assert records.unpack(off[-1].beats)["SCREENED"] == 0


def test_threshold_zero_rejects_every_job_with_p_above_zero():
    model, soft, on = _records(0x1003, [0] * 5)
    for (cce, al_code, _), record in zip(JOBS, on):
        p, m = _screen_of(soft, cce, al_code)
        assert ((record.beats[0] >> 57) & 0x7 == records.SCREENED_FIELD) == (p > 0)


def test_threshold_taken_by_aggregation_level():
    # T_2 = 255 and every other level 0
    model, soft, on = _records(0x1003, [0, 255, 0, 0, 0])
    for (cce, al_code, _), record in zip(JOBS, on):
        p, m = _screen_of(soft, cce, al_code)
        t = 255 if al_code == 1 else 0
        assert ((record.beats[0] >> 57) & 0x7 == records.SCREENED_FIELD) == (256 * p > t * m)
    assert [(r.beats[0] >> 57) & 0x7 == records.SCREENED_FIELD for r in on[:-1]] \
        == [False, False, False, True]


def test_abort_wins_over_screen():
    model = _model([(4, 1)], 0x1003, [0] * 5)
    _send(model, _soft([(4, 1, False)]))
    model.abort(5)
    out = model.slot_records(model.last_open)
    assert records.unpack(out[0].beats)["STATUS"] == records.ABORTED
    assert records.unpack(out[-1].beats)["SCREENED"] == 0


def test_incomplete_screened_job():
    model = _model([(4, 1)], 0x1003, [0] * 5)
    soft = _soft([(4, 1, False)])[: slots.SB_PER_CCE * 5]
    words = slots.pack_beats(soft)
    for index, word in enumerate(words):
        assert model.beat(slots.Beat(word, index == 0, model.seq & 0xF, index == len(words) - 1))
    record = model.slot_records(model.last_open)[0]
    assert (record.beats[0] >> 57) & 0x7 == records.SCREENED_FIELD
    assert records.unpack(record.beats)["INCOMPLETE"] == 1


def test_flexible_slot_keeps_alternatives_and_masks_the_count():
    model = _model([(4, 1)], 0x1003, [0] * 5)
    _send(model, _soft([(4, 1, False)]))
    slot = model.last_open
    slot.flexible = "abort"
    out = model.slot_records(slot)
    assert (out[0].beats[0] >> 57) & 0x7 == records.SCREENED_FIELD
    assert out[0].alt == records.job_record(slot.seq, slot.gen, slot.jobs[0], records.ABORTED)
    assert out[-1].masks[1] & records.field_mask(11, 6) == 0


def test_pbch_is_exempt():
    model = _model([], 0x1003, [0] * 5, pbch=[(0, 0)])
    soft = np.asarray(channel.rng("screen_pbch").integers(-20, 21, slots.SB_PER_CCE * 8))
    _send(model, soft)
    out = model.slot_records(model.last_open)
    assert records.unpack(out[0].beats)["TYPE"] == records.TYPE_PBCH
    assert records.unpack(out[-1].beats)["SCREENED"] == 0


def test_scrambling_is_undone_before_the_screen():
    # a noiseless codeword sent under the slot's c_init has P = 0
    soft = _soft([(0, 2, True)])
    assert _screen_of(soft, 0, 2)[0] == 0
    e = slots.SB_PER_CCE << 2
    assert np.any(scramble.prbs(C_INIT, e) == 1)


# a scenario through the vector writer

def _scenario(screen_on):
    cfg = {"list": 8, "et": 1}
    config = {"cfg": cfg, "cinit": [19088743, 44752271], "sizes": [40, 12], "rntis": [65535, 17921],
              "desc": [{"index": 0, "css": 1, "cce": 0, "al": 8, "sizes": [0], "rntis": [0]},
                       {"index": 1, "cce": 8, "al": 4, "sizes": [0, 1], "rntis": [1]},
                       {"index": 2, "cce": 12, "al": 2, "sizes": [1], "rntis": [0]}]}
    if screen_on:
        cfg["screen"] = 1
        config["screen_thr"] = {"2": 20, "4": 20, "8": 20}
    return {"seed": 3, "config": config, "events": [
        {"strobe": {"gap": 300}},
        {"packet": {"cces": 16, "content": "random",
                    "dcis": [{"cce": 0, "al": 8, "size": 0, "rnti": 0, "snr": 4.0}]}, "at": 2},
        {"apb": "sync"}]}


def test_scenario_with_the_screen_on():
    writers = []
    for screen_on in (False, True):
        writer = topvec.Writer("screen_scenario", _scenario(screen_on))
        writer.run()
        writers.append(writer)
    off, on = ([r for s in w.model.queues for r in w.model.slot_records(s)] for w in writers)
    assert any("W -1 -2 058 14141420" in line for line in writers[1].apb)
    assert any(line.startswith("W -1 -2 040 00001103") for line in writers[1].apb)
    screened = 0
    for record_off, record_on in zip(off[:-1], on[:-1]):
        if "SCREENED" in record_on.text:
            screened += 1
        else:
            assert record_on.beats == record_off.beats and record_on.masks == record_off.masks
    # the DCI at CCE 0 passes, the three noise-only jobs are rejected at T = 20
    assert "DCI" in on[0].text and screened == 3
    assert records.unpack(on[-1].beats)["SCREENED"] == 3
    assert records.unpack(off[-1].beats)["SCREENED"] == 0
