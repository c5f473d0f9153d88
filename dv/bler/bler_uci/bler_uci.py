#!/usr/bin/env python3
"""UCI error-rate points of the base-station build: vectors, the verdict against the float baseline with PC bits, and the SNR search."""

import argparse
import math
import multiprocessing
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


def batch_names(points, batches):
    return [f"{point}_batch{batch:02d}" for point in points for batch in range(batches)]


def write_batches(out, count, batches, processes, points, first=None):
    size = -(-count // batches)
    for point in points:
        shared = frames(point, count)
        for batch in range(batches if first is None else min(first, batches)):
            start = batch * size
            name = f"{point}_batch{batch:02d}"
            writer, where = writer_of(name, point, start, shared[start:start + size])
            writer.write_all(out, processes)
            with open(os.path.join(out, name, "frames.txt"), "w") as handle:
                handle.write("# written by bler_uci.py: epoch slot job point realization\n")
                for (epoch, seq, job), (label, index) in sorted(where.items()):
                    handle.write(f"{epoch} {seq} {job} {label} {index}\n")


SHARED = {}


def float_errors(arguments):
    """Indexes of the realizations that the float baseline gets wrong, of one
    part of a point."""
    point, part, parts = arguments
    _, e = POINTS[point]
    shared = SHARED[point]
    return [index for index in range(part, len(shared), parts)
            if not bler.uci_float_ok(shared[index][0], shared[index][1], e, LIST_SIZE)]


def float_counts(points, count, processes, snr_db=None):
    parts = processes * 2
    for point in points:
        SHARED[point] = frames(point, count, snr_db)
    with multiprocessing.get_context("fork").Pool(processes) as pool:
        done = pool.map(float_errors, [(point, part, parts) for point in points
                                       for part in range(parts)])
    return {point: sum(len(errors) for errors in done[position * parts:(position + 1) * parts])
            for position, point in enumerate(points)}


def frame_good(frame, record):
    return (record["TYPE"] == records.TYPE_UCI and record["STATUS"] == records.FOUND
            and list(record["PAYLOAD"]) == [int(b) for b in frame[0]])


def point_text(point):
    a, e = POINTS[point]
    return (f"UCI A = {a}, E = {e} at Es/N0 {SNR[point]:+.1f} dB, "
            f"scale {scale_of(SNR[point]):g}")


def check(out, count, batches, processes, points, first=None):
    """Verdict of a run. With `first`, only the realizations of the first batches
    were run and both sides are counted over those alone, which is no verdict."""
    if first is not None and first < batches:
        count = min(count, first * -(-count // batches))
        batches = first
    outcome, missing = perf.rtl_outcomes(out, batch_names(points, batches))
    floating = float_counts(points, count, processes)
    failed = bool(missing)
    for name in missing:
        perf.log(f"batch {name}: records missing")
    for point in points:
        rtl_count = 0
        seen = 0
        for index, frame in enumerate(SHARED[point]):
            record = outcome.get((point, index))
            if record is None:
                continue
            seen += 1
            rtl_count += not frame_good(frame, record)
        ratio = f"{rtl_count / floating[point]:.2f}" if floating[point] else "undefined"
        perf.log(f"{point_text(point)}: instance {rtl_count} of {seen}, "
                 f"floating point {floating[point]} of {count}, ratio {ratio}")
        perf.log(f"FIGURE bler_{point}_rtl {rtl_count / max(seen, 1):.5f}")
        perf.log(f"FIGURE bler_{point}_float {floating[point] / count:.5f}")
        if seen != count:
            failed = True
        elif rtl_count > perf.BLER_FACTOR * floating[point]:
            perf.log(f"TARGET MISSED bler_{point}: {rtl_count} block errors against "
                     f"{perf.BLER_FACTOR} x {floating[point]}")
            failed = True
    if first is not None and not failed:
        perf.log(f"BLER PARTIAL: the first {count} realizations of each point only")
        return 1
    perf.log("BLER FAILED" if failed else "BLER PASSED")
    return 1 if failed else 0


def search(pairs, count, processes):
    """Block errors of the float baseline alone at each (point, Es/N0) pair."""
    for point, snr_db in pairs:
        errors = float_counts([point], count, processes, snr_db)[point]
        perf.log(f"{point} at Es/N0 {snr_db:+.2f} dB: floating point {errors} of {count} "
                 f"({errors / count:.4f})")
    return 0


def scales(points):
    """The scale rule at each point's SNR, with the clipped fraction of every scale."""
    for point in points:
        fractions = ", ".join(f"{clipped_fraction(SNR[point], scale):.2%} at {scale:g}"
                              for scale in SCALES)
        perf.log(f"{point} at Es/N0 {SNR[point]:+.1f} dB: scale {scale_of(SNR[point]):g} "
                 f"(soft bits clipped: {fractions})")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", choices=("batches", "check", "snr", "scale"))
    parser.add_argument("--out", help="with batches and check: the suite's build folder")
    parser.add_argument("--count", type=int, default=COUNT)
    parser.add_argument("--batches", type=int, default=BATCHES)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--points", default=",".join(POINTS),
                        help="with batches, check and scale: the points, comma-separated")
    parser.add_argument("--first", type=int, metavar="N",
                        help="with batches and check: the first N batches of each point only "
                        "(a partial run, never a pass)")
    parser.add_argument("--point", action="append", default=[], metavar="POINT:DB",
                        help="with snr: a point and the Es/N0 to measure it at")
    args = parser.parse_args(argv)
    points = args.points.split(",")
    if any(point not in POINTS for point in points):
        parser.error(f"--points: choose from {', '.join(POINTS)}")
    if args.action == "scale":
        return scales(points)
    if args.action == "snr":
        pairs = [(text.split(":")[0], float(text.split(":")[1])) for text in args.point]
        if not pairs or any(point not in POINTS for point, _ in pairs):
            parser.error(f"--point: give POINT:DB with a point of {', '.join(POINTS)}")
        return search(pairs, args.count, args.processes)
    if args.out is None:
        parser.error("--out is needed")
    os.makedirs(args.out, exist_ok=True)
    if args.action == "batches":
        write_batches(args.out, args.count, args.batches, args.processes, points, args.first)
        return 0
    return check(args.out, args.count, args.batches, args.processes, points, args.first)


if __name__ == "__main__":
    sys.exit(main())
