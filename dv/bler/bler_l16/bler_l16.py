#!/usr/bin/env python3
"""Error-rate points at list size 16: vectors, the verdict against the float L = 16 baseline, and the SNR search."""

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import perf  # noqa: E402
from cmrmodel import bler, channel, slots  # noqa: E402

LIST_SIZE = 16
DEADLINE_GUARD = 0xC00
COUNT = 5000
BATCHES = 10

# Operating points, Es/N0 in dB. Each was chosen from the floating-point L = 16
# baseline alone, in 0.1 dB steps of 5,000 realizations, on the realizations of
# the L = 8 points, whose noise draws are shared and scaled to each SNR: the step
# whose block error rate lies in 0.8e-2 to 1.25e-2 and is nearest 1e-2 (the snr
# action repeats such a step). AL 8 gave 32, 42 and 60 errors of 5,000 at -7.4, -7.5 and -7.6 dB,
# AL 16 gave 36 and 54 at -10.5 and -10.6 dB.
SNR = {8: -7.5, 16: -10.6}

POINTS = {"al8_l16": 8, "al16_l16": 16}


def frames(al, count, snr_db=None):
    """The realizations of one aggregation level: (payload, exact LLRs)."""
    return list(bler.realizations(al, SNR[al] if snr_db is None else snr_db, count,
                                  name=f"perf/bler/al{al}"))


def writer_of(name, al, start, chunk):
    """Realizations on disjoint candidates, 96 / AL per slot, at list size 16 with
    its deadline guard. Returns the writer and the map from (epoch, slot, job) to
    (point, realization index)."""
    per_slot = slots.MAX_CCE // al
    slot_total = -(-len(chunk) // per_slot)
    writer = perf.PerfWriter(name, {"seed": 17, "watchdog": 30000 * (slot_total + 4)})
    writer.perf.append("D")
    config = perf.base_config(list_size=LIST_SIZE, cinits=(bler.C_INIT, bler.C_INIT))
    config["guard"] = DEADLINE_GUARD
    config["rntis"] = [bler.RNTI] + perf.RNTIS[1:]
    config["desc"] = [perf.descriptor(i, al * i, al) for i in range(per_slot)]
    config["desc"] += perf.unused(range(per_slot, slots.NUM_DESC))
    writer.config(config)
    point = f"al{al}_l16"
    where = {}
    for base in range(0, len(chunk), per_slot):
        writer.strobe({"gap": 1500, "wait": "older", "delay": 4})
        soft = perf.full_slot_soft()
        for job, (payload, llr) in enumerate(chunk[base:base + per_slot]):
            begin = slots.SB_PER_CCE * al * job
            soft[begin:begin + len(llr)] = channel.quantize(llr)
            writer.sent.append((writer.model.epoch, writer.model.seq, payload, bler.RNTI))
            where[(writer.model.epoch, writer.model.seq, job)] = (point, start + base + job)
        writer.packet({"packet": {"soft": soft}})
    return writer, where


class L16Part(perf.ErrorRatePart):
    points = POINTS
    baseline = "floating point L = 16"
    source = "bler_l16.py"

    def frames(self, point, count, snr_db=None):
        return frames(POINTS[point], count, snr_db)

    def float_ok(self, point, frame):
        return bler.float_frame_ok(frame[0], frame[1], POINTS[point], LIST_SIZE)

    def good(self, point, frame, record):
        return perf.dci_good(frame[0], record)

    def label(self, point):
        al = POINTS[point]
        return f"AL {al} at L = 16, Es/N0 {SNR[al]:+.1f} dB"

    def writer(self, name, point, start, chunk):
        return writer_of(name, POINTS[point], start, chunk)


def main(argv=None):
    return perf.part_main(L16Part(), __doc__.splitlines()[0], argv, COUNT, BATCHES)


if __name__ == "__main__":
    sys.exit(main())
