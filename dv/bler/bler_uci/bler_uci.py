#!/usr/bin/env python3
"""UCI error-rate points of the base-station build: vectors, the verdict against the float baseline with PC bits, and the SNR search."""

import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import perf  # noqa: E402
from cmrmodel import bler, channel, records, slots  # noqa: E402

LIST_SIZE = 8
DEADLINE_GUARD = 5376
COUNT = 5000
BATCHES = 10

# (A, E) of each point
POINTS = {"uci_a12_e600": (12, 600), "uci_a19_e120": (19, 120), "uci_a40_e96": (40, 96)}

# Operating points, Es/N0 in dB. Each was chosen from the floating-point L = 8
# baseline alone, in 0.1 dB steps of the point's 5,000 shared realizations (the
# snr action): the step whose block error rate lies in 0.8e-2 to 1.25e-2 and is
# nearest 1e-2. A = 12 gave 57 and 45 errors at -11.0 and -10.9 dB, A = 19 gave
# 45, 51 and 64 at -2.5, -2.6 and -2.7 dB, and A = 40 gave 59 and 45 at +2.2 and +2.3 dB.
SNR = {"uci_a12_e600": -10.9, "uci_a19_e120": -2.6, "uci_a40_e96": 2.3}

# Soft-bit scale rule, fixed before any instance run: the largest of SCALES
# whose expected fraction of clipped soft bits at the point's SNR is below
# CLIP_LIMIT, else the smallest. The fraction comes from the LLR's Gaussian law
# at that SNR, never from error counts.
SCALES = (8.0, 6.0, 4.0)
CLIP_LIMIT = 0.05


def clipped_fraction(snr_db, scale):
    """Expected fraction of soft bits whose scaled LLR lies beyond 31.5 in
    magnitude, so that quantization clips it. The exact LLR of a QPSK bit at
    Es/N0 = 1/n0 is Gaussian with mean 2/n0 and variance 4/n0."""
    n0 = 10.0 ** (-snr_db / 10.0)
    mean = 2.0 / n0
    sigma = math.sqrt(4.0 / n0)
    limit = (channel.CH_MAX + 0.5) / scale
    upper = 0.5 * math.erfc((limit - mean) / (sigma * math.sqrt(2.0)))
    lower = 0.5 * math.erfc((limit + mean) / (sigma * math.sqrt(2.0)))
    return upper + lower


def scale_of(snr_db):
    for scale in SCALES:
        if clipped_fraction(snr_db, scale) < CLIP_LIMIT:
            return scale
    return SCALES[-1]


def frames(point, count, snr_db=None):
    """The realizations of one point: (payload, exact LLRs of f_0 to f_(E-1))."""
    a, e = POINTS[point]
    return list(bler.uci_realizations(a, e, SNR[point] if snr_db is None else snr_db, count,
                                      name=f"perf/bler/{point}"))


def per_slot(e):
    return min(slots.NUM_UCI, slots.SB_PER_BANK // e)


def writer_of(name, point, start, chunk):
    """Realizations side by side in each slot's packet, one UCI descriptor each
    and no PDCCH or PBCH descriptor. Returns the writer and the map from
    (epoch, slot, job) to (point, realization index)."""
    a, e = POINTS[point]
    scale = scale_of(SNR[point])
    count = per_slot(e)
    slot_total = -(-len(chunk) // count)
    writer = perf.PerfWriter(name, {"seed": 17, "watchdog": 30000 * (slot_total + 4)},
                             uci_en=True)
    writer.perf.append("D")
    config = perf.base_config(list_size=LIST_SIZE, cinits=(bler.C_INIT, bler.C_INIT))
    config["guard"] = DEADLINE_GUARD
    config["desc"] = perf.unused(range(slots.NUM_DESC))
    config["uci"] = [{"index": i, "start": i * e // slots.SB_PER_START, "e": e, "a": a}
                     for i in range(count)]
    writer.config(config)
    where = {}
    for base in range(0, len(chunk), count):
        group = chunk[base:base + count]
        if len(group) < count:
            config = {"uci": [{"index": i, "valid": 0} for i in range(len(group), count)]}
            writer.config(config)
        writer.strobe({"gap": 1500, "wait": "older", "delay": 4})
        soft = np.zeros(len(group) * e, dtype=np.int64)
        for job, (_, llr) in enumerate(group):
            soft[job * e:(job + 1) * e] = channel.quantize(llr, scale)
            where[(writer.model.epoch, writer.model.seq, job)] = (point, start + base + job)
        writer.raw_packet(soft)
    return writer, where


class UciPart(perf.ErrorRatePart):
    points = POINTS
    ratio = True
    source = "bler_uci.py"

    def frames(self, point, count, snr_db=None):
        return frames(point, count, snr_db)

    def float_ok(self, point, frame):
        return bler.uci_float_ok(frame[0], frame[1], POINTS[point][1], LIST_SIZE)

    def good(self, point, frame, record):
        return (record["TYPE"] == records.TYPE_UCI and record["STATUS"] == records.FOUND
                and list(record["PAYLOAD"]) == [int(b) for b in frame[0]])

    def label(self, point):
        a, e = POINTS[point]
        return (f"UCI A = {a}, E = {e} at Es/N0 {SNR[point]:+.1f} dB, "
                f"scale {scale_of(SNR[point]):g}")

    def writer(self, name, point, start, chunk):
        return writer_of(name, point, start, chunk)


def scales(points):
    """The scale rule at each point's SNR, with the clipped fraction of every scale."""
    for point in points:
        fractions = ", ".join(f"{clipped_fraction(SNR[point], scale):.2%} at {scale:g}"
                              for scale in SCALES)
        perf.log(f"{point} at Es/N0 {SNR[point]:+.1f} dB: scale {scale_of(SNR[point]):g} "
                 f"(soft bits clipped: {fractions})")
    return 0


def main(argv=None):
    return perf.part_main(UciPart(), __doc__.splitlines()[0], argv, COUNT, BATCHES,
                          {"scale": scales})


if __name__ == "__main__":
    sys.exit(main())
