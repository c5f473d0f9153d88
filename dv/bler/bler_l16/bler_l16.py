#!/usr/bin/env python3
"""Error-rate points at list size 16: vectors, the verdict against the float L = 16 baseline, and the SNR search."""

import argparse
import multiprocessing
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


def batch_names(points, batches):
    return [f"{point}_batch{batch:02d}" for point in points for batch in range(batches)]


def write_batches(out, count, batches, processes, points, first=None):
    size = -(-count // batches)
    for point in points:
        al = POINTS[point]
        shared = frames(al, count)
        for batch in range(batches if first is None else min(first, batches)):
            start = batch * size
            name = f"{point}_batch{batch:02d}"
            writer, where = writer_of(name, al, start, shared[start:start + size])
            writer.write_all(out, processes)
            with open(os.path.join(out, name, "frames.txt"), "w") as handle:
                handle.write("# written by bler_l16.py: epoch slot job point realization\n")
                for (epoch, seq, job), (level, index) in sorted(where.items()):
                    handle.write(f"{epoch} {seq} {job} {level} {index}\n")


SHARED = {}


def float_errors(arguments):
    """Indexes of the realizations that the float L = 16 baseline gets wrong, of
    one part of a point."""
    point, part, parts = arguments
    al = POINTS[point]
    shared = SHARED[point]
    return [index for index in range(part, len(shared), parts)
            if not bler.float_frame_ok(shared[index][0], shared[index][1], al, LIST_SIZE)]


def float_counts(points, count, processes, snr_db=None):
    parts = processes * 2
    for point in points:
        SHARED[point] = frames(POINTS[point], count, snr_db)
    with multiprocessing.get_context("fork").Pool(processes) as pool:
        done = pool.map(float_errors, [(point, part, parts) for point in points
                                       for part in range(parts)])
    return {point: sum(len(errors) for errors in done[position * parts:(position + 1) * parts])
            for position, point in enumerate(points)}


def frame_good(frame, record):
    payload = frame[0]
    return (record["STATUS"] == perf.records.DCI and record["RIDX"] == 0
            and list(record["PAYLOAD"]) == [int(b) for b in payload])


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
        al = POINTS[point]
        rtl_count = 0
        seen = 0
        for index, frame in enumerate(SHARED[point]):
            record = outcome.get((point, index))
            if record is None:
                continue
            seen += 1
            rtl_count += not frame_good(frame, record)
        perf.log(f"AL {al} at L = 16, Es/N0 {SNR[al]:+.1f} dB: instance {rtl_count} of {seen}, "
                 f"floating point L = 16 {floating[point]} of {count}")
        perf.log(f"FIGURE bler_al{al}_l16_rtl {rtl_count / max(seen, 1):.5f}")
        perf.log(f"FIGURE bler_al{al}_l16_float {floating[point] / count:.5f}")
        if seen != count:
            failed = True
        elif rtl_count > perf.BLER_FACTOR * floating[point]:
            perf.log(f"TARGET MISSED bler_al{al}_l16: {rtl_count} block errors against "
                     f"{perf.BLER_FACTOR} x {floating[point]}")
            failed = True
    if first is not None and not failed:
        perf.log(f"BLER PARTIAL: the first {count} realizations of each point only")
        return 1
    perf.log("BLER FAILED" if failed else "BLER PASSED")
    return 1 if failed else 0


def search(pairs, count, processes):
    """Block errors of the float L = 16 baseline alone at each (point, Es/N0) pair."""
    for point, snr_db in pairs:
        errors = float_counts([point], count, processes, snr_db)[point]
        perf.log(f"{point} at Es/N0 {snr_db:+.2f} dB: floating point L = 16 {errors} of {count} "
                 f"({errors / count:.4f})")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", choices=("batches", "check", "snr"))
    parser.add_argument("--out", help="with batches and check: the suite's build folder")
    parser.add_argument("--count", type=int, default=COUNT)
    parser.add_argument("--batches", type=int, default=BATCHES)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--points", default=",".join(POINTS),
                        help="with batches and check: the points, comma-separated")
    parser.add_argument("--first", type=int, metavar="N",
                        help="with batches and check: the first N batches of each point only "
                        "(a partial run, never a pass)")
    parser.add_argument("--point", action="append", default=[], metavar="POINT:DB",
                        help="with snr: a point and the Es/N0 to measure it at")
    args = parser.parse_args(argv)
    points = args.points.split(",")
    if any(point not in POINTS for point in points):
        parser.error(f"--points: choose from {', '.join(POINTS)}")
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
