#!/usr/bin/env python3
"""Vectors of the UCI measurements on the base-station build."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import perf  # noqa: E402
from cmrmodel import construct, records, slots, topvec, uci  # noqa: E402

# Targets of the specification
LATENCY_BASE = 1000
SLOT_LIMIT = 45000
ROW_PASS_MARGIN = 32
PC_CORE_LIMIT = 450
DCI_BUDGET_K64 = 650
DCI_BUDGET_K164 = 800
DCI_BUDGET_SPLIT = 64
GUARD_BS = 5376

# Codes of the latency test: A with a small E and a large one. A = 153 cannot
# take E = 8,192 (N would be 1,024), so its large E is the largest that keeps
# N = 512.
LATENCY_CODES = [(12, 24), (12, 8192), (19, 32), (19, 8192), (20, 32), (20, 8192),
                 (53, 72), (53, 8192), (153, 176), (153, 576)]

# A descriptor that is out of range (A below 12) fills the other 31 places,
# so that expansion takes all eight groups and the core stays idle
FILLER = {"start": 0, "e": 8, "a": 1}

SLOT_JOBS = 32
SLOT_A = 53
SLOT_E = 320


def ceil_div(value, divisor):
    return -(-value // divisor)


def latency_limit(e):
    return LATENCY_BASE + ceil_div(e, slots.SB_PER_BEAT)


def row_pass_limit(e):
    return ceil_div(e, slots.SB_PER_BEAT) + uci.triangle_side(e) + ROW_PASS_MARGIN


def core_limit(a, e):
    """Core budget at L = 8: 450 cycles for a PC code, the DCI budget of N = 512 for
    its K otherwise (650 up to K = 64, 800 up to 164)."""
    params = construct.uci_params(a, e)
    if params["n_pc"]:
        return PC_CORE_LIMIT
    return DCI_BUDGET_K64 if params["k"] <= DCI_BUDGET_SPLIT else DCI_BUDGET_K164


class BsWriter(perf.PerfWriter):
    """Scenario writer of the base-station build."""

    def __init__(self, name, params):
        topvec.Writer.__init__(self, name, dict(params, builds=["bs"]), uci_en=True)
        self.decodes = perf.Decodes()
        self.model.decode = self.decodes
        self.model.pbch_decode = self.decodes.pbch
        self.perf = []
        self.report = None

    def uci_job(self, index):
        return next(job for job in self.model.last_open.jobs if job.uci and job.desc == index)

    def last_uci_beat(self, start, e):
        return (slots.SB_PER_START * start + e - 1) // slots.SB_PER_BEAT

    def measure(self, label, index, start, e, a, latency=True, row_pass=True, core=True,
                order=0):
        """perf.txt lines for the UCI of descriptor index in the latest slot, order
        being its place among the slot's jobs that enter rate recovery."""
        epoch = self.model.epoch
        seq = self.model.seq
        job = self.uci_job(index).index
        beat = self.last_uci_beat(start, e)
        if latency:
            self.perf.append(f"L uci_{label} {epoch} {seq} {job} {beat} {latency_limit(e)}")
        if row_pass:
            self.perf.append(f"R row_pass_{label} {epoch} {seq} {beat} {order} {row_pass_limit(e)}")
        if core:
            self.perf.append(f"C core_{label} {epoch} {seq} {job} {core_limit(a, e)}")


def uci_config(measured, place):
    """32 VALID descriptors, the measured UCI at place (0 or 31) and fillers elsewhere."""
    descs = []
    for index in range(slots.NUM_UCI):
        fields = measured if index == place else FILLER
        descs.append(dict(fields, index=index))
    return descs


def uci_latency(processes):
    """One decodable UCI among 32 VALID descriptors, as descriptor 0 at the start of
    a full packet and as descriptor 31 at its end, L = 8, early termination off."""
    writer = BsWriter("uci_latency", {"seed": 1101, "watchdog": 200000})
    config = perf.base_config()
    config["guard"] = GUARD_BS
    config["desc"] = perf.unused([0])
    for a, e in LATENCY_CODES:
        for where, place in (("first", 0), ("last", slots.NUM_UCI - 1)):
            start = 0 if place == 0 else (slots.SB_PER_BANK - e) // slots.SB_PER_START
            measured = {"start": start, "e": e, "a": a}
            config["uci"] = uci_config(measured, place)
            writer.config(config)
            config = {}
            writer.strobe({"gap": 200, "wait": "all", "delay": 4})
            writer.packet({"packet": {"cces": slots.MAX_CCE, "content": "random",
                                      "ucis": [measured]}})
            writer.measure(f"a{a}_e{e}_{where}", place, start, e, a)
    return writer


def uci_slot(processes):
    """32 UCIs of A = 53 and E = 320 that fill the packet, then one UCI of A = 53
    and E = 8,192 alone, L = 8, early termination off."""
    writer = BsWriter("uci_slot", {"seed": 1111, "watchdog": 300000})
    config = perf.base_config()
    config["guard"] = GUARD_BS
    config["desc"] = perf.unused([0])
    items = [{"index": i, "start": SLOT_E // slots.SB_PER_START * i, "e": SLOT_E, "a": SLOT_A}
             for i in range(SLOT_JOBS)]
    config["uci"] = items
    writer.config(config)
    writer.strobe({"gap": 200, "wait": "all", "delay": 4})
    beats = ceil_div(SLOT_JOBS * SLOT_E, slots.SB_PER_BEAT)
    writer.packet({"packet": {"beats": beats, "content": "random",
                              "ucis": [dict(item) for item in items]}})
    if len(writer.model.last_open.jobs) != SLOT_JOBS:
        raise ValueError(f"uci_slot: {len(writer.model.last_open.jobs)} jobs, not 32")
    writer.perf.append(f"S uci_slot_32 {writer.model.epoch} {writer.model.seq} {SLOT_LIMIT}")
    for item in items:
        # Rate recovery of a later UCI waits for the core, so only the first one
        # has the row-pass bound
        writer.measure(f"slot_32_u{item['index']}", item["index"], item["start"], SLOT_E, SLOT_A,
                       latency=False, row_pass=item["index"] == 0, order=item["index"])

    e = 8192
    item = {"index": 0, "start": 0, "e": e, "a": SLOT_A}
    config = {"uci": [item] + [{"index": i, "valid": 0} for i in range(1, SLOT_JOBS)]}
    writer.config(config)
    writer.strobe({"gap": 200, "wait": "all", "delay": 4})
    writer.packet({"packet": {"beats": ceil_div(e, slots.SB_PER_BEAT), "content": "random",
                              "ucis": [dict(item)]}})
    writer.perf.append(f"S uci_slot_e8192 {writer.model.epoch} {writer.model.seq} "
                       f"{perf.NO_TARGET}")
    writer.measure("slot_e8192", 0, 0, e, SLOT_A)
    return writer


# Deadline case: 20 UCIs of A = 53 and E = 64 ahead of one of A = 53 and
# E = 8,192 as descriptor 31, at numerology 3. Their 20 records fill 60 of the
# result FIFO's 64 beats while the sink is held.
DEADLINE_SMALL = 20
DEADLINE_SMALL_E = 64
DEADLINE_E = 8192
DEADLINE_MU = 3
DEADLINE_GAP = 1600
GUARD_BS_L16 = 6912

# Read start of the large UCI after its slot's strobe, and of the next strobe
# after that one, in cycles. Both are stimulus timing read from a run with the
# deadline far away (perf_bs.py --calibrate), not expected values: the slot
# model accepts the decoded record or DEADLINE for a job that races its
# deadline, and the testbench reports which one came.
DEADLINE_START = {8: 1685, 16: 1996}
DEADLINE_STROBE = DEADLINE_GAP + 4

# Expiries at that start, which retires the UCI, and one cycle after it, which
# leaves it the last cycle in which it may start. The sink is held until the
# expiry, or until 4,096 cycles after it, which is past the UCI's record.
DEADLINE_SHIFTS = (0, 1)
DEADLINE_HOLDS = (0, 4096)


def uci_deadline(processes, list_size=8, calibrate=False):
    """The large UCI reads its first soft bit just before its slot's deadline
    while the sink is held. Each trial is a slot with the UCIs, then an empty one
    whose strobe loads the deadline, then an empty one that must open."""
    name = "uci_deadline" + ("" if list_size == 8 else f"_l{list_size}")
    guard = GUARD_BS if list_size == 8 else GUARD_BS_L16
    writer = BsWriter(name, {"seed": 1121, "watchdog": 400000})
    small = [{"index": i, "start": DEADLINE_SMALL_E // slots.SB_PER_START * i,
              "e": DEADLINE_SMALL_E, "a": SLOT_A} for i in range(DEADLINE_SMALL)]
    large = {"index": slots.NUM_UCI - 1, "start": DEADLINE_SMALL_E // slots.SB_PER_START
             * DEADLINE_SMALL, "e": DEADLINE_E, "a": SLOT_A}
    beats = ceil_div(slots.SB_PER_START * large["start"] + DEADLINE_E, slots.SB_PER_BEAT)
    trials = [(0, 0)] if calibrate else [(shift, hold) for hold in DEADLINE_HOLDS
                                         for shift in DEADLINE_SHIFTS]
    config = perf.base_config(list_size=list_size)
    config["desc"] = perf.unused([0])
    config["cfg"]["mu"] = DEADLINE_MU
    config["guard"] = guard
    for shift, hold in trials:
        if calibrate:
            period = 60000
        else:
            # Expiry 2 + V cycles after the strobe that loads it, V = period - guard
            expiry = DEADLINE_START[list_size] + shift - DEADLINE_STROBE
            period = expiry - 2 + guard
        config["cycles_per_ms"] = period << DEADLINE_MU
        config["uci"] = small + [large]
        writer.config(config)
        config = {}
        writer.strobe({"gap": 200, "wait": "all", "delay": 4})
        writer.stall({"stall": {"until": [1, period - guard + 2 + hold]}, "at": 0})
        writer.packet({"packet": {"beats": beats, "content": "random",
                                  "ucis": [dict(item) for item in small + [large]]}})
        seq = writer.model.seq
        job = writer.uci_job(large["index"]).index
        writer.config({"uci": [{"index": item["index"], "valid": 0}
                               for item in small + [large]]})
        # The two empty slots get a packet of one beat each, which ends them
        writer.strobe({"gap": DEADLINE_GAP})
        writer.packet({"packet": {"beats": 1}})
        writer.strobe({"gap": period})
        writer.packet({"packet": {"beats": 1}})
        label = f"{name}_shift{shift}_hold{hold}"
        writer.perf.append(f"U {label} {writer.model.epoch} {seq} {job} {job} "
                           f"{period - guard + 2} {guard - 1}")
    return writer


def uci_deadline_l16(processes):
    return uci_deadline(processes, 16)


# Reconfiguration under traffic with UCI descriptors


UCI_A_CHOICES = (12, 13, 16, 19, 20, 24, 32, 40, 53, 64, 100, 153)
UCI_E_TYPICAL = 700
UCI_E_LARGE = 4096
RANGE_RULES = ("A below 12", "K above 164", "E above 8192", "K + n_PC above E", "N above 512",
               "soft bits past the bank")
LO_RESERVED = 0xFFFFFFFF & ~slots.UCI_FIELDS[slots.UCI_DESC0]
HI_RESERVED = 0xFFFFFFFF & ~slots.UCI_FIELDS[slots.UCI_DESC0 + 4]


def uci_floor(a):
    """Least E in range for A: K + n_PC."""
    params = construct.uci_params(a, UCI_E_TYPICAL)
    return params["k"] + params["n_pc"]


def last_start(e):
    return (slots.SB_PER_BANK - e) // slots.SB_PER_START


def out_of_range_fields(generator, rule):
    """A, E and START that break one rule of the out-of-range list. A and E are
    drawn again until they are in range, because a large A at E above 576 can
    need N = 1,024."""
    a = int(generator.choice(UCI_A_CHOICES))
    e = int(generator.integers(uci_floor(a), UCI_E_TYPICAL + 1))
    while construct.uci_out_of_range(a, e) is not None:
        a = int(generator.choice(UCI_A_CHOICES))
        e = int(generator.integers(uci_floor(a), UCI_E_TYPICAL + 1))
    start = None
    if rule == "A below 12":
        a = int(generator.integers(0, construct.UCI_A_MIN))
    elif rule == "K above 164":
        a = int(generator.integers(construct.UCI_K_MAX - 10, 1 << 11))
    elif rule == "E above 8192":
        e = int(generator.integers(construct.UCI_E_MAX + 1, 1 << 14))
    elif rule == "K + n_PC above E":
        e = int(generator.integers(1, uci_floor(a)))
    elif rule == "N above 512":
        a = int(generator.integers(100, 154))
        e = int(generator.integers(1200, construct.UCI_E_MAX + 1))
    else:
        start = int(generator.integers(last_start(e) + 1, 1 << 12))
    if start is None:
        start = int(generator.integers(0, max(last_start(min(e, slots.SB_PER_BANK)), 0) + 1))
    if slots.uci_range(a, e, start) != rule:
        raise ValueError(f"A = {a}, E = {e}, START = {start} does not break '{rule}' alone")
    return a, e, start


def random_uci(generator, index, valid_share):
    """One UCI descriptor: VALID with the given probability, in range mostly at
    E up to 700 and now and then up to 4,096, and one in eight out of range by
    one rule. One in ten is written with its reserved bits set."""
    valid = int(generator.random() < valid_share)
    if generator.random() < 0.125:
        a, e, start = out_of_range_fields(generator, RANGE_RULES[int(generator.integers(
            0, len(RANGE_RULES)))])
    else:
        a = int(generator.choice(UCI_A_CHOICES))
        top = UCI_E_LARGE if generator.random() < 0.1 else UCI_E_TYPICAL
        e = int(generator.integers(uci_floor(a), top + 1))
        start = int(generator.integers(0, last_start(e) + 1))
    desc = {"index": index, "valid": valid, "start": start, "e": e, "a": a}
    if generator.random() < 0.1:
        low, high = slots.uci_desc_words(valid, start, e, a)
        desc["lo"] = low | int(generator.integers(0, 1 << 32)) & LO_RESERVED
        desc["hi"] = high | int(generator.integers(0, 1 << 32)) & HI_RESERVED
    return desc


def random_uci_table(generator, whole):
    """UCI descriptors of a configuration: all 32 when whole, else up to six.
    One whole table in ten has no VALID descriptor."""
    if whole:
        share = 0.0 if generator.random() < 0.1 else 0.35
        return [random_uci(generator, index, share) for index in range(slots.NUM_UCI)]
    count = int(generator.integers(0, 7))
    return [random_uci(generator, int(index), 0.5)
            for index in sorted(generator.choice(slots.NUM_UCI, count, replace=False).tolist())]


class UciStress(perf.StressForm):
    """The reconfiguration stress of the base-station build: every change may
    also rewrite UCI descriptors, and every packet carries the in-range UCIs of
    its slot where the DCIs and PBCH blocks leave room."""

    def __init__(self):
        self.sent = {"codeword": 0, "noise": 0, "covered": 0}
        self.refused = 0

    def writer(self, name, params):
        writer = perf.PerfWriter(name, dict(params, builds=["bs"]), uci_en=True)
        writer.report = self.report
        return writer

    def config(self, generator, whole):
        config = super().config(generator, whole)
        if "guard" in config:
            config["guard"] = GUARD_BS_L16 if config["cfg"]["list"] == 16 else GUARD_BS
        config["uci"] = random_uci_table(generator, whole)
        return config

    def writes(self, generator):
        """A partial change, and in three changes of ten a UCI descriptor write that
        is refused: to the active copy, or with PSTRB other than 4'hF."""
        writes = super().writes(generator)
        if generator.random() < 0.3:
            index = int(generator.integers(0, slots.NUM_UCI))
            address = slots.UCI_DESC0 + 8 * index + 4 * int(generator.integers(0, 2))
            value = int(generator.integers(0, 1 << 32))
            if generator.random() < 0.5:
                refused = (address + slots.ACTIVE_OFFSET, value, 0xF)
            else:
                refused = (address, value, int(generator.integers(0, 0xF)))
            writes.insert(int(generator.integers(0, len(writes) + 1)), refused)
            self.refused += 1
        return writes

    def packet(self, writer, generator, name):
        soft, used = perf.stress_soft(writer, generator, name)
        taken = np.repeat(used, slots.SB_PER_CCE)
        for job in writer.model.last_open.jobs:
            if not job.uci or job.out_of_range:
                continue
            begin = job.first_soft_bit
            end = begin + job.e
            if taken[begin:end].any():
                self.sent["covered"] += 1
                continue
            item = {"a": job.a, "e": job.e}
            if generator.random() < 0.15:
                item.update(content="noise", sigma=round(float(generator.uniform(0.5, 2.0)), 1))
            else:
                item["snr"] = round(float(generator.uniform(-4.0, 3.0)), 1)
            soft[begin:end], _ = topvec.uci_soft_bits(item, f"{name}/uci{job.index}")
            taken[begin:end] = True
            self.sent[item.get("content", "codeword")] += 1
        writer.raw_packet(soft)

    def report(self, expected):
        counts = {}
        for record in expected:
            fields = records.unpack(record.beats)
            if fields["TYPE"] == records.TYPE_UCI:
                counts[fields["STATUS"]] = counts.get(fields["STATUS"], 0) + 1
        names = {records.FOUND: "FOUND", records.NOT_FOUND: "NOT_FOUND",
                 records.DEADLINE: "DEADLINE", records.ABORTED: "ABORTED",
                 records.RANGE: "RANGE"}
        text = ", ".join(f"{counts.get(code, 0)} {name}" for code, name in names.items())
        return [f"UCI records expected: {text}",
                f"UCIs sent: {self.sent['codeword']} codewords, {self.sent['noise']} noise only, "
                f"{self.sent['covered']} in range but not sent because a DCI, PBCH block or "
                f"earlier UCI took their soft bits, {self.refused} refused UCI descriptor writes"]


def reconfig_bs(processes):
    return perf.stress("reconfig_bs", 12, 9, 2, 2525, UciStress())


# Full length in two halves of 100 commits and 10 aborts, as on the phone build
def reconfig_full_bs_a(processes):
    return perf.stress("reconfig_full_bs_a", 108, 99, 10, 4444, UciStress())


def reconfig_full_bs_b(processes):
    return perf.stress("reconfig_full_bs_b", 108, 99, 10, 4545, UciStress())


SCENARIOS = {
    "uci_latency": uci_latency,
    "uci_slot": uci_slot,
    "uci_deadline": uci_deadline,
    "uci_deadline_l16": uci_deadline_l16,
    "reconfig_bs": reconfig_bs,
    "reconfig_full_bs_a": reconfig_full_bs_a,
    "reconfig_full_bs_b": reconfig_full_bs_b,
}
DEFAULT = ["uci_latency", "uci_slot", "uci_deadline", "uci_deadline_l16"]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", action="append", choices=sorted(SCENARIOS))
    parser.add_argument("--processes", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--calibrate", action="store_true",
                        help="write the deadline cases with the deadline far away, to read "
                        "the large UCI's read start")
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    if args.calibrate:
        for list_size in (8, 16):
            uci_deadline(args.processes, list_size, True).write_all(args.out, args.processes)
        return 0
    for name in args.only or DEFAULT:
        SCENARIOS[name](args.processes).write_all(args.out, args.processes)
    return 0


if __name__ == "__main__":
    sys.exit(main())
