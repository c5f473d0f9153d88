"""INCOMPLETE bit of job and PBCH records against the slot's written length."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import channel, pbch, records, slots  # noqa: E402

N_ID = 321
LMAX = 1
PAYLOAD = 0x0A5C3F20


def _no_decode(soft, job, rntis):
    return {"status": "NO_DCI", "rnti_index": 15, "rnti": 0, "metric": 0, "payload": []}


def _always_dci(soft, job, rntis):
    return {"status": "DCI", "rnti_index": 0, "rnti": rntis[0], "metric": 17,
            "payload": [1, 0] * (job["a"] // 2)}


def _model(descs=(), pbch_descs=(), decode=_no_decode, size=40):
    """An instance whose first slot is open with the given PDCCH (CCE, AL code) and
    PBCH (CCE, V) descriptors."""
    model = slots.Instance(decode)
    model.shadow.write(slots.DCI_SIZE0, size)
    model.shadow.write(slots.RNTI0, 0x4601)
    model.shadow.write(slots.PBCH_CFG, slots.pbch_cfg_word(N_ID, LMAX))
    for index, (cce, al_code) in enumerate(descs):
        model.shadow.write(slots.DESC0 + 4 * index, slots.desc_word(cce=cce, al_code=al_code))
    for index, (cce, v) in enumerate(pbch_descs):
        model.shadow.write(slots.PBCH_DESC0 + 4 * index, slots.pbch_desc_word(1, cce, v))
    model.pending = True
    model.strobe(0)
    return model


def _send(model, soft, beats=None, last=True):
    """The packet of the current slot, cut to beats beats, TLAST on its last beat."""
    words = slots.pack_beats(soft)
    if beats is not None:
        words = (words + [0] * beats)[:beats]
    for index, word in enumerate(words):
        assert model.beat(slots.Beat(word, index == 0, model.seq & 0xF,
                                     last and index == len(words) - 1))


def _fields(model, slot=None):
    slot = model.last_open if slot is None else slot
    return [records.unpack(record.beats) for record in model.slot_records(slot)]


def _block(cce, v=0):
    """Soft bits of a full bank with one noiseless PBCH block at cce."""
    soft = np.zeros(slots.MAX_BEATS * slots.SB_PER_BEAT, dtype=np.int64)
    bits = np.asarray(pbch.encode(PAYLOAD, N_ID, LMAX, v), dtype=int)
    start = slots.SB_PER_CCE * cce
    soft[start:start + pbch.E] = channel.noiseless(bits, channel.CH_MAX)
    return soft


def test_worked_example_of_the_specification():
    # TLAST with beat 499: CCE 32 AL 4 and CCE 36 AL 1 complete, CCE 36 AL 2 not
    model = _model(descs=[(32, 2), (36, 0), (36, 1)])
    _send(model, np.ones(500 * 8, dtype=np.int64), beats=500)
    slot = model.last_open
    assert slot.frozen and not slot.short
    assert model.written_beats(slot) == 500
    jobs = _fields(model)[:3]
    assert [(job["CCE"], job["AL"], job["INCOMPLETE"]) for job in jobs] == [
        (32, 2, 0), (36, 0, 0), (36, 1, 1)]
    # the last soft bits named there, and the beats that hold them
    last = [slots.SB_PER_CCE * job.cce + job.e - 1 for job in slot.jobs]
    assert last == [3887, 3995, 4103]
    assert [bit // 8 for bit in last] == [485, 499, 512]


def test_dci_record_keeps_its_dci_when_incomplete():
    model = _model(descs=[(36, 1)], decode=_always_dci)
    _send(model, np.ones(500 * 8, dtype=np.int64), beats=500)
    job, summary = _fields(model)
    assert job["STATUS"] == records.DCI and job["INCOMPLETE"] == 1 and job["METRIC"] == 17
    assert summary["DCIS"] == 1 and summary["SHORT"] == 0


def test_pbch_boundary_at_the_blocks_last_soft_bit():
    # CCE 0: last soft bit 863 in beat 107, lane 7. CCE 1: 971 in beat 121, lane 3.
    for cce, last_beat in ((0, 107), (1, 121), (88, 1295)):
        assert (slots.SB_PER_CCE * (cce + 8) - 1) // 8 == last_beat
        soft = _block(cce)
        for beats, complete in ((last_beat + 1, True), (last_beat, False)):
            model = _model(pbch_descs=[(cce, 0)])
            _send(model, soft, beats=beats)
            record, summary = _fields(model)
            if complete:
                assert record["STATUS"] == records.FOUND and record["INCOMPLETE"] == 0, cce
                assert record["PAYLOAD"] == PAYLOAD and record["METRIC"] >= 0
                assert summary["PBCHS"] == 1
            else:
                # the block decodes from its first 863 or so soft bits, but is never FOUND
                assert model.pbch_outcome(model.last_open, model.last_open.jobs[0]).found
                assert record["STATUS"] == records.NOT_FOUND and record["INCOMPLETE"] == 1
                assert record["PAYLOAD"] == 0 and record["METRIC"] == 0
                assert summary["PBCHS"] == 0


def test_pbch_packet_ending_before_the_block():
    model = _model(pbch_descs=[(40, 1)])
    _send(model, _block(40, 1), beats=100)
    record, summary = _fields(model)
    assert record["STATUS"] == records.NOT_FOUND and record["INCOMPLETE"] == 1
    assert record["PAYLOAD"] == 0 and record["METRIC"] == 0 and record["MASK"] == 0
    assert summary["PBCHS"] == 0 and summary["JOBS"] == 1


def test_slot_without_packet_has_every_job_incomplete():
    # A block never received decodes as the all-zero CRC input, which passes
    model = _model(descs=[(0, 3), (95, 0)], pbch_descs=[(0, 0), (88, 2)])
    model.strobe(5000)
    slot = model.slots[0]
    assert slot.frozen and slot.short and model.written_beats(slot) == 0
    assert model.pbch_outcome(slot, slot.jobs[2]).found
    fields = _fields(model, slot)
    assert [f["INCOMPLETE"] for f in fields[:4]] == [1, 1, 1, 1]
    assert [f["STATUS"] for f in fields[2:4]] == [records.NOT_FOUND] * 2
    assert all(f["PAYLOAD"] == 0 and f["METRIC"] == 0 for f in fields[2:4])
    assert fields[4]["SHORT"] == 1 and fields[4]["PBCHS"] == 0


def test_slot_ended_short_by_the_next_strobe():
    # 300 beats written without TLAST, then the strobe freezes the length
    model = _model(descs=[(20, 0), (21, 0)], pbch_descs=[(14, 0), (15, 0)])
    soft = _block(14)
    _send(model, soft, beats=300, last=False)
    model.strobe(5000)
    slot = model.slots[0]
    assert slot.short and model.written_beats(slot) == 300
    fields = _fields(model, slot)
    # CCE 20 ends in beat 283, CCE 21 in beat 296, PBCH at 14 in beat 296, at 15 in 310
    assert [f["INCOMPLETE"] for f in fields[:4]] == [0, 0, 0, 1]
    assert fields[2]["STATUS"] == records.FOUND and fields[2]["PAYLOAD"] == PAYLOAD
    assert fields[3]["STATUS"] == records.NOT_FOUND
    assert fields[4]["PBCHS"] == 1


def test_strobe_cannot_wait_for_a_summary_it_decides():
    # A slot with no job and no packet is flagged short only by the next strobe
    from cmrmodel import topvec

    def scenario(last):
        events = [{"strobe": {"gap": 300}}]
        if last:
            events.append({"packet": {"cces": 1}, "at": 2})
        events += [{"strobe": {"gap": 300, "wait": "all", "delay": 10}},
                   {"packet": {"cces": 1}, "at": 2}]
        return {"seed": 1, "events": events}

    try:
        topvec.Writer("blocked", scenario(False)).run()
    except ValueError as error:
        assert "the summary waits for that strobe" in str(error)
    else:
        raise AssertionError("a strobe that waits for a summary it decides was accepted")
    writer = topvec.Writer("ended", scenario(True))
    writer.run()
    assert [slot.short for slot in writer.model.queues] == [False, False]


def test_retired_records_carry_no_incomplete():
    # ABORT during expansion of a slot that never gets a packet
    model = _model(descs=[(0, 0)], pbch_descs=[(0, 0)])
    model.abort(10)
    model.strobe(5000)
    fields = _fields(model, model.slots[0])
    assert [(f["STATUS"], f["INCOMPLETE"]) for f in fields[:2]] == [(records.ABORTED, 0)] * 2
    # deadline at once on a slot whose jobs are all appended after it
    model = _model(descs=[(0, 0)], pbch_descs=[(0, 0)])
    model.active.write(slots.CYCLES_PER_MS, 0)
    model.strobe(2)
    fields = _fields(model, model.slots[0])
    assert [(f["STATUS"], f["INCOMPLETE"]) for f in fields[:2]] == [(records.DEADLINE, 0)] * 2


def test_record_packing_of_incomplete():
    job = slots.Job(3, 5, 0, 36, 1, 2, 40, 0, 1)
    beats = records.job_record(7, 2, job, records.NO_DCI, cycles=400, incomplete=True)
    assert (beats[0] >> 56) & 1 == 1 and records.unpack(beats)["INCOMPLETE"] == 1
    assert "incomplete" in records.describe(beats)
    for status in (records.DEADLINE, records.ABORTED):
        assert (records.job_record(7, 2, job, status, incomplete=True)[0] >> 56) & 1 == 0
        assert (records.pbch_record(7, 2, 1, 0, 0, 0, 1, status, incomplete=True)[0] >> 56) & 1 == 0
    found = records.pbch_record(7, 2, 1, 0, 0, 0, 1, records.FOUND, 0x1234, 0x6000000, 99, 400,
                                incomplete=True)
    fields = records.unpack(found)
    assert fields["STATUS"] == records.NOT_FOUND and fields["INCOMPLETE"] == 1
    assert fields["PAYLOAD"] == 0 and fields["METRIC"] == 0
    assert fields["MASK"] == 0x6000000 and fields["CYCLES"] == 400
    assert records.pbch_record(7, 2, 1, 0, 0, 0, 1, records.FOUND)[0] >> 56 & 1 == 0
