#!/usr/bin/env python3
"""Writes the result unit's scenarios and the record beats they must produce."""

import argparse
import os
import random
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cmrmodel import construct, pbch, records  # noqa: E402
from cmrmodel import decoder  # noqa: E402
from cmrmodel.decoder import select_output  # noqa: E402

import uci_cases as uci  # noqa: E402

LMAX = 16
HALF = LMAX // 2
K_MAX = 164
PI_W = 8
CRC_W = 24
SIZES = (12, 40, 64, 65, 140)

CLOSE_DECODE, CLOSE_RETIRE, CLOSE_SUMMARY, CLOSE_RANGE = 0, 1, 2, 3
LIST_CODES = {2: 1, 4: 2, 8: 3, 16: 4}
LIST_SIZES = {code: size for size, code in LIST_CODES.items()}

# PBCH code, L_max codes and payload bits
PBCH_A = 32
PBCH_K = 56
LMAX_CODES = (0, 1, 2)
SFN_BITS = (1, 2, 3, 4, 5, 6, 24, 25, 26, 27)
HALF_FRAME = 28
SFN_HRF_MASK = sum(1 << i for i in SFN_BITS + (HALF_FRAME,))

# The testbench adds these discarded beats to an overrun entry after its slot's summary
OVERRUN_LATE_BEATS = 7

# Soft-bit banks: 108 soft bits per CCE, eight per beat, at most 1,296 beats
SB_PER_CCE = 108
SB_PER_BEAT = 8
MAX_BEATS = 1296
INCOMPLETE_BIT = 56


def last_beat(cce, al_code):
    """Beat that holds the job's last soft bit, 108 (CCE + AL) - 1."""
    return (SB_PER_CCE * (cce + (1 << al_code)) - 1) // SB_PER_BEAT


def incomplete(job, written):
    """The job's soft bits were not all written: its last beat is past the written length."""
    return last_beat(job["cce"], job["al"]) >= written

# Packed layouts of the package types, most significant field first
JOB_T = [("ctx", 1), ("job", 6), ("desc", 6), ("css", 1), ("cce", 7), ("al", 3),
         ("size_idx", 2), ("a", 8), ("k", 8), ("e", 14), ("n_log", 4), ("cinit", 31),
         ("rnti_mask", 8), ("list_code", 3), ("et_en", 1), ("pbch", 1), ("v", 3), ("uci", 1),
         ("first_sb", 14), ("crc_kind", 2), ("n_pc", 2), ("n_pc_wm", 1), ("out_of_range", 1),
         ("uci_a", 11), ("buf_sel", 1), ("screen", 1)]
JOB_W = sum(w for _, w in JOB_T)
CLOSE_W = 2 + 2 + JOB_W + 1 + 16 + 16 + 6 + 10 + 16 + 1
CORE_W = JOB_W + 1 + 1 + 16 + 24 + LMAX + LMAX + LMAX * 8 + LMAX * 12 + LMAX * K_MAX + 16 + 1
GLOB_W = 3 + 2 + 1 + 16 + 20 + 1 + 5 * 8
PBCH_CFG_W = 10 + 2 + 32 + 32
CFG_W = 16 + 16 + GLOB_W + 8 * 16 + PBCH_CFG_W
OVR_W = 1 + 16 + 16 + 16
PI_TABLE_W = K_MAX * PI_W
PBCH_CHIPS = 116
PBCH_BUF_W = 2 + 32 + 32 + 32 + PBCH_CHIPS
VERDICT_W = 1 + 6 + 1 + 16 + 16 + 1

# SCREENED job records, packed from the interface specification (section SC
# pre-screen): STATUS NO_DCI with bit 57 set, beat 1 with A, RIDX 15, M in bits
# 51:36, P in bits 35:16 and CYCLES 0, and the summary counts SCREENED records
# in beat 1, bits 11:6.
SCREENED_BIT = 57
SCREENED_SUM_LOW = 6


class Packer:
    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        value = int(value)
        if value < 0 or value >= (1 << width):
            raise ValueError(f"{value} does not fit {width} bits")
        self.value = (self.value << width) | value
        self.width += width
        return self


def bits_int(bits):
    return sum(int(bit) << i for i, bit in enumerate(bits))


def hexw(value, width):
    return f"{value:0{(width + 3) // 4}x}"


def pack_job(job):
    """Token bits of a job. The UCI fields are zero for PDCCH and PBCH jobs."""
    packer = Packer()
    for name, width in JOB_T:
        packer.add(job.get(name, 0), width)
    return packer.value


class RecordJob:
    """The attributes that records.job_record reads."""

    def __init__(self, job):
        self.index = job["job"]
        self.desc = job["desc"]
        self.cce = job["cce"]
        self.al_code = job["al"]
        self.size_index = job["size_idx"]
        self.a = job["a"]


class Scenario:
    def __init__(self, rng, name):
        self.rng = rng
        # PBCH draws come from their own stream, so the PDCCH scenarios keep their values
        self.prng = random.Random(rng.randrange(1 << 30))
        self.name = name
        self.lines = []
        self.beats = []
        self.tokens = 0
        self.core_results = 0
        self.records = 0
        self.dcis = 0
        self.pbchs = 0
        self.ucis = 0
        self.summaries = 0
        self.buf_sel = 0
        self.slot_seq = rng.randrange(1 << 16)
        self.generation = rng.randrange(1 << 16)
        self.ctx = 0
        self.aborted = [False, False]
        self.cfg = [None, None]
        self.written = [MAX_BEATS, MAX_BEATS]
        self.screened = 0
        # Screen verdicts: decode tokens so far, verdicts written, and the
        # verdicts that every later core result must wait for
        self.decodes = 0
        self.verdicts = 0
        self.core_need = 0

    # Context setup, applied by the testbench once earlier tokens are consumed
    def open_slot(self, overrun=None, pbch_cfg=None, written=MAX_BEATS):
        rng = self.rng
        prng = self.prng
        ctx = self.ctx
        self.slot_seq = (self.slot_seq + 1) & 0xFFFF
        if rng.random() < 0.3:
            self.generation = (self.generation + 1) & 0xFFFF
        rntis = [rng.randrange(1 << 16) for _ in range(8)]
        glob = Packer().add(rng.choice((1, 2, 3, 4)), 3).add(rng.randrange(4), 2)
        glob.add(rng.randrange(2), 1).add(rng.randrange(1 << 16), 16).add(rng.randrange(1 << 20), 20)
        glob.add(0, 1).add(rng.randrange(1 << 40), 40)
        cfg = Packer().add(self.generation, 16).add(self.slot_seq, 16).add(glob.value, GLOB_W)
        for r in reversed(range(8)):
            cfg.add(rntis[r], 16)
        pcfg = dict(pbch_cfg) if pbch_cfg else {}
        pcfg.setdefault("n_id", prng.randrange(1008))
        pcfg.setdefault("lmax", prng.choice(LMAX_CODES))
        pcfg.setdefault("mask", prng.choice((0, SFN_HRF_MASK, prng.randrange(1 << 32))))
        pcfg.setdefault("kval", prng.randrange(1 << 32))
        cfg.add(pcfg["n_id"], 10).add(pcfg["lmax"], 2).add(pcfg["mask"], 32).add(pcfg["kval"], 32)
        self.cfg[ctx] = {"rntis": rntis, "slot": self.slot_seq, "gen": self.generation,
                         "pbch": pcfg, "tables": None}
        self.lines.append(f"G {ctx} {hexw(cfg.value, CFG_W)}")
        entry = overrun or {"pending": 0, "first_seq": 0, "count": 0, "beats": 0}
        ovr = Packer().add(entry["pending"], 1).add(entry["first_seq"], 16)
        ovr.add(entry["count"], 16).add(entry["beats"], 16)
        self.lines.append(f"O {ctx} {hexw(ovr.value, OVR_W)}")
        # Written length of the slot's bank, frozen before any of its records
        self.written[ctx] = written
        self.lines.append(f"L {ctx} {written}")
        self.slot = {"ctx": ctx, "dci": 0, "deadline": 0, "aborts": 0, "pbchs": 0, "jobs": 0,
                     "pbch_jobs": 0, "ucis": 0, "screened": 0, "overrun": entry}

    def random_job(self, index, a=None):
        rng = self.rng
        al = rng.randrange(5)
        a = a if a is not None else rng.choice(SIZES)
        return {"ctx": self.ctx, "job": index, "desc": rng.randrange(48), "css": rng.randrange(2),
                "cce": rng.randrange(96), "al": al, "size_idx": rng.randrange(4), "a": a,
                "k": a + CRC_W, "e": 108 << al, "n_log": rng.randrange(5, 10),
                "cinit": rng.randrange(1 << 31), "rnti_mask": rng.randrange(1, 256),
                "list_code": rng.choice((1, 2, 3, 4)), "et_en": rng.randrange(2), "pbch": 0, "v": 0,
                "buf_sel": 0}

    def close_token(self, kind, status, job, extra=None):
        extra = extra or {}
        packer = Packer().add(kind, 2).add(status, 2).add(pack_job(job), JOB_W)
        packer.add(extra.get("ctx", job["ctx"]), 1).add(extra.get("slot_seq", 0), 16)
        packer.add(extra.get("generation", 0), 16).add(extra.get("jobs", 0), 6)
        packer.add(extra.get("skipped", 0), 10).add(extra.get("beats", 0), 16)
        packer.add(extra.get("short", 0), 1)
        assert packer.width == CLOSE_W
        self.lines.append(f"T {hexw(packer.value, CLOSE_W)}")
        if kind == CLOSE_DECODE:
            self.decodes += 1
        index = self.tokens
        self.tokens += 1
        return index

    def schedule_abort(self, ctx, after_token):
        """The abort flag rises at the edge that takes token after_token, the latest one."""
        assert after_token == self.tokens - 1
        self.aborted[ctx] = True
        self.lines.append(f"A {ctx} {after_token}")

    def add_record(self, beats, status=None, is_pbch=False):
        for b, beat in enumerate(beats):
            self.beats.append((int(b == len(beats) - 1), beat))
        if status is not None:
            self.records += 1
            if status == records.DCI and is_pbch:
                self.pbchs += 1
                self.slot["pbchs"] += 1
            elif status == records.DCI:
                self.dcis += 1
                self.slot["dci"] += 1
            elif status == records.DEADLINE:
                self.slot["deadline"] += 1
            elif status == records.ABORTED:
                self.slot["aborts"] += 1
            elif status == "SCREENED":
                self.slot["screened"] += 1
                self.screened += 1

    # Jobs
    def decode_job(self, index, kind="random", a=None, aborted_core=False, cce=None, al=None,
                   paths=None, winner=None):
        """A decoded PDCCH job. paths, when given, maps each occupied slot to its
        (alive, metric, mask) and the job runs at L = 16. winner is the slot that
        the model must pick, as a check of the case."""
        rng = self.rng
        job = self.random_job(index, a)
        if paths is not None:
            job["list_code"] = LIST_CODES[LMAX]
        if cce is not None:
            job["cce"] = cce
        if al is not None:
            job["al"], job["e"] = al, SB_PER_CCE << al
        job["buf_sel"] = self.buf_sel
        self.buf_sel ^= 1
        k, a = job["k"], job["a"]
        size = LIST_SIZES[job["list_code"]]
        occupied = [0] * LMAX
        alive = [0] * LMAX
        metric = [0] * LMAX
        mask = [0] * LMAX
        info = [[0] * k for _ in range(LMAX)]
        offset = rng.choice((0, rng.randrange(1 << 16), rng.randrange(1 << 24)))
        if paths is not None:
            for s, (live, value, hyps) in paths.items():
                occupied[s], alive[s], metric[s], mask[s] = 1, live, value, hyps
                info[s] = [rng.randrange(2) for _ in range(k)]
        elif kind != "early_term" and not aborted_core:
            used = rng.randrange(1, size + 1)
            level = rng.randrange(1 << 12)
            for s in range(used):
                occupied[s] = 1
                alive[s] = int(kind == "dci" or (kind == "random" and rng.random() < 0.5))
                metric[s] = rng.choice((level, rng.randrange(1 << 12), 0, (1 << 12) - 1))
                mask[s] = rng.randrange(1, 256) if alive[s] else rng.randrange(2) * rng.randrange(256)
                info[s] = [rng.randrange(2) for _ in range(k)]
            if kind == "no_dci":
                alive = [0] * LMAX
        else:
            offset = 0
        pi = [int(x) for x in construct.pi_table(k)] if rng.random() < 0.5 else rng.sample(range(k), k)
        cycles = rng.randrange(1 << 16)

        report = {"aborted": aborted_core, "occupied": occupied, "alive": alive,
                  "metric": metric, "mask": mask, "info": info, "offset": offset}
        token = self.close_token(CLOSE_DECODE, 0, job)
        self.core_line(job, report, kind == "early_term", cycles, pi, self.prng.randrange(1 << PBCH_BUF_W))

        out = select_output(report, {"k": k, "a": a, "pi": pi}, self.cfg[self.ctx]["rntis"])
        if winner is not None and out["slot"] != winner:
            raise SystemExit(f"{self.name}: the model picks slot {out['slot']}, the case {winner}")
        status = records.DCI if out["status"] == "DCI" else records.NO_DCI
        if aborted_core or self.aborted[self.ctx]:
            status = records.ABORTED
        cfg = self.cfg[self.ctx]
        beats = records.job_record(cfg["slot"], cfg["gen"], RecordJob(job), status,
                                   out["rnti_index"], out["rnti"], out["metric"], cycles,
                                   None if out["payload"] is None else list(out["payload"]))
        # A DCI record keeps its DCI when the soft bits were incomplete
        if status in (records.DCI, records.NO_DCI) and incomplete(job, self.written[self.ctx]):
            beats[0] |= 1 << INCOMPLETE_BIT
        self.add_record(beats, status)
        self.slot["jobs"] += 1
        return token

    def core_line(self, job, report, early_term, cycles, pi, pbch_buf, rng=None, cancelled=0,
                  need=0):
        """Core result, pi table (random past its used entries) and PBCH buffer part.
        need is the number of screen verdicts that the testbench gives before it."""
        rng = rng or self.rng
        core = Packer().add(pack_job(job), JOB_W).add(int(report["aborted"]), 1)
        core.add(int(early_term), 1).add(cycles, 16).add(report["offset"], 24)
        core.add(sum(o << s for s, o in enumerate(report["occupied"])), LMAX)
        core.add(sum(v << s for s, v in enumerate(report["alive"])), LMAX)
        for s in reversed(range(LMAX)):
            core.add(report["mask"][s], 8)
        for s in reversed(range(LMAX)):
            core.add(report["metric"][s], 12)
        for s in reversed(range(LMAX)):
            core.add(bits_int(report["info"][s]), K_MAX)
        core.add(report.get("metric_base", 0), 16).add(cancelled, 1)
        assert core.width == CORE_W
        table = Packer()
        for entry in reversed(range(K_MAX)):
            table.add(pi[entry] if entry < len(pi) else rng.randrange(256), PI_W)
        self.lines.append(f"R {hexw(core.value, CORE_W)} {hexw(table.value, PI_TABLE_W)} "
                          f"{hexw(pbch_buf, PBCH_BUF_W)}")
        need = max(need, self.core_need)
        if need:
            self.lines.append(f"Q {need}")
        self.core_results += 1

    # PBCH jobs
    def pbch_token_job(self, index, desc=None, v=None, cce=None):
        prng = self.prng
        pcfg = self.cfg[self.ctx]["pbch"]
        v = prng.randrange(8) if v is None else v
        if pcfg["lmax"] == 0:
            v &= 3
        desc = prng.randrange(4) if desc is None else desc
        drawn_cce = prng.randrange(89)
        return {"ctx": self.ctx, "job": index, "desc": desc, "css": 0,
                "cce": drawn_cce if cce is None else cce,
                "al": 3, "size_idx": 0, "a": PBCH_A, "k": PBCH_K, "e": 864, "n_log": 9,
                "cinit": pcfg["n_id"], "rnti_mask": 1, "list_code": prng.choice((1, 2, 3, 4)),
                "et_en": prng.randrange(2), "pbch": 1, "v": v, "buf_sel": 0}

    def pbch_tables(self):
        cfg = self.cfg[self.ctx]
        if cfg["tables"] is None:
            pcfg = cfg["pbch"]
            cfg["tables"] = pbch.tables(pcfg["n_id"], pcfg["lmax"], pcfg["mask"], pcfg["kval"])
        return cfg["tables"]

    def pbch_job(self, index, kind="found", payload=None, aborted_core=False, desc=None, v=None,
                 cce=None, winner=None):
        """A decoded PBCH job. The winning path of a found block carries the decided
        bits of payload (random when None), its other paths random bits. With winner,
        the job runs at L = 16, every slot is occupied, and that slot has the best
        metric of the live paths, tied by a dead path below it and by a live one above."""
        prng = self.prng
        pcfg = self.cfg[self.ctx]["pbch"]
        job = self.pbch_token_job(index, desc, v, cce)
        if winner is not None:
            job["list_code"] = LIST_CODES[LMAX]
        job["buf_sel"] = self.buf_sel
        self.buf_sel ^= 1
        tabs = self.pbch_tables()
        pi = [int(x) for x in tabs["pi"]]
        buf = tabs["pbch_buf"]
        size = LIST_SIZES[job["list_code"]]
        occupied = [0] * LMAX
        alive = [0] * LMAX
        metric = [0] * LMAX
        mask = [0] * LMAX
        info = [[0] * len(pi) for _ in range(LMAX)]
        offset = prng.choice((0, prng.randrange(1 << 16), prng.randrange(1 << 24)))
        if payload is None:
            payload = prng.randrange(1 << PBCH_A)
        crc_in = [int(x) for x in pbch.crc_input(payload, pcfg["n_id"], pcfg["lmax"])]
        if not aborted_core:
            used = LMAX if winner is not None else prng.randrange(1, size + 1)
            for s in range(used):
                occupied[s] = 1
                alive[s] = int(kind == "found" and (s == 0 or prng.random() < 0.5))
                metric[s] = prng.choice((prng.randrange(1 << 12), 0, (1 << 12) - 1))
                mask[s] = 1 if alive[s] else 0
                info[s] = [prng.randrange(2) for _ in pi]
            if winner is not None and kind == "found":
                best = prng.randrange(1 << 11)
                for s in range(LMAX):
                    alive[s] = int(s > winner and prng.random() < 0.5)
                    metric[s] = best + 1 + prng.randrange(1 << 11)
                alive[winner], metric[winner] = 1, best
                if winner > 0:
                    metric[prng.randrange(winner)] = best
                if winner < LMAX - 1:
                    tie = prng.randrange(winner + 1, LMAX)
                    alive[tie], metric[tie] = 1, best
                mask = [int(bool(live)) for live in alive]
            # The path that will win carries the block's own CRC-input bits
            live = [s for s in range(LMAX) if occupied[s] and alive[s]]
            if live:
                best = min(live, key=lambda s: (metric[s], s))
                info[best] = [crc_in[p] if p < PBCH_A else prng.randrange(2) for p in pi]
        else:
            offset = 0
        cycles = prng.randrange(1 << 16)
        report = {"aborted": aborted_core, "occupied": occupied, "alive": alive,
                  "metric": metric, "mask": mask, "info": info, "offset": offset}
        buf_bits = Packer().add(buf["lmax"], 2).add(buf["mask"], 32).add(buf["known_pos"], 32)
        buf_bits.add(buf["known_bits"], 32).add(buf["chips"], PBCH_CHIPS)
        token = self.close_token(CLOSE_DECODE, 0, job)
        self.core_line(job, report, False, cycles, pi, buf_bits.value, prng)

        out = select_output(report, {"k": PBCH_K, "a": PBCH_A, "pi": pi},
                            self.cfg[self.ctx]["rntis"])
        if winner is not None and kind == "found" and not aborted_core and out["slot"] != winner:
            raise SystemExit(f"{self.name}: the model picks slot {out['slot']}, the case {winner}")
        status = records.DCI if out["status"] == "DCI" else records.NO_DCI
        if aborted_core or self.aborted[self.ctx]:
            status = records.ABORTED
        found_payload = 0
        if status == records.DCI:
            found_payload = int(pbch.extract(info[out["slot"]], tabs))
            # The model must give back the block when the known values agree with it
            applied = buf["mask"]
            if (payload ^ pcfg["kval"]) & applied == 0 and found_payload != payload:
                raise SystemExit(f"{self.name}: model extract gives {found_payload:08x} "
                                 f"for block {payload:08x}")
        self.add_pbch_record(job, status, found_payload, buf["mask"], out["metric"], cycles)
        return token

    def pbch_decoded_job(self, index, block, noise, desc, v, list_code=None):
        """A PBCH job whose core result is the model decoder's on the encoded block
        with Gaussian noise of the given standard deviation (soft-bit units)."""
        prng = self.prng
        pcfg = self.cfg[self.ctx]["pbch"]
        job = self.pbch_token_job(index, desc, v)
        if list_code is not None:
            job["list_code"] = list_code
        job["buf_sel"] = self.buf_sel
        self.buf_sel ^= 1
        noise_rng = np.random.default_rng(prng.randrange(1 << 30))
        sent = np.asarray(pbch.encode(block, pcfg["n_id"], pcfg["lmax"], job["v"]), dtype=int)
        soft = np.clip(np.rint((1 - 2 * sent) * 16 + noise_rng.normal(0, noise, sent.size)), -31, 31)
        out = pbch.decode([int(x) for x in soft], pcfg["n_id"], pcfg["lmax"], job["v"],
                          pcfg["mask"], pcfg["kval"], list_size=LIST_SIZES[job["list_code"]])
        tabs = out.tabs
        buf = tabs["pbch_buf"]
        report = dict(out.report)
        report["aborted"] = bool(report["aborted"])
        cycles = prng.randrange(1 << 16)
        buf_bits = Packer().add(buf["lmax"], 2).add(buf["mask"], 32).add(buf["known_pos"], 32)
        buf_bits.add(buf["known_bits"], 32).add(buf["chips"], PBCH_CHIPS)
        token = self.close_token(CLOSE_DECODE, 0, job)
        self.core_line(job, report, bool(report["early_term"]), cycles,
                       [int(x) for x in tabs["pi"]], buf_bits.value, prng)
        status = records.DCI if out.found else records.NO_DCI
        if self.aborted[self.ctx]:
            status = records.ABORTED
        self.add_pbch_record(job, status, out.payload, out.applied_mask, out.metric, cycles)
        return out

    def add_pbch_record(self, job, status, payload=0, mask=0, metric=0, cycles=0):
        cfg = self.cfg[self.ctx]
        # A block with incomplete soft bits is NOT_FOUND whatever was decoded,
        # its METRIC and PAYLOAD 0, its MASK and CYCLES kept
        flag = status in (records.DCI, records.NO_DCI) and incomplete(job, self.written[self.ctx])
        if flag:
            status, payload, metric = records.NO_DCI, 0, 0
        beats = records.pbch_record(cfg["slot"], cfg["gen"], job["job"], job["desc"], job["cce"],
                                    job["v"], cfg["pbch"]["lmax"], status, payload, mask, metric,
                                    cycles)
        if flag:
            beats[0] |= 1 << INCOMPLETE_BIT
        self.add_record(beats, status, is_pbch=True)
        self.slot["jobs"] += 1
        self.slot["pbch_jobs"] += 1

    def pbch_retire(self, index, status):
        job = self.pbch_token_job(index)
        token = self.close_token(CLOSE_RETIRE, status, job)
        if self.aborted[self.ctx]:
            status = records.ABORTED
        self.add_pbch_record(job, status)
        return token

    def retire_job(self, index, status):
        job = self.random_job(index)
        token = self.close_token(CLOSE_RETIRE, status, job)
        if self.aborted[self.ctx]:
            status = records.ABORTED
        cfg = self.cfg[self.ctx]
        self.add_record(records.job_record(cfg["slot"], cfg["gen"], RecordJob(job), status), status)
        self.slot["jobs"] += 1
        return token

    def summary(self):
        rng = self.rng
        slot = self.slot
        ctx = slot["ctx"]
        jobs = rng.choice((slot["jobs"], rng.randrange(41)))
        extra = {"ctx": ctx, "slot_seq": self.cfg[ctx]["slot"], "generation": self.cfg[ctx]["gen"],
                 "jobs": jobs, "skipped": rng.randrange(1 << 10), "beats": rng.randrange(1 << 16),
                 "short": rng.randrange(2)}
        dummy = self.random_job(0)
        token = self.close_token(CLOSE_SUMMARY, 0, dummy, extra)
        beats = records.summary_record(
            extra["slot_seq"], extra["generation"], jobs=jobs, dcis=slot["dci"],
            deadline=slot["deadline"], aborts=slot["aborts"], beats=extra["beats"],
            skipped=extra["skipped"], short=bool(extra["short"]), aborted=self.aborted[ctx],
            pbchs=slot["pbchs"])
        beats[1] |= slot["ucis"] << uci.UCIS_LOW
        beats[1] |= slot["screened"] << SCREENED_SUM_LOW
        self.add_record(beats)
        self.summaries += 1
        entry = slot["overrun"]
        if entry["pending"]:
            self.add_record(records.summary_record(
                entry["first_seq"], extra["generation"], beats=entry["beats"] + OVERRUN_LATE_BEATS,
                overrun=True,
                dropped=entry["count"]))
            self.summaries += 1
        self.aborted[ctx] = False
        self.ctx ^= 1

    # Screened jobs
    def verdict_line(self, job, reject, p, m, core_res, after_core=None):
        """A verdict of the job, given by the testbench once the table set of the
        job two decode tokens back is released (the job holds the other one), and
        once the core result after_core has been taken when that is given."""
        packer = Packer().add(job["ctx"], 1).add(job["job"], 6).add(int(reject), 1)
        packer.add(p, 16).add(m, 16).add(int(core_res), 1)
        assert packer.width == VERDICT_W
        need_releases = max(0, self.decodes - 2)
        after = -1 if after_core is None else after_core
        self.lines.append(f"V {need_releases} {after} {hexw(packer.value, VERDICT_W)}")
        index = self.verdicts
        self.verdicts += 1
        return index

    def screened_job(self, index, reject, core="cancel", order="free", kind="random", a=None,
                     cce=None, al=None, p=None, m=None, verdict_reject=None):
        """A DCI job with the screen on. core is "none" (the core never started it),
        "cancel" (the core's cancel token), "full" (a whole result, its kind as for
        decode_job) or "early_term". order places the verdict "before" the core
        result, "after" it is taken, or "free". A reject yields SCREENED unless the
        context is aborted. verdict_reject overrides the verdict's own flag (an
        aborted screen job passes)."""
        rng = self.rng
        job = self.random_job(index, a)
        job["screen"] = 1
        job["pbch"] = 0
        if cce is not None:
            job["cce"] = cce
        if al is not None:
            job["al"], job["e"] = al, SB_PER_CCE << al
        job["buf_sel"] = self.buf_sel
        self.buf_sel ^= 1
        p = rng.choice((0, rng.randrange(1 << 16), (1 << 16) - 1)) if p is None else p
        m = rng.choice((0, rng.randrange(1 << 16), (1 << 16) - 1)) if m is None else m
        reject = bool(reject)
        token = self.close_token(CLOSE_DECODE, 0, job)
        k, a = job["k"], job["a"]
        size = LIST_SIZES[job["list_code"]]
        cycles = rng.randrange(1 << 16)
        occupied, alive, metric, mask = [0] * LMAX, [0] * LMAX, [0] * LMAX, [0] * LMAX
        info = [[0] * k for _ in range(LMAX)]
        offset = 0
        aborted_core = core == "cancel" and self.aborted[self.ctx] and rng.random() < 0.5
        if core == "full":
            offset = rng.choice((0, rng.randrange(1 << 16), rng.randrange(1 << 24)))
            used = rng.randrange(1, size + 1)
            level = rng.randrange(1 << 12)
            for s in range(used):
                occupied[s] = 1
                alive[s] = int(kind == "dci" or (kind == "random" and rng.random() < 0.5))
                metric[s] = rng.choice((level, rng.randrange(1 << 12), 0, (1 << 12) - 1))
                mask[s] = rng.randrange(1, 256) if alive[s] else 0
                info[s] = [rng.randrange(2) for _ in range(k)]
        pi = [int(x) for x in construct.pi_table(k)] if rng.random() < 0.5 else rng.sample(range(k), k)
        report = {"aborted": aborted_core, "occupied": occupied, "alive": alive,
                  "metric": metric, "mask": mask, "info": info, "offset": offset}
        core_res = core != "none"
        # A job the core never started, or cancelled, was rejected whatever came after
        flag = reject if verdict_reject is None or core in ("none", "cancel") else verdict_reject
        if core_res:
            core_index = self.core_results
            if order == "after":
                verdict = self.verdict_line(job, flag, p, m, True, after_core=core_index)
                self.core_line(job, report, core == "early_term", cycles, pi,
                               self.prng.randrange(1 << PBCH_BUF_W), cancelled=int(core == "cancel"))
            else:
                # The verdict comes first when it must, else whenever the testbench gives it
                verdict = self.verdict_line(job, flag, p, m, True)
                self.core_line(job, report, core == "early_term", cycles, pi,
                               self.prng.randrange(1 << PBCH_BUF_W), cancelled=int(core == "cancel"),
                               need=verdict + 1 if order == "before" else 0)
        else:
            # Every later core result waits for the verdict of a job the core never started
            verdict = self.verdict_line(job, flag, p, m, False)
            self.core_need = verdict + 1

        cfg = self.cfg[self.ctx]
        if self.aborted[self.ctx] or report["aborted"]:
            status = records.ABORTED
            beats = records.job_record(cfg["slot"], cfg["gen"], RecordJob(job), status)
        elif flag:
            status = "SCREENED"
            beat0 = (records.TYPE_JOB << 60) | (records.NO_DCI << 58) | (1 << SCREENED_BIT)
            beat0 |= int(incomplete(job, self.written[self.ctx])) << INCOMPLETE_BIT
            beat0 |= (cfg["slot"] << 40) | (cfg["gen"] << 24) | (job["job"] << 18)
            beat0 |= (job["desc"] << 12) | (job["cce"] << 5) | (job["al"] << 2) | job["size_idx"]
            beat1 = (a << 56) | (records.NO_RNTI << 52) | (m << 36) | (p << 16)
            beats = [beat0, beat1]
        else:
            out = select_output(report, {"k": k, "a": a, "pi": pi}, cfg["rntis"])
            status = records.DCI if out["status"] == "DCI" else records.NO_DCI
            beats = records.job_record(cfg["slot"], cfg["gen"], RecordJob(job), status,
                                       out["rnti_index"], out["rnti"], out["metric"], cycles,
                                       None if out["payload"] is None else list(out["payload"]))
            if incomplete(job, self.written[self.ctx]):
                beats[0] |= 1 << INCOMPLETE_BIT
        self.add_record(beats, status)
        self.slot["jobs"] += 1
        return token

    def random_overrun(self):
        rng = self.rng
        if rng.random() < 0.3:
            return {"pending": 1, "first_seq": rng.randrange(1 << 16),
                    "count": rng.randrange(1, 1 << 16),
                    "beats": rng.randrange((1 << 16) - OVERRUN_LATE_BEATS)}
        return None

    def write(self, folder):
        with open(os.path.join(folder, f"{self.name}.scn"), "w") as out:
            out.write(f"W {CLOSE_W} {CORE_W} {CFG_W} {OVR_W} {PI_TABLE_W} {PBCH_BUF_W} "
                      f"{VERDICT_W}\n")
            out.write(f"N {len(self.beats)} {self.records} {self.dcis} {self.summaries} "
                      f"{self.core_results} {self.pbchs} {self.ucis} {self.decodes} "
                      f"{self.verdicts} {self.screened}\n")
            for line in self.lines:
                out.write(line + "\n")
            out.write("X\n")
        with open(os.path.join(folder, f"{self.name}.exp"), "w") as out:
            for last, beat in self.beats:
                out.write(f"{last} {beat:016x}\n")


def random_slot(scn, max_jobs=6, abort_rate=0.0, pbch_max=0):
    rng = scn.rng
    scn.open_slot(scn.random_overrun())
    decoded = rng.randrange(0, max_jobs + 1)
    retired = rng.randrange(0, 3)
    pbch_jobs = scn.prng.randrange(0, pbch_max + 1) if pbch_max else 0
    abort_at = None
    if pbch_max:
        if scn.prng.random() < abort_rate and decoded + retired + pbch_jobs > 1:
            abort_at = scn.prng.randrange(decoded + retired + pbch_jobs - 1)
    elif rng.random() < abort_rate and decoded + retired > 1:
        abort_at = rng.randrange(decoded + retired - 1)
    index = 0
    for _ in range(decoded):
        kind = rng.choice(("dci", "dci", "random", "no_dci", "early_term"))
        token = scn.decode_job(index, kind, aborted_core=rng.random() < 0.1)
        if abort_at == index:
            scn.schedule_abort(scn.ctx, token)
        index += 1
    # PBCH jobs follow the PDCCH jobs, and retired jobs come after every decoded one
    pbch_retired = pbch_jobs if retired else scn.prng.randrange(0, pbch_jobs + 1)
    for n in range(pbch_jobs - pbch_retired):
        kind = scn.prng.choice(("found", "found", "not_found"))
        token = scn.pbch_job(index, kind, aborted_core=scn.prng.random() < 0.1, desc=n)
        if abort_at == index:
            scn.schedule_abort(scn.ctx, token)
        index += 1
    for _ in range(retired):
        token = scn.retire_job(index, rng.choice((records.DEADLINE, records.ABORTED)))
        if abort_at == index:
            scn.schedule_abort(scn.ctx, token)
        index += 1
    for _ in range(pbch_retired):
        token = scn.pbch_retire(index, scn.prng.choice((records.DEADLINE, records.ABORTED)))
        if abort_at == index:
            scn.schedule_abort(scn.ctx, token)
        index += 1
    scn.summary()


def pbch_slot(scn, pcfg, kinds, payloads=None, dci_jobs=0):
    """A slot with some PDCCH jobs and then its PBCH jobs, one per entry of kinds."""
    scn.open_slot(pbch_cfg=pcfg)
    index = 0
    for _ in range(dci_jobs):
        scn.decode_job(index, "dci")
        index += 1
    for n, kind in enumerate(kinds):
        payload = payloads[n] if payloads else None
        if kind in ("deadline", "aborted"):
            scn.pbch_retire(index, records.DEADLINE if kind == "deadline" else records.ABORTED)
        else:
            scn.pbch_job(index, "not_found" if kind == "not_found" else "found", payload,
                         aborted_core=(kind == "core_aborted"), desc=n)
        index += 1
    scn.summary()


def block_with(rng, known_mask, known_val, vprime=None):
    """A random block that agrees with the known values, with a_25 a_26 set to v'."""
    payload = (rng.randrange(1 << PBCH_A) & ~known_mask) | (known_val & known_mask)
    if vprime is not None:
        payload = (payload & ~(3 << 25)) | ((vprime >> 1) << 25) | ((vprime & 1) << 26)
    return payload


def sfn_block(mib, sfn, half_frame, tail):
    """Payload bits from the MIB bits (a_0, a_7 to a_23), the SFN, the half-frame bit
    and a_29 to a_31."""
    payload = mib & ~(0x7E | (0xFF << 24))
    for b in range(6):
        payload |= ((sfn >> (9 - b)) & 1) << (1 + b)
    for b in range(4):
        payload |= ((sfn >> (3 - b)) & 1) << (24 + b)
    return payload | (half_frame << HALF_FRAME) | (tail << 29)


def pbch_scenarios(rng, out):
    # Every L_max, with and without v' known, each v', found and not
    scn = Scenario(rng, "pbch")
    prng = scn.prng
    masks = {
        "none": 0,
        "sfn_hrf": SFN_HRF_MASK,
        "no_a25": SFN_HRF_MASK & ~(1 << 25),
        "no_a26": SFN_HRF_MASK & ~(1 << 26),
        "unscrambled_only": (1 << 25) | (1 << 28) | (7 << 29),
        "all": (1 << PBCH_A) - 1,
        "random": prng.randrange(1 << PBCH_A),
    }
    for lmax in LMAX_CODES:
        for name, mask in masks.items():
            kval = prng.randrange(1 << PBCH_A)
            pcfg = {"n_id": prng.choice((0, 1007, prng.randrange(1008))), "lmax": lmax,
                    "mask": mask, "kval": kval}
            payloads = [block_with(prng, mask, kval, v) for v in range(4)]
            pbch_slot(scn, pcfg, ("found",) * 4, payloads, dci_jobs=prng.randrange(3))
        pcfg = {"n_id": prng.randrange(1008), "lmax": lmax, "mask": SFN_HRF_MASK,
                "kval": prng.randrange(1 << PBCH_A)}
        pbch_slot(scn, pcfg, ("not_found", "core_aborted", "deadline", "aborted"), dci_jobs=1)

    # A known value that contradicts the block: the result is read from the known value
    pcfg = {"n_id": 77, "lmax": 1, "mask": SFN_HRF_MASK, "kval": 0}
    pbch_slot(scn, pcfg, ("found", "found"), [(1 << 24) | (1 << 3), 1 << 25])

    # Known bits whose chips are 1: N_ID 2, L_max 8, SFN 8, every SFN bit and the
    # half-frame bit known (SFN bit 3 at CRC-input position 10, chip c(8) = 1)
    for half_frame in (0, 1):
        block = sfn_block(prng.randrange(1 << PBCH_A), 8, half_frame, prng.randrange(8))
        pcfg = {"n_id": 2, "lmax": 1, "mask": SFN_HRF_MASK, "kval": block}
        pbch_slot(scn, pcfg, ("found",) * 4, [block] * 4)
    scn.write(out)

    # Abort taking effect at every position of a slot that ends in PBCH jobs
    scn = Scenario(rng, "pbch_abort")
    for position in range(7):
        scn.open_slot()
        for index in range(6):
            if index < 2:
                token = scn.decode_job(index, "dci", scn.prng.choice(SIZES))
            elif index < 5:
                token = scn.pbch_job(index, "found", desc=index - 2)
            else:
                token = scn.pbch_retire(index, records.DEADLINE)
            if index == position:
                scn.schedule_abort(scn.ctx, token)
        scn.summary()
    scn.write(out)

    # Random traffic with PBCH jobs at the end of most slots
    scn = Scenario(rng, "pbch_random")
    for _ in range(30):
        random_slot(scn, abort_rate=0.3, pbch_max=4)
    scn.write(out)

    # Blocks through the model's encoder, channel and decoder, the core result
    # being the model decoder's own
    scn = Scenario(rng, "pbch_decoded")
    prng = scn.prng
    cases = [
        # N_ID, L_max, mask, SFN, noise: the review's chips-of-1 case first
        (2, 1, SFN_HRF_MASK, 8, 2.0),
        (2, 1, 0, 8, 2.0),
        (prng.randrange(1008), 0, SFN_HRF_MASK & ~(1 << 26), prng.randrange(1024), 4.0),
        (prng.randrange(1008), 2, SFN_HRF_MASK | (7 << 29), prng.randrange(1024), 4.0),
        (1007, 2, 0, prng.randrange(1024), 6.0),
        (0, 1, (1 << PBCH_A) - 1, prng.randrange(1024), 8.0),
    ]
    for n_id, lmax, mask, sfn, noise in cases:
        blocks = [sfn_block(prng.randrange(1 << PBCH_A), (sfn & ~6) | (vp << 1), prng.randrange(2),
                            prng.randrange(8)) for vp in range(4)]
        if mask & (1 << 25) and mask & (1 << 26):
            blocks = [sfn_block(prng.randrange(1 << PBCH_A), sfn, 0, prng.randrange(8))] * 4
        scn.open_slot(pbch_cfg={"n_id": n_id, "lmax": lmax, "mask": mask, "kval": blocks[0]})
        for n, block in enumerate(blocks):
            decoded = scn.pbch_decoded_job(n, block, noise, n, prng.randrange(8))
            agree = (block ^ blocks[0]) & decoded.applied_mask == 0
            if agree and decoded.found and decoded.payload != block:
                raise SystemExit(f"pbch_decoded: model decodes {decoded.payload:08x} "
                                 f"for {block:08x}")
        scn.summary()
    # Noise only, the block should not be found
    scn.open_slot(pbch_cfg={"n_id": 5, "lmax": 1, "mask": 0, "kval": 0})
    for n in range(2):
        scn.pbch_decoded_job(n, 0, 400.0, n, n)
    scn.summary()
    scn.write(out)

    # Latency of one found PBCH block with nothing known, the longest restore
    scn = Scenario(rng, "pbch_latency")
    scn.open_slot(pbch_cfg={"n_id": 1007, "lmax": 2, "mask": 0, "kval": 0})
    scn.pbch_job(0, "found")
    scn.summary()
    scn.write(out)


def screened_slot(scn, rng, jobs, abort_rate=0.0, pbch=True):
    """A slot of random screened jobs, some unscreened DCI and PBCH jobs among
    them, and retired jobs at the end."""
    scn.open_slot(scn.random_overrun(), written=rng.choice(
        (MAX_BEATS, MAX_BEATS, rng.randrange(MAX_BEATS + 1))))
    abort_at = rng.randrange(jobs) if jobs and rng.random() < abort_rate else None
    index = 0
    for _ in range(jobs):
        pick = rng.random()
        if pick < 0.15:
            token = scn.decode_job(index, rng.choice(("dci", "random", "no_dci")))
        elif pick < 0.2 and pbch:
            token = scn.pbch_job(index, "found", desc=scn.prng.randrange(4))
        else:
            reject = rng.random() < 0.6
            core = rng.choice(("none", "cancel", "full", "early_term") if reject else
                              ("full", "full", "early_term"))
            order = rng.choice(("free", "before", "after")) if core != "none" else "free"
            token = scn.screened_job(index, reject, core, order,
                                     kind=rng.choice(("dci", "random", "no_dci")),
                                     verdict_reject=False if scn.aborted[scn.ctx] else None)
        if abort_at == index:
            scn.schedule_abort(scn.ctx, token)
        index += 1
    for _ in range(rng.randrange(3)):
        scn.retire_job(index, rng.choice((records.DEADLINE, records.ABORTED)))
        index += 1
    scn.summary()


def screen_scenarios(out):
    """Screened jobs. They draw from their own stream."""
    rng = random.Random(47)

    # Every kind once: reject without a core result, with the cancel token, with
    # a whole result that found a DCI and with an early-terminated one, pass with
    # a DCI and without, the verdict before and after the core result, M and P
    # at their limits, and the summary's counts
    scn = Scenario(rng, "screen")
    scn.open_slot()
    scn.screened_job(0, True, "none", p=0xFFFF, m=0xFFFF)
    scn.screened_job(1, True, "cancel", "before", p=1, m=0x8000)
    scn.screened_job(2, True, "cancel", "after", p=0x8000, m=1)
    scn.screened_job(3, True, "full", "after", kind="dci", a=140)
    scn.screened_job(4, True, "full", "before", kind="dci", a=64)
    scn.screened_job(5, True, "early_term", "after")
    scn.screened_job(6, False, "full", "before", kind="dci", a=140)
    scn.screened_job(7, False, "full", "after", kind="dci", a=40)
    scn.screened_job(8, False, "full", "free", kind="no_dci")
    scn.screened_job(9, False, "early_term", "after")
    scn.decode_job(10, "dci", 65)
    scn.pbch_job(11, "found", desc=0)
    scn.retire_job(12, records.DEADLINE)
    scn.summary()
    # Jobs the core never started, between started ones and at the slot's ends
    scn.open_slot()
    scn.screened_job(0, True, "none")
    scn.screened_job(1, True, "none")
    scn.decode_job(2, "dci", 40)
    scn.screened_job(3, True, "none")
    scn.screened_job(4, False, "full", "after", kind="dci")
    scn.screened_job(5, True, "none")
    scn.summary()
    scn.open_slot()
    scn.screened_job(0, True, "none")
    scn.summary()
    # INCOMPLETE on a SCREENED record as on NO_DCI, with and without a core result
    scn.open_slot(written=500)
    scn.screened_job(0, True, "none", cce=36, al=0)
    scn.screened_job(1, True, "cancel", "after", cce=36, al=1)
    scn.screened_job(2, True, "none", cce=32, al=2)
    scn.screened_job(3, False, "full", "before", kind="dci", cce=36, al=1)
    scn.summary()
    scn.write(out)

    # Abort taking effect at each position of a slot of screened jobs: every
    # record from there on is ABORTED whatever the verdict
    scn = Scenario(rng, "screen_abort")
    kinds = [(True, "none"), (True, "cancel"), (False, "full"), (True, "full"), (True, "none"),
             (False, "early_term")]
    for position in range(len(kinds)):
        scn.open_slot()
        for index, (reject, core) in enumerate(kinds):
            aborted = scn.aborted[scn.ctx]
            order = "free" if core == "none" else rng.choice(("before", "after"))
            token = scn.screened_job(index, reject, core, order, kind="dci",
                                     verdict_reject=False if aborted and core != "none" else None)
            if index == position:
                scn.schedule_abort(scn.ctx, token)
        scn.summary()
    # The core's result of a cancelled job that saw the abort as well
    scn.open_slot()
    token = scn.decode_job(0, "dci", 40)
    scn.schedule_abort(scn.ctx, token)
    scn.screened_job(1, True, "cancel", "before")
    scn.screened_job(2, True, "cancel", "after")
    scn.summary()
    scn.write(out)

    # Random traffic of screened jobs
    scn = Scenario(rng, "screen_random")
    for _ in range(40):
        screened_slot(scn, rng, rng.randrange(9), abort_rate=0.25)
    scn.write(out)

    # The base-station build, no PBCH jobs among them
    scn = Scenario(rng, "screen_random_base")
    for _ in range(20):
        screened_slot(scn, rng, rng.randrange(9), abort_rate=0.25, pbch=False)
    scn.write(out)


def incomplete_scenarios(out):
    """Jobs whose last soft bit lies past the slot's written length. Lengths and
    positions are chosen here and do not draw from the other scenarios' streams."""
    rng = random.Random(41)
    scn = Scenario(rng, "incomplete")
    pcfg = {"n_id": 321, "lmax": 1, "mask": 0, "kval": 0}
    block_cce = 40
    first = SB_PER_CCE * block_cce // SB_PER_BEAT
    last = last_beat(block_cce, 3)
    # PBCH block at CCE 40 (beats 540 to 647): complete, packet ended before the
    # block, inside it, with the block's last beat, one beat before it, no packet
    for written in (MAX_BEATS, first, 300, (first + last) // 2, last + 1, last, 0):
        scn.open_slot(pbch_cfg=pcfg, written=written)
        for n in range(2):
            scn.pbch_job(n, "found", cce=block_cce, desc=n)
        scn.pbch_job(2, "not_found", cce=block_cce, desc=2)
        scn.pbch_job(3, "found", cce=block_cce - 40 + 8 * 11, desc=3)
        scn.summary()
    # The example of the specification: TLAST with beat 499
    scn.open_slot(pbch_cfg=pcfg, written=500)
    scn.decode_job(0, "dci", 40, cce=32, al=2)
    scn.decode_job(1, "dci", 40, cce=36, al=0)
    scn.decode_job(2, "dci", 40, cce=36, al=1)
    scn.decode_job(3, "no_dci", 40, cce=36, al=1)
    scn.decode_job(4, "dci", 140, cce=80, al=4)
    scn.pbch_job(5, "found", cce=28, desc=0)
    scn.pbch_job(6, "found", cce=30, desc=1)
    scn.summary()
    # DEADLINE, ABORTED and aborted core results in a short slot carry no INCOMPLETE
    scn.open_slot(pbch_cfg=pcfg, written=100)
    scn.decode_job(0, "dci", 64, cce=50, al=2)
    scn.decode_job(1, "dci", 64, cce=50, al=2, aborted_core=True)
    scn.pbch_job(2, "found", cce=60, desc=0, aborted_core=True)
    scn.retire_job(3, records.DEADLINE)
    scn.retire_job(4, records.ABORTED)
    scn.pbch_retire(5, records.DEADLINE)
    scn.pbch_retire(6, records.ABORTED)
    scn.summary()
    # Abort of the context after the first record: the rest are ABORTED, INCOMPLETE 0
    scn.open_slot(pbch_cfg=pcfg, written=0)
    token = scn.decode_job(0, "dci", 40, cce=10, al=3)
    scn.schedule_abort(scn.ctx, token)
    scn.decode_job(1, "dci", 40, cce=12, al=3)
    scn.pbch_job(2, "found", cce=20, desc=0)
    scn.summary()
    scn.write(out)

    # Random lengths, random positions and backpressure
    scn = Scenario(rng, "incomplete_random")
    for _ in range(24):
        scn.open_slot(scn.random_overrun(), written=rng.choice(
            (0, MAX_BEATS, rng.randrange(MAX_BEATS + 1), rng.randrange(MAX_BEATS + 1))))
        index = 0
        for _ in range(rng.randrange(6)):
            al = rng.randrange(5)
            scn.decode_job(index, rng.choice(("dci", "dci", "random", "no_dci")),
                           cce=rng.randrange(97 - (1 << al)), al=al,
                           aborted_core=rng.random() < 0.1)
            index += 1
        for n in range(rng.randrange(5)):
            scn.pbch_job(index, rng.choice(("found", "found", "not_found")), desc=n,
                         cce=rng.randrange(89), aborted_core=rng.random() < 0.1)
            index += 1
        for _ in range(rng.randrange(3)):
            scn.retire_job(index, rng.choice((records.DEADLINE, records.ABORTED)))
            index += 1
        scn.summary()
    scn.write(out)


def hyps(rng):
    return rng.randrange(1, 1 << 8)


def wide_scenarios(out):
    """Core results of 16 slots. They draw from their own stream."""
    rng = random.Random(43)
    scn = Scenario(rng, "wide")

    # Winner in each slot of the upper half, with a dead path of the same metric
    # in every slot below it and a live one of the same metric above it
    scn.open_slot()
    for index, winner in enumerate(range(HALF, LMAX)):
        best = rng.randrange(1 << 12)
        paths = {s: (0, best, rng.randrange(1 << 8)) for s in range(winner)}
        paths[winner] = (1, best, hyps(rng))
        for s in range(winner + 1, LMAX):
            paths[s] = (1, rng.choice((best, min(best + 1, (1 << 12) - 1))), hyps(rng))
        scn.decode_job(index, "dci", rng.choice(SIZES), paths=paths, winner=winner)
    scn.summary()

    # Ties across the halves. Each case gives the live slots and their metrics,
    # then the model picks.
    ties = [
        ({3: 100, 11: 100}, 3),
        ({0: 4095, 15: 4095}, 0),
        ({7: 0, 8: 0}, 7),
        ({8: 5, 15: 5, 9: 6}, 8),
        ({1: 7, 9: 7, 12: 7, 14: 6}, 14),
        ({s: 2000 for s in range(LMAX)}, 0),
        ({s: 2000 for s in range(1, LMAX)}, 1),
        ({s: 2000 for s in range(HALF, LMAX)}, HALF),
        ({6: 1000, 14: 999}, 14),
        ({6: 999, 14: 1000}, 6),
    ]
    for group in range(0, len(ties), 5):
        scn.open_slot(scn.random_overrun())
        for index, (live, winner) in enumerate(ties[group:group + 5]):
            paths = {s: (int(s in live), live.get(s, rng.randrange(1 << 12)),
                         hyps(rng) if s in live else 0) for s in range(LMAX)}
            # A dead path below every winner, with a smaller metric
            paths[0] = paths[0] if 0 in live else (0, 0, hyps(rng))
            scn.decode_job(index, "dci", rng.choice(SIZES), paths=paths, winner=winner)
        scn.summary()

    # Only the upper half alive, the lower half better but dead, or unoccupied with
    # its alive flags set
    scn.open_slot()
    for index in range(4):
        paths = {s: (0, rng.randrange(64), hyps(rng)) for s in range(HALF)}
        for s in range(HALF, LMAX):
            paths[s] = (int(rng.random() < 0.6), 64 + rng.randrange(1 << 11), hyps(rng))
        if index % 2:
            for s in range(HALF):
                paths.pop(s)
        scn.decode_job(index, "dci", rng.choice(SIZES), paths=paths)
    # Every slot dead
    scn.decode_job(4, "dci", 140, paths={s: (0, rng.randrange(1 << 12), 0) for s in range(LMAX)})
    scn.summary()

    # Random results over 16 slots
    for _ in range(8):
        scn.open_slot(scn.random_overrun())
        for index in range(rng.randrange(1, 7)):
            paths = {}
            level = rng.randrange(1 << 12)
            for s in range(LMAX):
                if rng.random() < 0.8:
                    live = int(rng.random() < 0.5)
                    paths[s] = (live, rng.choice((level, rng.randrange(1 << 12), 0, (1 << 12) - 1)),
                                hyps(rng) if live else rng.randrange(1 << 8))
            scn.decode_job(index, "dci", rng.choice(SIZES), paths=paths)
        scn.summary()
    scn.write(out)

    # PBCH at L = 16, the winner in every slot of the upper half and in slot 0
    scn = Scenario(rng, "pbch16")
    winners = list(range(HALF, LMAX)) + [0, HALF - 1]
    for lmax in LMAX_CODES:
        for group in range(0, len(winners), 4):
            pcfg = {"n_id": rng.randrange(1008), "lmax": lmax,
                    "mask": rng.choice((0, SFN_HRF_MASK, rng.randrange(1 << PBCH_A))),
                    "kval": rng.randrange(1 << PBCH_A)}
            scn.open_slot(pbch_cfg=pcfg)
            scn.decode_job(0, "dci", 40, paths={rng.randrange(LMAX): (1, 0, hyps(rng))})
            for n, winner in enumerate(winners[group:group + 4]):
                scn.pbch_job(1 + n, "found", desc=n, winner=winner)
            scn.summary()
    scn.open_slot()
    for n in range(4):
        scn.pbch_job(n, "not_found", desc=n, winner=HALF + n)
    scn.summary()
    # Blocks through the model decoder at L = 16
    for n_id, lmax, mask, noise in ((2, 1, SFN_HRF_MASK, 2.0), (1007, 2, 0, 6.0)):
        block = sfn_block(rng.randrange(1 << PBCH_A), rng.randrange(1024), 0, rng.randrange(8))
        scn.open_slot(pbch_cfg={"n_id": n_id, "lmax": lmax, "mask": mask, "kval": block})
        for n in range(2):
            scn.pbch_decoded_job(n, block, noise, n, 2 * n, list_code=LIST_CODES[LMAX])
        scn.summary()
    scn.write(out)

    # Latency of a DCI record at A = 140 and of a PBCH record, winners in slot 15
    scn = Scenario(rng, "latency16")
    scn.open_slot()
    scn.decode_job(0, "dci", 140, paths={s: (1, 10 + (LMAX - 1 - s), hyps(rng)) for s in range(LMAX)},
                   winner=LMAX - 1)
    scn.summary()
    scn.write(out)
    scn = Scenario(rng, "pbch_latency16")
    scn.open_slot(pbch_cfg={"n_id": 1007, "lmax": 2, "mask": 0, "kval": 0})
    scn.pbch_job(0, "found", winner=LMAX - 1)
    scn.summary()
    scn.write(out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if decoder.LMAX < LMAX:
        raise SystemExit(f"the model's result selection covers {decoder.LMAX} path slots, "
                         f"these tests need {LMAX}")
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)

    # Every record kind, sink always ready
    scn = Scenario(rng, "packing")
    scn.open_slot()
    for index, a in enumerate(SIZES):
        scn.decode_job(index, "dci", a)
    scn.decode_job(5, "no_dci")
    scn.decode_job(6, "early_term")
    scn.decode_job(7, "dci", aborted_core=True)
    scn.retire_job(8, records.DEADLINE)
    scn.retire_job(9, records.ABORTED)
    scn.summary()
    scn.open_slot({"pending": 1, "first_seq": 0x1234, "count": 3, "beats": 777})
    scn.decode_job(0, "dci", 40)
    scn.summary()
    scn.open_slot()
    scn.summary()
    scn.write(args.out)

    # Payload placement for each size
    scn = Scenario(rng, "payload")
    for _ in range(6):
        scn.open_slot()
        for index, a in enumerate(SIZES * 2):
            scn.decode_job(index, "dci", a)
        scn.summary()
    scn.write(args.out)

    # Abort taking effect at the edge that takes a record, at every position of a slot
    scn = Scenario(rng, "abort")
    for position in range(7):
        scn.open_slot()
        for index in range(6):
            if index < 4:
                token = scn.decode_job(index, "dci", rng.choice(SIZES))
            else:
                token = scn.retire_job(index, records.DEADLINE)
            if index == position:
                scn.schedule_abort(scn.ctx, token)
        scn.summary()
    scn.write(args.out)

    # Long random traffic
    scn = Scenario(rng, "random")
    for _ in range(40):
        random_slot(scn, abort_rate=0.3)
    scn.write(args.out)

    # Full FIFO: many short records behind long ones
    scn = Scenario(rng, "burst")
    for _ in range(4):
        scn.open_slot(scn.random_overrun())
        for index in range(30):
            if index < 10:
                scn.decode_job(index, "dci", 140)
            else:
                scn.retire_job(index, records.DEADLINE)
        scn.summary()
    scn.write(args.out)

    # Latency of one DCI record at A = 140
    scn = Scenario(rng, "latency")
    scn.open_slot()
    scn.decode_job(0, "dci", 140)
    scn.summary()
    scn.write(args.out)

    pbch_scenarios(rng, args.out)
    screen_scenarios(args.out)
    incomplete_scenarios(args.out)
    wide_scenarios(args.out)
    uci.scenarios(Scenario, args.out)


if __name__ == "__main__":
    main()
