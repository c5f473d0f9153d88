"""The shared error-rate judge of perf.py on records written here."""

import contextlib
import io
import os
import sys
import tempfile
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import perf  # noqa: E402
from cmrmodel import records  # noqa: E402

COUNT = 100
BATCHES = 2


class CountingPart(perf.ErrorRatePart):
    """Realization i of a point is its index. The baseline loses every tenth,
    and the instance's record is good when it holds a DCI."""

    points = ("near", "far")
    source = "test_bler_judge.py"

    def frames(self, point, count, snr_db=None):
        return list(range(count))

    def float_ok(self, point, frame):
        return frame % 10 != 0

    def good(self, point, frame, record):
        return record["STATUS"] == records.DCI

    def label(self, point):
        return f"point {point}"


def write_run(out, lost, skip=()):
    """Writes frames.txt and received.txt of every batch. Realizations in `lost`
    get a NO_DCI record, and the batches in `skip` get no received.txt."""
    size = COUNT // BATCHES
    for point in CountingPart.points:
        for batch in range(BATCHES):
            name = f"{point}_batch{batch:02d}"
            os.makedirs(os.path.join(out, name))
            frames = []
            received = []
            for job in range(size):
                index = batch * size + job
                frames.append(f"1 0 {job} {point} {index}")
                status = records.NO_DCI if index in lost else records.DCI
                job_fields = SimpleNamespace(index=job, desc=0, cce=0, al_code=3, size_index=0,
                                             a=40)
                beats = records.job_record(0, 1, job_fields, status, rnti_index=0,
                                           payload=[0] * 40)
                received.append("1 0 " + " ".join(f"{beat:016x}" for beat in beats))
            with open(os.path.join(out, name, "frames.txt"), "w") as handle:
                handle.write("\n".join(["# epoch slot job point realization"] + frames) + "\n")
            if name not in skip:
                with open(os.path.join(out, name, "received.txt"), "w") as handle:
                    handle.write("\n".join(received) + "\n")


def judged(lost, skip=(), first=None):
    with tempfile.TemporaryDirectory() as out:
        write_run(out, lost, skip)
        text = io.StringIO()
        with contextlib.redirect_stdout(text):
            code = perf.judge(CountingPart(), out, COUNT, BATCHES, 1, list(CountingPart.points),
                              first)
    return code, text.getvalue().splitlines()


def test_judge_passes_within_the_factor():
    code, lines = judged(lost=set(range(0, COUNT, 8)))
    assert code == 0
    assert lines[0] == "point near: instance 13 of 100, floating point 10 of 100"
    assert lines[1] == "FIGURE bler_near_rtl 0.13000"
    assert lines[2] == "FIGURE bler_near_float 0.10000"
    assert lines[-1] == "BLER PASSED"


def test_judge_fails_past_the_factor():
    code, lines = judged(lost=set(range(0, COUNT, 7)))
    assert code == 1
    assert "TARGET MISSED bler_far: 15 block errors against 1.3 x 10" in lines
    assert lines[-1] == "BLER FAILED"


def test_judge_fails_on_missing_records():
    code, lines = judged(lost=set(), skip={"far_batch01"})
    assert code == 1
    assert lines[0] == "batch far_batch01: records missing"
    assert "point far: instance 0 of 50, floating point 10 of 100" in lines
    assert lines[-1] == "BLER FAILED"


def test_judge_never_passes_a_partial_run():
    code, lines = judged(lost=set(), first=1)
    assert code == 1
    assert "point near: instance 0 of 50, floating point 5 of 50" in lines
    assert lines[-1] == "BLER PARTIAL: the first 50 realizations of each point only"
