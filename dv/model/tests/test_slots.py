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
