#!/usr/bin/env python3
"""Vectors and result checks of the measurement, stress and error-rate tests."""

import argparse
import hashlib
import multiprocessing
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cmrmodel import bler, channel, construct, decoder, encode, pbch, records, scramble, slots, topvec, uci  # noqa: E402

# Targets of the specification
LATENCY_LIMIT = 1000
LATENCY_LIMIT_L16 = 1500
SLOT_LIMIT = 45000
ET_LIMIT = 0.60
BLER_FACTOR = 1.3

# Error-rate operating points, Es/N0 in dB. Each was chosen from the
# floating-point L = 8 baseline alone (perf.py bler-snr, 0.1 dB steps, the
# shared realizations): the step whose block error rate lies in 0.8e-2 to
# 1.25e-2 and is nearest 1e-2. AL 8 gave 41, 55 and 91 errors of 5,000 at
# -7.2, -7.3 and -7.5 dB, AL 16 gave 39 and 58 at -10.3 and -10.4 dB.
BLER_SNR = {8: -7.3, 16: -10.4}
BLER_COUNT = 5000

# PBCH error-rate points, Es/N0 in dB, chosen as BLER_SNR from the
# floating-point L = 8 baseline with the point's known bits (perf.py
# bler-snr). Without known bits, 1,000 realizations gave 3, 5, 13 and 18
# errors at -7.4, -7.6, -7.8 and -8.0 dB, and 5,000 gave 41 at -7.8 dB and 52
# at -7.9 dB. With the SFN and half-frame bits known, 1,000 gave 4, 5, 10 and
# 14 at -8.4, -8.6, -8.8 and -9.0 dB, and 5,000 gave 51 at -8.8 dB.
PBCH_BLER_SNR = {"pbch": -7.9, "pbch_known": -8.8}

# The ten SFN bits (a_1 to a_6 and a_24 to a_27) and the half-frame bit a_28
SFN_MASK = sum(1 << i for i in (1, 2, 3, 4, 5, 6, 24, 25, 26, 27, 28))
PBCH_MASKS = {"pbch": 0, "pbch_known": SFN_MASK}
PBCH_LMAX = 1
PBCH_PER_SLOT = slots.NUM_PBCH
PBCH_UNITS = 8
PBCH_TYPE = 3
PBCH_FOUND = 0

RNTIS = [0x4601, 0xFFFF, 0x1234, 0xBEEF, 0x0042, 0x7A31, 0xC0DE, 0x0101]

# DEADLINE_GUARD that the specification recommends at L = 16 and at L of 8 or less
GUARD_L16 = 3072
GUARD_DEFAULT = 2048
STRESS_LISTS = (2, 4, 8, 16)
CINITS = [0x2F1E0D, 0x51A3C7]
NO_TARGET = -1


# Sizes of the player's expected-record tables
PLAYER_RECORDS = 16384
PLAYER_BEATS = 65536
PLAYER_QUEUES = 1024


def log(text):
    print(text, flush=True)


# Model decodes, shared between processes


def decode_key(soft, job, rntis):
    return hashlib.sha1(np.asarray(soft, dtype=np.int64).tobytes()
                        + repr((sorted(job.items()), list(rntis))).encode()).hexdigest()


def slim(result):
    return {name: result[name] for name in ("status", "rnti_index", "rnti", "metric", "payload")}


def decode_one(arguments):
    if isinstance(arguments[0], str) and arguments[0] == "uci":
        _, soft, a, e, list_size, et_en = arguments
        result = uci.decode_job(soft, a, e, list_size=list_size, et_en=et_en)
        return {name: result[name] for name in ("status", "found", "payload", "metric")}
    if isinstance(arguments[0], str):
        _, soft, n_id, lmax, v, mask, kval, list_size, et_en = arguments
        result = pbch.decode(soft, n_id, lmax, v, mask, kval, list_size=list_size, et_en=et_en)
        return SimpleNamespace(found=result.found, payload=result.payload, metric=result.metric,
                               applied_mask=result.applied_mask)
    soft, job, rntis = arguments
    return slim(decoder.decode_job(soft, job, rntis))


class Decodes:
    """Decode results of the slot model, computed ahead in parallel."""

    def __init__(self):
        self.results = {}
        self.requests = None

    def __call__(self, soft, job, rntis):
        key = decode_key(soft, job, rntis)
        if key in self.results:
            return self.results[key]
        if self.requests is not None:
            self.requests[key] = (np.asarray(soft, dtype=np.int64), dict(job), list(rntis))
            return {"status": "NO_DCI", "rnti_index": records.NO_RNTI, "rnti": 0, "metric": 0,
                    "payload": None}
        self.results[key] = decode_one((soft, job, rntis))
        return self.results[key]

    def pbch(self, soft, n_id, lmax, v, mask, kval, list_size=8, et_en=0):
        arguments = ("pbch", np.asarray(soft, dtype=np.int64), n_id, lmax, v, mask, kval,
                     list_size, et_en)
        key = hashlib.sha1(arguments[1].tobytes() + repr(arguments[2:]).encode()).hexdigest()
        if key in self.results:
            return self.results[key]
        if self.requests is not None:
            self.requests[key] = arguments
            return SimpleNamespace(found=False, payload=0, metric=0, applied_mask=0)
        self.results[key] = decode_one(arguments)
        return self.results[key]

    def uci(self, soft, a, e, list_size=8, et_en=0):
        arguments = ("uci", np.asarray(soft, dtype=np.int64), a, e, list_size, et_en)
        key = hashlib.sha1(arguments[1].tobytes() + repr(arguments[2:]).encode()).hexdigest()
        if key in self.results:
            return self.results[key]
        if self.requests is not None:
            self.requests[key] = arguments
            return {"status": "NO_UCI", "found": False, "payload": None, "metric": 0}
        self.results[key] = decode_one(arguments)
        return self.results[key]

    def prefetch(self, model, processes):
        """Collect every decode that the model's records need, then run them at once."""
        self.requests = {}
        for slot in model.queues:
            model.slot_records(slot)
        work = list(self.requests.items())
        self.requests = None
        # The slot model keeps its own PBCH and UCI results, which now hold
        # placeholders
        model.pbch_results.clear()
        model.uci_results.clear()
        if not work:
            return
        with multiprocessing.get_context("fork").Pool(processes) as pool:
            done = pool.map(decode_one, [arguments for _, arguments in work], chunksize=4)
        for (key, _), result in zip(work, done):
            self.results[key] = result


# Scenario writer


class PerfWriter(topvec.Writer):
    """Scenario writer driven step by step, with raw soft-bit packets and perf.txt."""

    def __init__(self, name, params, uci_en=False):
        super().__init__(name, params, uci_en=uci_en)
        self.decodes = Decodes()
        self.model.decode = self.decodes
        self.model.pbch_decode = self.decodes.pbch
        self.model.uci_decode = self.decodes.uci
        self.perf = []
        # lines to log once the expected records are known
        self.report = None

    def packet(self, event):
        spec = event["packet"]
        if "soft" not in spec:
            super().packet(event)
            return
        beats = slots.pack_beats(spec["soft"])
        tag = self.model.seq & 0xF
        framed = [slots.Beat(data, index == 0, tag, index == len(beats) - 1)
                  for index, data in enumerate(beats)]
        self.stream.append("N -1")
        self.stream.append(f"T {self.control_index} {self.at(event)}")
        self.emit_beats(framed)
        for beat in framed:
            self.feed(beat)

    def config(self, config, commit=True):
        for address, value in config_writes(config):
            self.apb_write({}, address, value, expect=0)
        if commit:
            self.apb_write({}, slots.CTRL, slots.CTRL_COMMIT, expect=0)

    def raw_packet(self, soft):
        """A packet of the given soft bits. DCIs and PBCH blocks placed in it are
        listed by the caller."""
        self.packet({"packet": {"soft": np.asarray(soft, dtype=np.int64)}})

    def finish(self):
        if self.held:
            raise ValueError(f"{self.name}: {len(self.held)} beats are never taken")
        for slot in self.model.queues:
            if not slot.frozen and not slot.lost:
                raise ValueError(f"{self.name}: slot {slot.seq} never ends")

    # perf.txt, read by the measurement testbench, one request a line:
    #   L name epoch slot job beat limit   cycles from soft-bit beat `beat` of the
    #                                      slot's packet to the end of the job, PBCH
    #                                      or UCI record
    #   C name epoch slot job limit        CYCLES of a decoded UCI record
    #   R name epoch slot beat order limit cycles from soft-bit beat `beat` to the
    #                                      end of rate recovery's job number `order`
    #                                      after the packet's first beat (bound probe)
    #   U name epoch slot job order expiry limit
    #                                      a UCI job racing its deadline: its read
    #                                      start (number `order` after the slot's
    #                                      strobe) against the expiry, `expiry`
    #                                      cycles after the next strobe, and the
    #                                      cycles from that start to the summary
    #   S name epoch slot limit            cycles from the packet's TLAST to the end
    #                                      of the slot summary
    #   E name epoch_off epoch_on al limit job and PBCH records of two runs compared
    #                                      field by field but CYCLES, and the ratio of
    #                                      their decode cycles (al an AL code for job
    #                                      records of that level, -1 for every record,
    #                                      -2 for PBCH records only)
    #   D                                  every record received goes to received.txt
    # A limit of -1 means the figure has no target.
    def write_all(self, folder, processes):
        self.finish()
        self.decodes.prefetch(self.model, processes)
        expected = [record for slot in self.model.queues for record in self.model.slot_records(slot)]
        beats = sum(len(record.beats) + len(record.alt or []) + len(record.alt2 or [])
                    for record in expected)
        if (len(expected) > PLAYER_RECORDS or beats > PLAYER_BEATS
                or len(self.model.queues) > PLAYER_QUEUES):
            raise ValueError(f"{self.name}: {len(expected)} records of {beats} beats in "
                             f"{len(self.model.queues)} slots do not fit the player")
        case = os.path.join(folder, self.name)
        self.write(case)
        with open(os.path.join(case, "perf.txt"), "w") as handle:
            handle.write(f"# written by perf.py for {self.name}, do not edit\n")
            for line in self.perf:
                handle.write(line + "\n")
            handle.write("end\n")
        jobs = sum(len(slot.jobs) for slot in self.model.queues)
        log(f"{self.name}: {len(self.model.queues)} slots, {jobs} jobs, "
            f"generation {self.model.generation}")
        for line in self.report(expected) if self.report else []:
            log(f"{self.name}: {line}")


# PBCH configuration and blocks


def pbch_config(n_id=0, lmax=PBCH_LMAX, mask=0, kval=0, descs=()):
    """PBCH fields of a configuration: descs holds (valid, cce, v) per descriptor,
    from descriptor 0 on, the rest left as they are."""
    return {"n_id": n_id, "lmax": lmax, "mask": mask, "kval": kval, "desc": list(descs)}


def pbch_writes(fields):
    writes = []
    if "n_id" in fields or "lmax" in fields:
        writes.append((slots.PBCH_CFG, slots.pbch_cfg_word(fields.get("n_id", 0),
                                                           fields.get("lmax", 0))))
    if "mask" in fields:
        writes.append((slots.PBCH_KMASK, fields["mask"] & 0xFFFFFFFF))
    if "kval" in fields:
        writes.append((slots.PBCH_KVAL, fields["kval"] & 0xFFFFFFFF))
    for index, entry in enumerate(fields.get("desc", [])):
        if len(entry) == 4:
            index, valid, cce, v = entry
        else:
            valid, cce, v = entry
        writes.append((slots.PBCH_DESC0 + 4 * index, slots.pbch_desc_word(valid, cce, v)))
    return writes


def config_writes(config):
    """Register writes of a configuration, its PBCH fields last."""
    plain = {name: value for name, value in config.items() if name != "pbch"}
    return topvec.config_writes(plain) + pbch_writes(config.get("pbch", {}))


def pbch_block(payload, n_id, lmax, v, snr_db, generator):
    """Quantized soft bits of one PBCH block sent over QPSK and AWGN."""
    bits = pbch.encode(payload, n_id, lmax, v & (0x3 if lmax == 0 else 0x7))
    return channel.quantize(channel.qpsk_awgn_llr(bits, snr_db, generator))


def agreeing_payload(generator, mask, kval):
    """Random payload whose bits under mask carry the known values."""
    payload = int(generator.integers(0, 1 << 32))
    return (payload & ~mask | kval & mask) & 0xFFFFFFFF


def place_pbch(writer, soft, generator, snr_db=2.0, used=None, agree=1.0):
    """Writes a PBCH block at every valid PBCH descriptor of the latest slot whose
    units are free in used (and marks them), under the slot's N_ID, L_max and V,
    and lists it for the testbench's CRC check. With probability agree its
    payload carries the known values."""
    bank = writer.model.last_open.bank
    placed = 0
    for index in range(slots.NUM_PBCH):
        desc = bank.pbch_desc(index)
        if not desc["valid"]:
            continue
        cce = desc["cce"]
        if used is not None:
            if used[cce:cce + PBCH_UNITS].any():
                continue
            used[cce:cce + PBCH_UNITS] = True
        if generator.random() < agree:
            payload = agreeing_payload(generator, bank.known_mask, bank.known_val)
        else:
            payload = int(generator.integers(0, 1 << 32))
        start = slots.SB_PER_CCE * cce
        soft[start:start + slots.SB_PER_CCE * PBCH_UNITS] = pbch_block(
            payload, bank.n_id, bank.lmax, desc["v"], snr_db, generator)
        writer.blocks.append((writer.model.epoch, writer.model.seq, bank.n_id, bank.lmax,
                              payload))
        placed += 1
    return placed


def dci_packet_soft(writer, spec, name):
    """Soft bits of a packet of DCIs as the scenario writer forms them, with every
    DCI listed for the testbench's CRC check."""
    placed = []
    beats = topvec.packet_soft_bits(writer.model.last_open.bank, spec, name, placed)
    writer.sent += [(writer.model.epoch, writer.model.seq, payload, rnti)
                    for payload, rnti in placed]
    return np.array([value for beat in beats for value in slots.unpack_beat(beat)],
                    dtype=np.int64)


def base_config(list_size=8, et=0, mu=0, sizes=(40, 0, 0, 0), cinits=CINITS):
    return {"cfg": {"list": list_size, "et": et, "mu": mu}, "cinit": list(cinits),
            "sizes": list(sizes), "rntis": RNTIS}


def descriptor(index, cce, al, sizes=(0,), rntis=(0,), seed=0, css=0, valid=1):
    return {"index": index, "cce": cce, "al": al, "sizes": list(sizes), "rntis": list(rntis),
            "seed": seed, "css": css, "valid": valid}


def unused(indices):
    return [{"index": index, "word": 0} for index in indices]


def last_beat(cce, al):
    return (slots.SB_PER_CCE * (cce + al) - 1) // slots.SB_PER_BEAT


def noise_soft(generator, count, snr_db):
    """Soft bits of a channel that carries noise only, scaled as at Es/N0 = snr_db."""
    n0 = 10.0 ** (-snr_db / 10.0)
    received = generator.normal(0.0, np.sqrt(n0 / 2.0), count)
    return channel.quantize(4.0 * received / (np.sqrt(2.0) * n0))


def full_slot_soft():
    return np.zeros(slots.MAX_CCE * slots.SB_PER_CCE, dtype=np.int64)


# Latency


def latency(processes, name="latency", seed=5, list_size=8, limit=LATENCY_LIMIT):
    """One job alone in a full packet, first (CCE 0) or last in it."""
    writer = PerfWriter(name, {"seed": seed, "watchdog": 200000})
    sizes = (40, 140, 0, 0)
    config = base_config(list_size=list_size, sizes=sizes)
    if list_size == 16:
        config["guard"] = GUARD_L16
    for a, al in ((40, 4), (40, 8), (40, 16), (140, 8), (140, 16)):
        for where in ("first", "last"):
            cce = 0 if where == "first" else slots.MAX_CCE - al
            config["desc"] = [descriptor(0, cce, al, [sizes.index(a)])]
            writer.config(config)
            config = {}
            writer.strobe({"gap": 200, "wait": "all", "delay": 4})
            dci = {"cce": cce, "al": al, "size": sizes.index(a), "rnti": 0, "snr": 2.0}
            writer.packet({"packet": {"cces": 96, "content": "random", "dcis": [dci]}})
            writer.perf.append(f"L a{a}_al{al}_{where}{suffix(list_size)} {writer.model.epoch} "
                               f"{writer.model.seq} 0 {last_beat(cce, al)} {limit}")
    return writer


def suffix(list_size):
    """Figure names of L = 8 keep the names of release 1.1."""
    return "" if list_size == 8 else f"_l{list_size}"


def latency_l16(processes):
    return latency(processes, "latency_l16", 43, 16, LATENCY_LIMIT_L16)


def pbch_job_index(writer, pdesc):
    return next(job.index for job in writer.model.last_open.jobs
                if job.pbch and job.desc == pdesc)


def pbch_latency(processes):
    """One PBCH job alone in a full packet, its block first (CCE 0) or last
    (CCE 88), without and with the SFN and half-frame bits known. Then one DCI
    first in a slot that also holds four PBCH jobs."""
    writer = PerfWriter("pbch_latency", {"seed": 23, "watchdog": 200000})
    generator = channel.rng("perf/pbch_latency")
    config = base_config(sizes=(40, 0, 0, 0))
    config["desc"] = unused([0])
    for known, mask in (("plain", 0), ("known", SFN_MASK)):
        for where in ("first", "last"):
            cce = 0 if where == "first" else slots.PBCH_CCE_MAX
            n_id = int(generator.integers(0, slots.NID_MAX + 1))
            kval = int(generator.integers(0, 1 << 32))
            v = int(generator.integers(0, 8))
            config["pbch"] = pbch_config(n_id, PBCH_LMAX, mask, kval, [(1, cce, v)])
            writer.config(config)
            config = {}
            writer.strobe({"gap": 200, "wait": "all", "delay": 4})
            soft = generator.integers(-32, 32, slots.MAX_CCE * slots.SB_PER_CCE)
            place_pbch(writer, soft, generator)
            writer.raw_packet(soft)
            writer.perf.append(f"L pbch_{known}_{where} {writer.model.epoch} {writer.model.seq} "
                               f"{pbch_job_index(writer, 0)} {last_beat(cce, PBCH_UNITS)} "
                               f"{LATENCY_LIMIT}")

    # A CSS DCI at CCE 0 ahead of four PBCH jobs, whose blocks fill CCE 64 to 95
    descs = [(1, 64 + PBCH_UNITS * i, i) for i in range(slots.NUM_PBCH)]
    config = {"desc": [descriptor(0, 0, 8, [0], css=1)],
              "pbch": pbch_config(321, PBCH_LMAX, SFN_MASK, 0x0A5C3F21, descs)}
    writer.config(config)
    writer.strobe({"gap": 200, "wait": "all", "delay": 4})
    spec = {"cces": 96, "content": "random",
            "dcis": [{"cce": 0, "al": 8, "size": 0, "rnti": 0, "snr": 2.0}]}
    soft = dci_packet_soft(writer, spec, "pbch_latency/dci")
    place_pbch(writer, soft, generator)
    writer.raw_packet(soft)
    if [job.pbch for job in writer.model.last_open.jobs] != [False] + [True] * 4:
        raise ValueError("pbch_latency: the slot does not hold one DCI job and four PBCH jobs")
    writer.perf.append(f"L a40_al8_first_pbch {writer.model.epoch} {writer.model.seq} 0 "
                       f"{last_beat(0, 8)} {LATENCY_LIMIT}")
    return writer


# Slot


def slot_descriptors(layout):
    """Descriptors for (al, first cce, count, sizes) groups, packed from index 0."""
    out = []
    for al, first, count, sizes in layout:
        for i in range(count):
            out.append(descriptor(len(out), first + al * i, al, sizes))
    return out


def slot(processes):
    writer = PerfWriter("slot", {"seed": 7, "watchdog": 300000})
    cases = [
        ("slot_cycles", (140, 40, 0, 0), [(16, 0, 6, [0]), (8, 0, 12, [0]), (4, 0, 22, [0])],
         [(0, 16, 0), (16, 8, 0), (24, 4, 0)]),
        ("slot_cycles_mixed", (140, 40, 0, 0),
         [(4, 0, 10, [0, 1]), (8, 40, 5, [0, 1]), (16, 0, 5, [0, 1])],
         [(40, 8, 1), (48, 8, 0), (0, 4, 1)]),
    ]
    first = True
    for name, sizes, layout, dcis in cases:
        config = base_config(sizes=sizes) if first else {}
        first = False
        config["desc"] = slot_descriptors(layout)
        config["desc"] += unused(range(len(config["desc"]), slots.NUM_DESC))
        writer.config(config)
        writer.strobe({"gap": 200, "wait": "all", "delay": 4})
        specs = [{"cce": cce, "al": al, "size": size, "rnti": 0, "snr": 1.0}
                 for cce, al, size in dcis]
        writer.packet({"packet": {"cces": 96, "content": "random", "dcis": specs}})
        if len(writer.model.last_open.jobs) != slots.MAX_JOBS:
            raise ValueError(f"{name}: {len(writer.model.last_open.jobs)} jobs, not 40")
        writer.perf.append(f"S {name} {writer.model.epoch} {writer.model.seq} {SLOT_LIMIT}")
    return writer


def slot_l16(processes):
    """40 jobs of N = 512 at L = 16, early termination off: A = 40 against the
    target, then the same candidates at A = 140, reported."""
    writer = PerfWriter("slot_l16", {"seed": 47, "watchdog": 400000})
    layout = [(16, 0, 6), (8, 0, 12), (4, 0, 22)]
    dcis = [(0, 16), (16, 8), (24, 4)]
    sizes = (40, 140, 0, 0)
    for name, size, limit in (("slot_cycles_l16", 0, SLOT_LIMIT),
                              ("slot_cycles_l16_a140", 1, NO_TARGET)):
        config = base_config(list_size=16, sizes=sizes)
        config["guard"] = GUARD_L16
        config["desc"] = slot_descriptors([(al, first, count, [size])
                                           for al, first, count in layout])
        config["desc"] += unused(range(len(config["desc"]), slots.NUM_DESC))
        writer.config(config)
        writer.strobe({"gap": 200, "wait": "all", "delay": 4})
        specs = [{"cce": cce, "al": al, "size": size, "rnti": 0, "snr": 1.0} for cce, al in dcis]
        writer.packet({"packet": {"cces": 96, "content": "random", "dcis": specs}})
        jobs = writer.model.last_open.jobs
        if len(jobs) != slots.MAX_JOBS or any(job.a != sizes[size] for job in jobs):
            raise ValueError(f"{name}: {len(jobs)} jobs, not 40 of A = {sizes[size]}")
        writer.perf.append(f"S {name} {writer.model.epoch} {writer.model.seq} {limit}")
    return writer


def pbch_slot(processes):
    """Slots of 4 PBCH and 36 PDCCH jobs, all N = 512, L = 8, early termination
    off. The first has exactly 36 pairs on CCE 0 to 63 and the PBCH blocks on CCE
    64 to 95. The second has 40 pairs, so four are skipped, and PBCH blocks that
    overlap candidates, with the SFN and half-frame bits known."""
    writer = PerfWriter("pbch_slot", {"seed": 29, "watchdog": 300000})
    generator = channel.rng("perf/pbch_slot")
    cases = [
        ("pbch_slot_cycles", [(16, 0, 4, [0, 1]), (8, 0, 8, [0]), (4, 0, 16, [0]), (8, 0, 4, [1])],
         [(1, 64 + PBCH_UNITS * i, i) for i in range(slots.NUM_PBCH)], 0,
         [(0, 8, 1), (16, 16, 0), (40, 8, 0), (48, 4, 0)]),
        ("pbch_slot_cycles_full", [(16, 0, 6, [0]), (8, 0, 12, [0]), (4, 0, 22, [0])],
         [(1, 8, 1), (1, 40, 2), (1, 64, 5), (1, 88, 7)], SFN_MASK,
         [(16, 16, 0), (48, 8, 0), (32, 4, 0)]),
    ]
    first = True
    for name, layout, descs, mask, dcis in cases:
        config = base_config(sizes=(140, 40, 0, 0)) if first else {}
        first = False
        config["desc"] = slot_descriptors(layout)
        config["desc"] += unused(range(len(config["desc"]), slots.NUM_DESC))
        config["pbch"] = pbch_config(int(generator.integers(0, slots.NID_MAX + 1)), PBCH_LMAX,
                                     mask, int(generator.integers(0, 1 << 32)), descs)
        writer.config(config)
        writer.strobe({"gap": 200, "wait": "all", "delay": 4})
        specs = [{"cce": cce, "al": al, "size": size, "rnti": 0, "snr": 1.0}
                 for cce, al, size in dcis]
        soft = dci_packet_soft(writer, {"cces": 96, "content": "random", "dcis": specs},
                               f"pbch_slot/{name}")
        place_pbch(writer, soft, generator)
        writer.raw_packet(soft)
        jobs = writer.model.last_open.jobs
        if len(jobs) != slots.MAX_JOBS or sum(job.pbch for job in jobs) != slots.NUM_PBCH:
            raise ValueError(f"{name}: {len(jobs)} jobs, {sum(job.pbch for job in jobs)} PBCH")
        writer.perf.append(f"S {name} {writer.model.epoch} {writer.model.seq} {SLOT_LIMIT}")
    return writer


# Early termination


ET_LAYOUT = [(8, 0, 12), (16, 0, 6)]


def et_descriptors():
    out = []
    for seed in (0, 1):
        for al, first, count in ET_LAYOUT:
            for i in range(count):
                out.append(descriptor(len(out), first + al * i, al, seed=seed))
    return out


def et_runs(name, packets, params, extra=(), list_size=8):
    """The same packets under one configuration, early termination off, then after a
    reset on. Both runs start from reset, so every field but CYCLES must agree."""
    writer = PerfWriter(name, params)
    for run, et in enumerate((0, 1)):
        if run:
            writer.reset({"gap": 100, "wait": "all", "length": 8})
        config = base_config(list_size=list_size, et=et)
        if list_size == 16:
            config["guard"] = GUARD_L16
        config["desc"] = et_descriptors() if not extra else list(extra)
        writer.config(config)
        for soft in packets:
            writer.strobe({"gap": 1500, "wait": "older", "delay": 4})
            writer.packet({"packet": {"soft": soft}})
    return writer


def et_noise(processes, slot_count=4):
    generator = channel.rng("perf/et_noise")
    packets = [noise_soft(generator, slots.MAX_CCE * slots.SB_PER_CCE, -7.0)
               for _ in range(slot_count)]
    writer = et_runs("et_noise", packets, {"seed": 9, "watchdog": 2000000})
    writer.perf += [f"E et_ratio 0 1 -1 {ET_LIMIT}", f"E et_ratio_al8 0 1 3 {ET_LIMIT}",
                    f"E et_ratio_al16 0 1 4 {ET_LIMIT}"]
    return writer


def et_noise_l16(processes, slot_count=2):
    """Noise-only slots at L = 16, early termination off and on: every record but
    CYCLES identical, and the ratio of decode cycles reported."""
    generator = channel.rng("perf/et_noise_l16")
    packets = [noise_soft(generator, slots.MAX_CCE * slots.SB_PER_CCE, -7.0)
               for _ in range(slot_count)]
    writer = et_runs("et_noise_l16", packets, {"seed": 53, "watchdog": 2000000}, list_size=16)
    writer.perf += [f"E et_ratio_l16 0 1 -1 {NO_TARGET}", f"E et_ratio_l16_al8 0 1 3 {NO_TARGET}",
                    f"E et_ratio_l16_al16 0 1 4 {NO_TARGET}"]
    return writer


def first_crc_node(code):
    for index, (kind, size_log, start, k0) in enumerate(code["nodes"]):
        count = construct.node_bits(kind, size_log)
        if any(code["pi"][k] >= code["a"] for k in range(k0, k0 + count)):
            return index
    raise ValueError("no CRC bit in the node list")


def wrong_crc_soft(generator, al, c_init):
    """A strong codeword whose first CRC bit (row 0) is inverted. Every path of the
    list then fails at the node that holds that bit, which the model confirms."""
    e = slots.SB_PER_CCE * al
    payload = generator.integers(0, 2, 40)
    sent = encode.encode_dci(payload, RNTIS[0], e)
    code = sent["code"]
    c = sent["c"].copy()
    c[code["a"]] ^= 1
    x = encode.polar_transform(encode.place(encode.interleave(c), code))
    bits = encode.bit_select(encode.subblock_interleave(x), code["k"], e)
    bits = scramble.scramble_bits(bits, c_init)
    soft = channel.quantize(channel.qpsk_awgn_llr(bits, 3.0, generator))
    job = {"a": 40, "e": e, "c_init": c_init, "rnti_mask": 1, "list_size": 8, "et_en": 1}
    trace = []
    decoder.decode_job(soft, job, RNTIS, trace)
    alive = [entry["any_alive"] for entry in trace]
    if 0 not in alive or alive.index(0) != first_crc_node(code):
        raise ValueError("the paths do not all die at the first CRC bit")
    return soft


def et_first_crc(processes, slot_count=2):
    generator = channel.rng("perf/et_first_crc")
    layout = [(16, 0), (16, 16), (16, 32), (16, 48), (8, 64), (8, 72), (8, 80), (8, 88)]
    packets = []
    for _ in range(slot_count):
        soft = full_slot_soft()
        for al, cce in layout:
            start = slots.SB_PER_CCE * cce
            soft[start:start + slots.SB_PER_CCE * al] = wrong_crc_soft(generator, al, CINITS[0])
        packets.append(soft)
    extra = [descriptor(index, cce, al) for index, (al, cce) in enumerate(layout)]
    writer = et_runs("et_first_crc", packets, {"seed": 13, "watchdog": 500000}, extra)
    writer.perf.append(f"E et_ratio_first_crc 0 1 -1 {NO_TARGET}")
    return writer


def et_dci(processes, slot_count=2, descriptors=12):
    """Random slots with real DCIs, early termination off and then, after a reset,
    on. The configurations and packets are the same in both runs."""
    generator = np.random.default_rng(2718)
    writer = PerfWriter("et_dci", {"seed": 19, "backpressure": 20, "watchdog": 400000})
    configs = []
    for index in range(slot_count):
        config = random_config(generator, index == 0)
        config["cfg"] = {"list": int(generator.choice((2, 4, 8))), "mu": 0, "et": 0}
        for desc in config["desc"]:
            if desc["index"] >= descriptors:
                desc["valid"] = 0
        configs.append(config)
    packets = []
    for run, et in enumerate((0, 1)):
        if run:
            writer.reset({"gap": 100, "wait": "all", "length": 8})
        for index, config in enumerate(configs):
            config = dict(config, cfg=dict(config["cfg"], et=et))
            writer.config(config)
            writer.strobe({"gap": 300, "wait": "all", "delay": 4})
            if run == 0:
                placed = []
                spec = {"cces": 96, "content": "random", "dcis": packet_dcis(writer, generator)}
                beats = topvec.packet_soft_bits(writer.model.active, spec, f"et_dci/slot{index}",
                                                placed)
                soft = [value for beat in beats for value in slots.unpack_beat(beat)]
                packets.append((soft, placed))
            soft, placed = packets[index]
            writer.sent += [(writer.model.epoch, writer.model.seq, payload, rnti)
                            for payload, rnti in placed]
            writer.packet({"packet": {"soft": soft}})
    jobs = sum(len(slot.jobs) for slot in writer.model.queues)
    log(f"et_dci: {jobs // 2} jobs per run, lists {[c['cfg']['list'] for c in configs]}")
    writer.perf.append(f"E et_ratio_dci 0 1 -1 {NO_TARGET}")
    return writer


# Known masks of et_pbch, one a slot: none, SFN and half-frame, the same without
# a_25 (unscrambled bits applied only), and at L_max 64 with a_29 to a_31 too
ET_PBCH_KNOWN = ((0, PBCH_LMAX), (SFN_MASK, PBCH_LMAX), (SFN_MASK & ~(1 << 25), 0),
                 (SFN_MASK | 0x7 << 29, 2))


def et_pbch(processes, descriptors=12):
    """Random slots with four PBCH jobs each and real DCIs, early termination off
    and then, after a reset, on. The blocks sit on separate units. A block is sent
    wherever no DCI was placed, one in five with a payload that contradicts the
    known values, and those of the third slot through more noise. The rest of each
    packet is random."""
    generator = np.random.default_rng(3141)
    writer = PerfWriter("et_pbch", {"seed": 37, "backpressure": 20, "watchdog": 800000})
    configs = []
    for index, (mask, lmax) in enumerate(ET_PBCH_KNOWN):
        config = random_config(generator, index == 0)
        config["cfg"] = {"list": int(generator.choice((2, 4, 8))), "mu": 0, "et": 0}
        for desc in config["desc"]:
            if desc["index"] >= descriptors:
                desc["valid"] = 0
        units = generator.choice(slots.PBCH_CCE_MAX // PBCH_UNITS + 1, slots.NUM_PBCH,
                                 replace=False)
        descs = [(pdesc, 1, int(unit) * PBCH_UNITS, int(generator.integers(0, 8)))
                 for pdesc, unit in enumerate(units)]
        config["pbch"] = pbch_config(int(generator.integers(0, slots.NID_MAX + 1)), lmax, mask,
                                     int(generator.integers(0, 1 << 32)), descs)
        configs.append(config)
    packets = []
    for run, et in enumerate((0, 1)):
        if run:
            writer.reset({"gap": 100, "wait": "all", "length": 8})
        for index, config in enumerate(configs):
            config = dict(config, cfg=dict(config["cfg"], et=et))
            writer.config(config)
            writer.strobe({"gap": 300, "wait": "all", "delay": 4})
            if run == 0:
                start = len(writer.blocks)
                dcis = packet_dcis(writer, generator)
                placed = []
                beats = topvec.packet_soft_bits(writer.model.active, {
                    "cces": 96, "content": "random", "dcis": dcis}, f"et_pbch/slot{index}",
                    placed)
                soft = np.array([value for beat in beats for value in slots.unpack_beat(beat)],
                                dtype=np.int64)
                used = np.zeros(slots.MAX_CCE, dtype=bool)
                for dci in dcis:
                    used[dci["cce"]:dci["cce"] + dci["al"]] = True
                place_pbch(writer, soft, generator, snr_db=-3.0 if index == 2 else 1.0,
                           used=used, agree=0.8)
                blocks = [block[2:] for block in writer.blocks[start:]]
                packets.append((soft, placed, blocks))
            soft, placed, blocks = packets[index]
            writer.sent += [(writer.model.epoch, writer.model.seq, payload, rnti)
                            for payload, rnti in placed]
            if run:
                writer.blocks += [(writer.model.epoch, writer.model.seq) + block
                                  for block in blocks]
            writer.raw_packet(soft)
    slots_run = writer.model.queues[:len(configs)]
    jobs = sum(len(slot.jobs) for slot in slots_run)
    found = sum(1 for slot in slots_run for record in writer.model.slot_records(slot)
                if record.job and records.unpack(record.beats)["TYPE"] == PBCH_TYPE
                and records.unpack(record.beats)["STATUS"] == PBCH_FOUND)
    log(f"et_pbch: {jobs} jobs per run, {len(configs) * slots.NUM_PBCH} of them PBCH, "
        f"{found} blocks found, lists {[c['cfg']['list'] for c in configs]}")
    writer.perf += [f"E et_ratio_pbch_slots 0 1 -1 {NO_TARGET}",
                    f"E et_ratio_pbch_jobs 0 1 -2 {NO_TARGET}"]
    return writer


# Reconfiguration under traffic


AL_CHOICES = (1, 2, 4, 8, 16)


def random_descriptor(generator, index):
    return descriptor(index, int(generator.integers(0, 96)),
                      int(generator.choice(AL_CHOICES, p=[0.1, 0.15, 0.3, 0.3, 0.15])),
                      [s for s in range(4) if generator.random() < 0.5] or [0],
                      [r for r in range(8) if generator.random() < 0.3]
                      or [int(generator.integers(0, 8))],
                      seed=int(generator.integers(0, 2)), css=int(generator.random() < 0.3),
                      valid=int(generator.random() < 0.85))


def random_size(generator):
    return 0 if generator.random() < 0.1 else int(generator.integers(12, 141))


KNOWN_MASKS = (0, SFN_MASK, SFN_MASK & ~(1 << 25), 1 << 28 | 1 << 26 | 0xE0000000)


def random_pbch(generator, whole):
    """PBCH fields of a random configuration, or a random part of them. A part may
    hold a refused value (N_ID above 1007, LMAX code 3, CCE above 88)."""
    fields = {}
    legal = whole or generator.random() < 0.9
    if whole or generator.random() < 0.5:
        fields["n_id"] = int(generator.integers(0, slots.NID_MAX + 1))
        fields["lmax"] = int(generator.integers(0, 3))
        if not legal:
            if generator.random() < 0.5:
                fields["n_id"] = int(generator.integers(slots.NID_MAX + 1, 1024))
            else:
                fields["lmax"] = 3
            legal = True
    if whole or generator.random() < 0.5:
        choice = int(generator.integers(0, len(KNOWN_MASKS) + 1))
        fields["mask"] = (int(generator.integers(0, 1 << 32)) if choice == len(KNOWN_MASKS)
                          else KNOWN_MASKS[choice])
        fields["kval"] = int(generator.integers(0, 1 << 32))
    count = slots.NUM_PBCH if whole else int(generator.integers(0, slots.NUM_PBCH + 1))
    fields["desc"] = []
    for index in sorted(generator.choice(slots.NUM_PBCH, count, replace=False).tolist()):
        cce = int(generator.integers(0, slots.PBCH_CCE_MAX + 1))
        if not legal:
            cce = int(generator.integers(slots.PBCH_CCE_MAX + 1, 128))
            legal = True
        fields["desc"].append((index, int(generator.random() < 0.6), cce,
                               int(generator.integers(0, 8))))
    return fields


def random_config(generator, whole, pbch_fields=False, lists=(2, 4, 8)):
    """A full configuration, or a random part of one. A list size of 16 comes with
    the deadline guard that the specification recommends for it, and the others
    with the reset value."""
    config = {}
    if whole or generator.random() < 0.5:
        config["cfg"] = {"list": int(generator.choice(lists)),
                         "mu": int(generator.integers(0, 4)), "et": int(generator.integers(0, 2))}
        if len(lists) > 3:
            config["guard"] = GUARD_L16 if config["cfg"]["list"] == 16 else GUARD_DEFAULT
    if whole or generator.random() < 0.3:
        config["cinit"] = [int(v) for v in generator.integers(0, 1 << 31, 2)]
    if whole or generator.random() < 0.5:
        config["sizes"] = [random_size(generator) for _ in range(4)]
    if whole or generator.random() < 0.5:
        config["rntis"] = [int(v) for v in generator.integers(1, 1 << 16, 8)]
    count = slots.NUM_DESC if whole else int(generator.integers(0, 12))
    indices = range(slots.NUM_DESC) if whole else generator.choice(slots.NUM_DESC, count,
                                                                     replace=False)
    config["desc"] = [random_descriptor(generator, int(i)) for i in indices]
    if pbch_fields:
        config["pbch"] = random_pbch(generator, whole)
    return config


def packet_dcis(writer, generator):
    """Up to three DCIs on candidates of the slot just opened, sent under its own
    configuration, so that a decode under another generation shows in the payload.
    UCI jobs have no candidate."""
    slot_state = writer.model.last_open
    bank = slot_state.bank
    used = np.zeros(slots.MAX_CCE, dtype=bool)
    specs = []
    for job in generator.permutation([job for job in slot_state.jobs if not job.uci]):
        if len(specs) == 3:
            break
        if used[job.cce:job.cce + job.al].any():
            continue
        used[job.cce:job.cce + job.al] = True
        mask = job.rnti_mask
        specs.append({"cce": job.cce, "al": job.al, "size": job.size_index,
                      "rnti": (mask & -mask).bit_length() - 1, "seed": bank.desc(job.desc)["seed"],
                      "snr": 3.0})
    return specs


def stress_soft(writer, generator, name):
    """Soft bits of a full packet with up to three DCIs and a PBCH block at each
    valid PBCH descriptor whose units no DCI uses, and the CCEs they take. One
    block in five carries a payload that contradicts the known values."""
    dcis = packet_dcis(writer, generator)
    soft = dci_packet_soft(writer, {"cces": 96, "content": "random", "dcis": dcis}, name)
    used = np.zeros(slots.MAX_CCE, dtype=bool)
    for dci in dcis:
        used[dci["cce"]:dci["cce"] + dci["al"]] = True
    place_pbch(writer, soft, generator, snr_db=1.0, used=used, agree=0.8)
    return soft, used


class StressForm:
    """Draws of the reconfiguration stress on the phone build. The base-station
    form in perf_bs.py adds the UCI descriptors and their soft bits."""

    def writer(self, name, params):
        return PerfWriter(name, params)

    def config(self, generator, whole):
        return random_config(generator, whole, pbch_fields=True, lists=STRESS_LISTS)

    def writes(self, generator):
        """(address, value, PSTRB) of the writes of one partial change."""
        return [(address, value, 0xF)
                for address, value in config_writes(self.config(generator, False))]

    def packet(self, writer, generator, name):
        soft, _ = stress_soft(writer, generator, name)
        writer.raw_packet(soft)


def stress(name, slot_count, commit_count, abort_count, seed, form=None):
    form = form or StressForm()
    generator = np.random.default_rng(seed)
    writer = form.writer(name, {"seed": seed, "backpressure": 20, "gaps": 5,
                                "watchdog": 60000 * (slot_count + 4)})
    writer.config(form.config(generator, True))
    commit_slots = set(generator.choice(slot_count - 2, commit_count, replace=False).tolist())
    abort_slots = set(generator.choice(np.arange(1, slot_count), abort_count,
                                       replace=False).tolist())
    commits = 1
    aborts = {"strobe": 0, "expansion": 0, "later": 0}
    strobe_commits = 0
    strobe_commit = False
    for index in range(slot_count):
        writer.strobe({"gap": 2500, "wait": "older", "delay": 4})
        accesses = []
        if strobe_commit:
            # COMMIT in the strobe cycle, applied at the next opening strobe
            accesses.append((0, slots.CTRL, slots.CTRL_COMMIT, 0xF))
            strobe_commit = False
            strobe_commits += 1
        if index in abort_slots:
            # strobe cycle, expansion and later in turn
            region = ("strobe", "expansion", "later")[sum(aborts.values()) % 3]
            offset = {"strobe": 0, "expansion": int(generator.integers(1, 97)),
                      "later": int(generator.integers(97, 900))}[region]
            accesses.append((offset, slots.CTRL, slots.CTRL_ABORT, 0xF))
            aborts[region] += 1
        if index in commit_slots:
            writes = form.writes(generator)
            accesses += [(8 + 4 * i,) + write for i, write in enumerate(writes)]
            if index + 1 not in commit_slots and (generator.random() < 0.15
                                                  or strobe_commits == 0):
                strobe_commit = True
            else:
                accesses.append((8 + 4 * len(writes), slots.CTRL, slots.CTRL_COMMIT, 0xF))
            commits += 1
        at = 0
        for offset, address, value, strobes in sorted(accesses, key=lambda access: access[0]):
            at = max(at, offset)
            writer.apb_write({"at": at}, address, value, strobes)
            at += 4
        form.packet(writer, generator, f"{name}/packet{index}")
    writer.apb_event({"apb": "sync"})
    writer.apb_event({"apb": "read", "addr": slots.STATUS,
                      "expect": writer.model.generation << 16, "mask": 0xFFFF0000})
    if writer.model.generation != commits:
        raise ValueError(f"{name}: {commits} commits written, generation "
                         f"{writer.model.generation}")
    sizes = [slot.bank.list_size for slot in writer.model.queues if slot.jobs]
    switches = sorted({(a, b) for a, b in zip(sizes, sizes[1:]) if a != b})
    log(f"{name}: list sizes {sorted(set(sizes))}, {len(switches)} of the 12 switches "
        f"between decoded slots: {' '.join(f'{a}>{b}' for a, b in switches)}")
    log(f"{name}: {commits} commits applied ({strobe_commits} written in a strobe cycle), "
        f"{sum(aborts.values())} aborts ({aborts['strobe']} in a strobe cycle, "
        f"{aborts['expansion']} during expansion, {aborts['later']} later)")
    return writer


def reconfig(processes, slot_count=12, commit_count=10, abort_count=3, seed=2024):
    return stress("reconfig", slot_count, commit_count, abort_count, seed)


# The full length runs as two halves of 100 commits and 10 aborts each, because
# one run of 200 commits needs more expected records than the player holds.
def reconfig_full_a(processes):
    return stress("reconfig_full_a", 108, 99, 10, 4242)


def reconfig_full_b(processes):
    return stress("reconfig_full_b", 108, 99, 10, 4343)


# Error rate


def bler_frames(al, count):
    """The shared realizations of one aggregation level: (payload, exact LLRs)."""
    return list(bler.realizations(al, BLER_SNR[al], count, name=f"perf/bler/al{al}"))


def bler_writer(name, frames_by_al, processes):
    """Realizations packed onto disjoint candidates, 96 / AL per slot, one
    configuration per aggregation level. Returns the writer and the map from
    (epoch, slot, job) to (al, realization index)."""
    slot_total = sum(-(-len(frames) // (slots.MAX_CCE // al))
                     for al, (_, frames) in frames_by_al.items())
    writer = PerfWriter(name, {"seed": 17, "watchdog": 20000 * (slot_total + 4)})
    writer.perf.append("D")
    where = {}
    first = True
    for al, (start, frames) in frames_by_al.items():
        per_slot = slots.MAX_CCE // al
        config = base_config(cinits=(bler.C_INIT, bler.C_INIT)) if first else {}
        first = False
        config["rntis"] = [bler.RNTI] + RNTIS[1:]
        config["desc"] = [descriptor(i, al * i, al) for i in range(per_slot)]
        config["desc"] += unused(range(per_slot, slots.NUM_DESC))
        writer.config(config)
        for base in range(0, len(frames), per_slot):
            writer.strobe({"gap": 1500, "wait": "older", "delay": 4})
            soft = full_slot_soft()
            for job, (payload, llr) in enumerate(frames[base:base + per_slot]):
                begin = slots.SB_PER_CCE * al * job
                soft[begin:begin + len(llr)] = channel.quantize(llr)
                writer.sent.append((writer.model.epoch, writer.model.seq, payload, bler.RNTI))
                where[(writer.model.epoch, writer.model.seq, job)] = (al, start + base + job)
            writer.packet({"packet": {"soft": soft}})
    return writer, where


def bler_subset(processes, count=50):
    frames = {al: (0, bler_frames(al, count)) for al in (8, 16)}
    writer, _ = bler_writer("bler_subset", frames, processes)
    return writer


def pbch_bler_writer(name, point, start, frames):
    """Realizations in groups of four, one slot each, the blocks on CCE 0 to 31.
    Every slot commits its group's N_ID, known values and V, so the packet holds
    only the four blocks. Returns the writer and the map from (epoch, slot, job)
    to (point, realization index)."""
    slot_total = -(-len(frames) // PBCH_PER_SLOT)
    writer = PerfWriter(name, {"seed": 17, "watchdog": 20000 * (slot_total + 4)})
    writer.perf.append("D")
    where = {}
    config = base_config(cinits=(bler.C_INIT, bler.C_INIT))
    config["desc"] = unused(range(slots.NUM_DESC))
    for base in range(0, len(frames), PBCH_PER_SLOT):
        group = frames[base:base + PBCH_PER_SLOT]
        descs = [(1, PBCH_UNITS * job, frame.v) for job, frame in enumerate(group)]
        descs += [(0, 0, 0)] * (PBCH_PER_SLOT - len(group))
        config["pbch"] = pbch_config(group[0].n_id, PBCH_LMAX, PBCH_MASKS[point],
                                     group[0].kval, descs)
        writer.config(config)
        config = {}
        writer.strobe({"gap": 1500, "wait": "older", "delay": 4})
        soft = np.zeros(PBCH_PER_SLOT * PBCH_UNITS * slots.SB_PER_CCE, dtype=np.int64)
        for job, frame in enumerate(group):
            begin = PBCH_UNITS * slots.SB_PER_CCE * job
            soft[begin:begin + len(frame.llr)] = channel.quantize(frame.llr)
            writer.blocks.append((writer.model.epoch, writer.model.seq, frame.n_id, PBCH_LMAX,
                                  frame.payload))
            where[(writer.model.epoch, writer.model.seq, pbch_job_index(writer, job))] = \
                (point, start + base + job)
        writer.raw_packet(soft)
    return writer, where


DCI_POINTS = {"al8": 8, "al16": 16}
POINTS = ["al8", "al16", "pbch", "pbch_known"]


def batch_names(points, batches):
    return [f"{point}_batch{batch:02d}" for point in points for batch in range(batches)]


def bler_batches(out, count, batches, processes, points=POINTS, first=None):
    """Writes the batches of each point, or only its first `first` batches."""
    size = -(-count // batches)
    if size % PBCH_PER_SLOT:
        raise ValueError(f"batches of {size} split the groups of {PBCH_PER_SLOT} PBCH blocks")
    write_batches(DCI_PBCH, out, count, batches, processes, points, first)


# Error-rate verdict


class ErrorRatePart:
    """The points of one part of the error-rate run and how to judge them.
    A part gives the realizations of a point, the float baseline's verdict on
    one, its verdict on the instance's record of one and the label of a point.
    The judge, the SNR search and the command line are shared."""

    points = ()
    baseline = "floating point"
    ratio = False
    source = None

    def frames(self, point, count, snr_db=None):
        raise NotImplementedError

    def float_ok(self, point, frame):
        raise NotImplementedError

    def good(self, point, frame, record):
        raise NotImplementedError

    def label(self, point):
        raise NotImplementedError

    def writer(self, name, point, start, chunk):
        """The writer of one batch and its map from (epoch, slot, job) to
        (point, realization index)."""
        raise NotImplementedError

    def missed(self, points):
        """Targets beyond the per-point one that these points miss"""
        return []


def dci_good(payload, record):
    """A DCI record of the first RNTI with the sent payload"""
    return (record["STATUS"] == records.DCI and record["RIDX"] == 0
            and list(record["PAYLOAD"]) == [int(b) for b in payload])


class DciPbchPart(ErrorRatePart):
    points = POINTS
    source = "perf.py"

    def frames(self, point, count, snr_db=None):
        if point in DCI_POINTS:
            al = DCI_POINTS[point]
            return list(bler.realizations(al, BLER_SNR[al] if snr_db is None else snr_db, count,
                                          name=f"perf/bler/al{al}"))
        return bler.pbch_realizations(PBCH_BLER_SNR[point] if snr_db is None else snr_db, count,
                                      PBCH_MASKS[point], f"perf/bler/{point}")

    def float_ok(self, point, frame):
        if point in DCI_POINTS:
            return bler.float_frame_ok(frame[0], frame[1], DCI_POINTS[point])
        return bler.pbch_float_ok(frame, PBCH_MASKS[point])

    def good(self, point, frame, record):
        if point in DCI_POINTS:
            return dci_good(frame[0], record)
        return record["STATUS"] == PBCH_FOUND and record["PAYLOAD"] == frame.payload

    def label(self, point):
        if point in DCI_POINTS:
            return f"AL {DCI_POINTS[point]} at Es/N0 {BLER_SNR[DCI_POINTS[point]]:+.1f} dB"
        known = "known SFN and half-frame bits" if PBCH_MASKS[point] else "no known bits"
        return f"PBCH, {known}, at Es/N0 {PBCH_BLER_SNR[point]:+.1f} dB"

    def writer(self, name, point, start, chunk):
        if point not in DCI_POINTS:
            return pbch_bler_writer(name, point, start, chunk)
        writer, where = bler_writer(name, {DCI_POINTS[point]: (start, chunk)}, None)
        return writer, {key: (point, index) for key, (_, index) in where.items()}

    def missed(self, points):
        if "pbch" in points and "pbch_known" in points \
                and not PBCH_BLER_SNR["pbch_known"] < PBCH_BLER_SNR["pbch"]:
            return ["TARGET MISSED bler_pbch_known: its point does not lie below the other's SNR"]
        return []


DCI_PBCH = DciPbchPart()

# The part and realizations of the current count, which the forked baseline
# processes inherit
PART = None
FRAMES = {}


def float_errors(arguments):
    point, share, shares = arguments
    frames = FRAMES[point]
    return [index for index in range(share, len(frames), shares)
            if not PART.float_ok(point, frames[index])]


def float_counts(part, points, count, processes, snr_db=None):
    """Block errors of the float baseline at each point, over its first `count`
    realizations, at its own SNR or at `snr_db`."""
    global PART
    PART = part
    shares = processes * 2
    for point in points:
        FRAMES[point] = part.frames(point, count, snr_db)
    with multiprocessing.get_context("fork").Pool(processes) as pool:
        done = pool.map(float_errors, [(point, share, shares) for point in points
                                       for share in range(shares)])
    return {point: sum(len(errors) for errors in done[position * shares:(position + 1) * shares])
            for position, point in enumerate(points)}


def pbch_fields(beats):
    """STATUS, SLOT, JOB and PAYLOAD (bit i = a_i) of a PBCH record."""
    payload_word = beats[2] >> 32 if len(beats) > 2 else 0
    return {"STATUS": (beats[0] >> 58) & 0x3, "SLOT": (beats[0] >> 40) & 0xFFFF,
            "JOB": (beats[0] >> 18) & 0x3F,
            "PAYLOAD": sum(((payload_word >> (31 - i)) & 1) << i for i in range(32))}


def rtl_outcomes(out, names):
    """Per (point, realization): the instance's record of it, unpacked. Also returns
    the batches that did not finish."""
    outcome = {}
    missing = []
    for name in names:
        frames = {}
        with open(os.path.join(out, name, "frames.txt")) as handle:
            for line in handle:
                if line.startswith("#"):
                    continue
                epoch, seq, job, point, index = line.split()
                frames[(int(epoch), int(seq), int(job))] = (point, int(index))
        path = os.path.join(out, name, "received.txt")
        if not os.path.exists(path):
            missing.append(name)
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                epoch = int(fields[0])
                beats = [int(word, 16) for word in fields[2:]]
                kind = beats[0] >> 60
                if kind in (records.TYPE_JOB, records.TYPE_UCI):
                    record = records.unpack(beats)
                elif kind == PBCH_TYPE:
                    record = pbch_fields(beats)
                else:
                    continue
                key = (epoch, record["SLOT"], record["JOB"])
                if key in frames:
                    outcome[frames.pop(key)] = record
        if frames:
            missing.append(name)
    return outcome, missing


def judge(part, out, count, batches, processes, points, first=None):
    """Verdict of a run. With `first`, only the realizations of the first batches
    of each point were run, and both sides are counted over those alone, which
    is no verdict on the target."""
    if first is not None and first < batches:
        count = min(count, first * -(-count // batches))
        batches = first
    outcome, missing = rtl_outcomes(out, batch_names(points, batches))
    floating = float_counts(part, points, count, processes)
    failed = bool(missing)
    for name in missing:
        log(f"batch {name}: records missing")
    for point in points:
        rtl_count = 0
        seen = 0
        for index, frame in enumerate(FRAMES[point]):
            record = outcome.get((point, index))
            if record is None:
                continue
            seen += 1
            rtl_count += not part.good(point, frame, record)
        text = (f"{part.label(point)}: instance {rtl_count} of {seen}, "
                f"{part.baseline} {floating[point]} of {count}")
        if part.ratio:
            ratio = f"{rtl_count / floating[point]:.2f}" if floating[point] else "undefined"
            text += f", ratio {ratio}"
        log(text)
        log(f"FIGURE bler_{point}_rtl {rtl_count / max(seen, 1):.5f}")
        log(f"FIGURE bler_{point}_float {floating[point] / count:.5f}")
        if seen != count:
            failed = True
        elif rtl_count > BLER_FACTOR * floating[point]:
            log(f"TARGET MISSED bler_{point}: {rtl_count} block errors against "
                f"{BLER_FACTOR} x {floating[point]}")
            failed = True
    for text in part.missed(points):
        log(text)
        failed = True
    if first is not None and not failed:
        log(f"BLER PARTIAL: the first {count} realizations of each point only")
        return 1
    log("BLER FAILED" if failed else "BLER PASSED")
    return 1 if failed else 0


def search(part, pairs, count, processes):
    """Block errors of the float baseline alone on a point's shared realizations
    at each (point, Es/N0) pair, for choosing the operating points."""
    for point, snr_db in pairs:
        errors = float_counts(part, [point], count, processes, snr_db)[point]
        log(f"{point} at Es/N0 {snr_db:+.2f} dB: {part.baseline} {errors} of {count} "
            f"({errors / count:.4f})")
    return 0


def write_batches(part, out, count, batches, processes, points, first=None):
    """Writes the batches of each point, or only its first `first` batches, each
    with the list of the realizations it holds."""
    size = -(-count // batches)
    for point in points:
        frames = part.frames(point, count)
        for batch in range(batches if first is None else min(first, batches)):
            start = batch * size
            name = f"{point}_batch{batch:02d}"
            writer, where = part.writer(name, point, start, frames[start:start + size])
            writer.write_all(out, processes)
            with open(os.path.join(out, name, "frames.txt"), "w") as handle:
                handle.write(f"# written by {part.source}: epoch slot job point realization\n")
                for (epoch, seq, job), (label, index) in sorted(where.items()):
                    handle.write(f"{epoch} {seq} {job} {label} {index}\n")


def part_main(part, description, argv=None, count=BLER_COUNT, batches=10, extra=None):
    """Command line of a part with a script of its own: batches, check and snr,
    and the part's `extra` actions, each a function of the points."""
    extra = extra or {}
    uses = ["batches", "check"] + list(extra)
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("action", choices=("batches", "check", "snr") + tuple(extra))
    parser.add_argument("--out", help="with batches and check: the suite's build folder")
    parser.add_argument("--count", type=int, default=count)
    parser.add_argument("--batches", type=int, default=batches)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--points", default=",".join(part.points),
                        help=f"with {', '.join(uses[:-1])} and {uses[-1]}: the points, "
                        "comma-separated")
    parser.add_argument("--first", type=int, metavar="N",
                        help="with batches and check: the first N batches of each point only "
                        "(a partial run, never a pass)")
    parser.add_argument("--point", action="append", default=[], metavar="POINT:DB",
                        help="with snr: a point and the Es/N0 to measure it at")
    args = parser.parse_args(argv)
    points = args.points.split(",")
    if any(point not in part.points for point in points):
        parser.error(f"--points: choose from {', '.join(part.points)}")
    if args.action in extra:
        return extra[args.action](points)
    if args.action == "snr":
        pairs = [(text.split(":")[0], float(text.split(":")[1])) for text in args.point]
        if not pairs or any(point not in part.points for point, _ in pairs):
            parser.error(f"--point: give POINT:DB with a point of {', '.join(part.points)}")
        return search(part, pairs, args.count, args.processes)
    if args.out is None:
        parser.error("--out is needed")
    os.makedirs(args.out, exist_ok=True)
    if args.action == "batches":
        write_batches(part, args.out, args.count, args.batches, args.processes, points,
                      args.first)
        return 0
    return judge(part, args.out, args.count, args.batches, args.processes, points, args.first)


# Command line


SCENARIOS = {
    "latency": latency,
    "latency_l16": latency_l16,
    "slot": slot,
    "slot_l16": slot_l16,
    "et_noise_l16": et_noise_l16,
    "pbch_latency": pbch_latency,
    "pbch_slot": pbch_slot,
    "et_noise": et_noise,
    "et_first_crc": et_first_crc,
    "et_dci": et_dci,
    "et_pbch": et_pbch,
    "reconfig": reconfig,
    "reconfig_full_a": reconfig_full_a,
    "reconfig_full_b": reconfig_full_b,
    "bler_subset": bler_subset,
}
DEFAULT = ["latency", "slot", "pbch_latency", "pbch_slot", "et_noise", "et_first_crc", "et_dci",
           "et_pbch", "reconfig", "bler_subset", "latency_l16", "slot_l16", "et_noise_l16"]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", nargs="?", default="vectors",
                        choices=("vectors", "bler-batches", "bler-check", "bler-snr"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", action="append", choices=sorted(SCENARIOS))
    parser.add_argument("--count", type=int, default=BLER_COUNT)
    parser.add_argument("--batches", type=int, default=10)
    parser.add_argument("--processes", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--point", action="append", default=[], metavar="POINT:DB",
                        help="with bler-snr: a point (al8, al16, pbch, pbch_known) and the "
                        "Es/N0 to measure it at")
    parser.add_argument("--first", type=int, metavar="N",
                        help="with bler-batches and bler-check: the first N batches of each "
                        "point only (a partial run, never a pass)")
    parser.add_argument("--points", default=",".join(POINTS),
                        help="with bler-batches and bler-check: the points, comma-separated")
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    points = args.points.split(",")
    if any(point not in POINTS for point in points):
        parser.error(f"--points: choose from {', '.join(POINTS)}")
    if args.action == "bler-batches":
        bler_batches(args.out, args.count, args.batches, args.processes, points, args.first)
        return 0
    if args.action == "bler-check":
        return judge(DCI_PBCH, args.out, args.count, args.batches, args.processes, points,
                     args.first)
    if args.action == "bler-snr":
        pairs = [(point.split(":")[0], float(point.split(":")[1])) for point in args.point]
        if any(point not in POINTS for point, _ in pairs):
            parser.error(f"--point: choose from {', '.join(POINTS)}")
        return search(DCI_PBCH, pairs, args.count, args.processes)
    for name in args.only or DEFAULT:
        SCENARIOS[name](args.processes).write_all(args.out, args.processes)
    return 0


if __name__ == "__main__":
    sys.exit(main())
