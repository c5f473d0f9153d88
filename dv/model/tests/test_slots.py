"""Slot layer: refusals against an applying strobe and the exact deadline set."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from cmrmodel import records, slots  # noqa: E402

RNTI1 = slots.RNTI0 + 4


def _no_decode(soft, job, rntis):
    return {"status": "NO_DCI", "rnti_index": 15, "rnti": 0, "metric": 0, "payload": []}


FAR = 1 << 30


def _applying(model, cycle):
    """COMMIT long after the latest strobe, applied by a strobe in cycle."""
    assert model.apb_write(FAR, slots.CTRL, slots.CTRL_COMMIT) == 0
    opened, applied = model.strobe(cycle)
    assert opened and applied


def _instance():
    model = slots.Instance(_no_decode)
    model.strobe(0)
    model.release(list(model.queues))
    return model


def test_shadow_write_against_applying_strobe():
    # access phase in the strobe cycle or the cycle after: set up while pending
    for access, refused in ((0, 1), (1, 1), (2, 0), (3, 0)):
        model = _instance()
        _applying(model, 5000)
        assert model.apb_write(access, RNTI1, 0x1234) == refused
        assert model.shadow.image[RNTI1] == (0 if refused else 0x1234)
        assert not model.pending


def test_shadow_write_at_strobe_without_commit():
    model = _instance()
    model.strobe(5000)
    assert model.apb_write(1, RNTI1, 0x1234) == 0
    assert model.shadow.image[RNTI1] == 0x1234


def test_commit_and_cancel_against_applying_strobe():
    model = _instance()
    _applying(model, 5000)
    assert model.apb_write(0, slots.CTRL, slots.CTRL_COMMIT) == 0
    assert model.pending
    model = _instance()
    _applying(model, 5000)
    assert model.apb_write(0, slots.CTRL, slots.CTRL_CANCEL) == 0
    assert not model.pending and model.generation == 1
    assert model.apb_write(2, RNTI1, 0x4321) == 0


def test_deadline_set_from_start_cycles():
    # strobe 1 comes 90 cycles after strobe 0, so expiry is at 92 + V from strobe 0
    starts = [53, 143, 397, 644]
    for value, retired in ((552, {3}), (551, {3}), (553, set()), (51, {1, 2, 3})):
        model = slots.Instance(_no_decode)
        model.shadow.write(slots.CYCLES_PER_MS, 10000)
        model.shadow.write(slots.DEADLINE_GUARD, 10000 - value)
        for index in range(4):
            model.shadow.write(slots.DESC0 + 4 * index, slots.desc_word(cce=index))
        model.shadow.write(slots.DCI_SIZE0, 40)
        model.shadow.write(slots.RNTI0, 0x4601)
        model.pending = True
        model.strobe(0, starts=starts)
        slot = model.last_open
        slot.frozen = True
        opened, _ = model.strobe(90)
        assert not opened
        assert slot.deadline_jobs == retired, value
        statuses = [(record.beats[0] >> 58) & 3 for record in model.slot_records(slot) if record.job]
        assert statuses == [records.DEADLINE if job in retired else records.NO_DCI
                            for job in range(4)]


def _aborted_slot(posted):
    """A slot of two jobs aborted in mid-decode, settled with posted records."""
    model = slots.Instance(_no_decode)
    for index in range(2):
        model.shadow.write(slots.DESC0 + 4 * index, slots.desc_word(cce=index))
    model.shadow.write(slots.DCI_SIZE0, 40)
    model.pending = True
    model.strobe(0)
    slot = model.last_open
    slot.frozen = True
    model.apb_write(1000, slots.CTRL, slots.CTRL_ABORT)
    model.settle_abort(posted)
    return model, slot


def test_abort_settled_at_summary_entry():
    # every record but the summary posted, then the summary too
    for posted, flag in ((1, 1), (2, 1), (3, 0)):
        model, slot = _aborted_slot(posted)
        out = model.slot_records(slot)
        statuses = [(record.beats[0] >> 58) & 3 for record in out if record.job]
        assert statuses == [records.NO_DCI if job < posted else records.ABORTED
                            for job in range(2)]
        assert (out[-1].beats[0] >> 58) & 1 == flag, posted


def test_list_field():
    for code, size in ((1, 2), (2, 4), (3, 8), (4, 16)):
        assert slots.legal_value(slots.CFG, code | 0x130)
        bank = slots.Bank()
        bank.write(slots.CFG, code | 0xFFFFFFF8)
        assert bank.image[slots.CFG] == code | 0x1130 and bank.list_size == size
    for code in (0, 5, 6, 7):
        assert not slots.legal_value(slots.CFG, code)
        assert not slots.legal_value(slots.CFG, code | 0x138)
    assert slots.BANK_RESET[slots.CFG] == 0x3 and slots.BANK_FIELDS[slots.CFG] == 0x1137


def test_list_refusal_leaves_shadow():
    model = _instance()
    assert model.apb_write(FAR, slots.CFG, 0x4) == 0
    for code in (0, 5, 6, 7):
        assert model.apb_write(FAR, slots.CFG, code | 0x10) == 1
    assert model.shadow.image[slots.CFG] == 0x4 and model.shadow.list_size == 16
    assert model.active.list_size == 8


def _deadline_switch(first, second):
    """Slot 0 under bank first, strobe 1 applying bank second 500 cycles later.
    Each bank is (list code, MU, CYCLES_PER_MS, DEADLINE_GUARD)."""
    model = slots.Instance(_no_decode)
    for bank in (first, second):
        code, mu, cpms, guard = bank
        assert model.apb_write(FAR, slots.CFG, code | mu << 4) == 0
        assert model.apb_write(FAR, slots.CYCLES_PER_MS, cpms) == 0
        assert model.apb_write(FAR, slots.DEADLINE_GUARD, guard) == 0
        assert model.apb_write(FAR, slots.CTRL, slots.CTRL_COMMIT) == 0
        if bank is first:
            model.strobe(0)
            slot = model.last_open
        else:
            _, applied = model.strobe(500, busy=False)
            assert applied
    return model, slot


def test_deadline_guard_of_own_snapshot():
    # 16 to 8: the slot time of the new bank, the guard of 3,072 of slot 0
    model, slot = _deadline_switch((4, 0, 3400, 3072), (3, 1, 6224, 2048))
    assert slot.bank.list_size == 16 and model.active.list_size == 8
    assert slot.deadline_offset == 2 + (6224 >> 1) - 3072
    # 8 to 16: the guard of 2,048 of slot 0, never the new 3,072
    model, slot = _deadline_switch((3, 3, 40000, 2048), (4, 2, 8352, 3072))
    assert slot.bank.list_size == 8 and model.active.list_size == 16
    assert slot.deadline_offset == 2 + (8352 >> 2) - 2048
    # the new guard alone would give a value below 1
    assert model.active.deadline() < 1


def _pbch_bank(pbch_descs, lmax=1, n_id=5, pdcch=0, sizes=(40,)):
    bank = slots.Bank()
    bank.write(slots.PBCH_CFG, slots.pbch_cfg_word(n_id, lmax))
    for index, (cce, v) in pbch_descs.items():
        bank.write(slots.PBCH_DESC0 + 4 * index, slots.pbch_desc_word(1, cce, v))
    for size_index, size in enumerate(sizes):
        bank.write(slots.DCI_SIZE0 + 4 * size_index, size)
    for index in range(pdcch):
        bank.write(slots.DESC0 + 4 * index, slots.desc_word(cce=index % 96))
    return bank


def test_pbch_register_fields():
    assert slots.legal_value(slots.PBCH_CFG, slots.pbch_cfg_word(1007, 2))
    assert not slots.legal_value(slots.PBCH_CFG, slots.pbch_cfg_word(1008, 0))
    assert not slots.legal_value(slots.PBCH_CFG, slots.pbch_cfg_word(0, 3))
    assert slots.legal_value(slots.PBCH_DESC0 + 12, slots.pbch_desc_word(0, 88, 7))
    assert not slots.legal_value(slots.PBCH_DESC0, slots.pbch_desc_word(0, 89, 0))
    assert slots.legal_value(slots.PBCH_KMASK, 0xFFFFFFFF)
    bank = slots.Bank()
    bank.write(slots.PBCH_DESC0, 0xFFFFFFFF)
    assert bank.image[slots.PBCH_DESC0] == 0x77F1
    bank.write(slots.PBCH_CFG, 0xFFFFFFFF)
    assert bank.image[slots.PBCH_CFG] == 0x303FF
    assert 0x1CC not in slots.BANK_FIELDS and slots.PBCHS in slots.READ_ONLY
    assert slots.STATUS_REGS[slots.VERSION] == 0x00010004


def test_pbch_jobs_follow_pdcch_in_descriptor_order():
    bank = _pbch_bank({3: (80, 5), 0: (8, 7), 2: (40, 6)}, lmax=0, n_id=1001, pdcch=5)
    jobs, skipped = slots.expand(bank)
    assert skipped == 0 and len(jobs) == 8
    assert not any(job.pbch for job in jobs[:5])
    pbch = jobs[5:]
    assert [job.desc for job in pbch] == [0, 2, 3]
    assert [job.index for job in pbch] == [5, 6, 7]
    # V bit 2 is cleared at L_max 4
    assert [job.v for job in pbch] == [3, 2, 1]
    for job in pbch:
        assert (job.a, job.k, job.e, job.al_code, job.c_init, job.rnti_mask, job.css,
                job.size_index) == (32, 56, 864, 3, 1001, 1, 0, 0)
    bank.write(slots.PBCH_CFG, slots.pbch_cfg_word(1001, 2))
    assert [job.v for job in slots.expand(bank)[0][5:]] == [7, 6, 5]


def test_pbch_reserves_list_entries():
    # 48 single-size descriptors on distinct CCEs, four PBCH blocks: 36 PDCCH jobs
    bank = _pbch_bank({i: (8 * i, i) for i in range(4)}, pdcch=48)
    jobs, skipped = slots.expand(bank)
    assert len(jobs) == 40 and skipped == 12
    assert [job.pbch for job in jobs] == [False] * 36 + [True] * 4
    assert [job.desc for job in jobs[:36]] == list(range(36))
    bank.write(slots.PBCH_DESC0 + 4, slots.pbch_desc_word(0, 8, 1))
    jobs, skipped = slots.expand(bank)
    assert len(jobs) == 40 and skipped == 11 and sum(job.pbch for job in jobs) == 3


def test_pbch_never_merged():
    # a PDCCH pair with A 32 at AL 8 on the PBCH block's CCE and c_init N_ID
    bank = _pbch_bank({0: (0, 0), 1: (0, 0)}, n_id=7, sizes=(32,))
    bank.write(slots.CINIT0, 7)
    bank.write(slots.DESC0, slots.desc_word(cce=0, al_code=3))
    jobs, _ = slots.expand(bank)
    assert [(job.pbch, job.desc) for job in jobs] == [(False, 0), (True, 0), (True, 1)]


def test_pbch_snapshot_taken_at_open():
    model = slots.Instance(_no_decode)
    model.shadow.write(slots.PBCH_CFG, slots.pbch_cfg_word(17, 1))
    model.shadow.write(slots.PBCH_KMASK, 0x06000000)
    model.shadow.write(slots.PBCH_DESC0, slots.pbch_desc_word(1, 0, 2))
    model.pending = True
    model.strobe(0)
    slot = model.last_open
    model.shadow.write(slots.PBCH_CFG, slots.pbch_cfg_word(18, 2))
    model.pending = True
    slot.frozen = True
    model.release([slot])
    model.strobe(5000)
    assert slot.pbch == {"n_id": 17, "lmax": 1, "mask": 0x06000000, "kval": 0}
    assert slot.jobs[0].c_init == 17 and model.last_open.jobs[0].c_init == 18
