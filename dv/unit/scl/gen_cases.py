#!/usr/bin/env python3
"""Write the SCL core unit-test cases, with expected reports from the reference model.

Usage: gen_cases.py BUILD_FOLDER
"""

import hashlib
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

try:
    from cmrmodel import channel, construct, cycles, decoder, encode, pbch, rate_recovery
except ImportError as error:
    sys.exit(f"gen_cases.py: reference model cmrmodel not importable ({error})")
from cmrmodel import tracker
from cmrmodel.tables import nrCRCEncode, reliability, subblock_indices

SLOTS = 16
NUM_RNTI = 8
NMAX = 512
LIST_CODE = {2: 1, 4: 2, 8: 3, 16: 4}
RNTIS = [0x4601, 0xFFFF, 0x1234, 0xBEEF, 0x0001, 0x8000, 0x5A5A, 0xC3C3]
# 0x4601 and the same value with one bit inverted (bits 7, 11, 13, 14, 15)
TIE_RNTIS = [0x4601, 0x4681, 0x4E01, 0x6601, 0x0601, 0xC601, 0x1234, 0xBEEF]

# Core cycle budgets for N = 512 by list size and K, early termination off
BUDGET = {8: {64: 650, 164: 800}, 16: {64: 1000, 164: 1400}}
PBCH_BUDGET = {8: 650, 16: 1000}

# Known payload bits: the ten SFN bits and the half-frame bit
PBCH_SFN_HALF_FRAME = sum(1 << i for i in pbch.SFN_BITS + (pbch.HALF_FRAME,))

REFERENCE = Path(__file__).resolve().with_name("release_1_1_cycles.txt")


def job_digest(lines):
    """Digest of a case's inputs, as release_cycles.py takes it."""
    return hashlib.sha1("\n".join(lines).encode()).hexdigest()[:16]


def reference_cycles():
    """Release 1.1 cycle counts: ({digest: cycles}, {(case file, index): digest})."""
    if not REFERENCE.is_file():
        sys.exit(f"gen_cases.py: no release 1.1 cycle table {REFERENCE}")
    by_digest = {}
    by_case = {}
    for line in REFERENCE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split()
        if len(words) != 12:
            sys.exit(f"gen_cases.py: unparsed line of the cycle table: {line}")
        case_file, index, cycles, digest = words[1], int(words[2]), int(words[10]), words[11]
        if by_digest.setdefault(digest, cycles) != cycles:
            sys.exit(f"gen_cases.py: cycle table gives job {digest} two counts")
        if by_case.setdefault((case_file, index), digest) != digest:
            sys.exit(f"gen_cases.py: cycle table gives {case_file} case {index} two jobs")
    return by_digest, by_case


def padded(values, fill=0):
    values = list(values)
    if len(values) > SLOTS:
        sys.exit(f"gen_cases.py: model report of {len(values)} slots")
    return values + [fill] * (SLOTS - len(values))


def report_lines(report, k):
    occupied = sum(int(v) << s for s, v in enumerate(report["occupied"]))
    lines = [f"exp {report['aborted']} {report['early_term']} {report['offset']} {occupied}",
             f"slots {SLOTS}"]
    alive = padded(report["alive"])
    mask = padded(report["mask"])
    metric = padded(report["metric"])
    info = padded(report["info"], [0] * k)
    for s in range(SLOTS):
        lines.append(f"slot {alive[s]} {mask[s]} {metric[s]} {decoder.info_word(info[s]):x}")
    return lines


def aborted_report(k):
    return {"aborted": 1, "early_term": 0, "offset": 0, "occupied": [0] * SLOTS,
            "alive": [0] * SLOTS, "mask": [0] * SLOTS, "metric": [0] * SLOTS,
            "info": [[0] * k] * SLOTS}


def job_channel(gen, a, al, rnti, snr_db, noise_only, c_init, tie_rnti=None, e=None, soft=None):
    """Channel LLR buffer of one job through the model's own rate recovery.

    With tie_rnti, the soft bits are erased wherever the codeword differs from
    that of the same payload under tie_rnti, so that both codewords tie, on a
    noisy channel too. e replaces 108 AL, and soft names received soft bits
    that replace the channel: "zero", or "saturated", the codeword at magnitude
    31 with a sixth of its soft bits inverted.
    """
    e = 108 * al if e is None else e
    code = construct.construct(a, e)
    payload = None
    if soft == "zero":
        llr = np.zeros(e)
    elif soft == "saturated":
        payload = gen.integers(0, 2, a)
        sent = np.asarray(encode.job_bits(payload, rnti, e, c_init))
        llr = np.where(sent == 1, -31.0, 31.0) / channel.SOFT_SCALE
        inverted = gen.choice(e, e // 6, replace=False)
        llr[inverted] = -llr[inverted]
    elif noise_only:
        llr = gen.normal(0.0, 1.0, e) * 4.0
    else:
        payload = gen.integers(0, 2, a)
        bits = encode.job_bits(payload, rnti, e, c_init)
        if tie_rnti is not None:
            other = encode.job_bits(payload, tie_rnti, e, c_init)
            bits = np.asarray(bits)
            if snr_db is None:
                llr = np.where(bits == 1, -8.0, 8.0)
            else:
                llr = channel.qpsk_awgn_llr(bits, snr_db, gen)
            llr = np.where(bits == np.asarray(other), llr, 0.0)
        elif snr_db is None:
            llr = np.where(np.asarray(bits) == 1, -8.0, 8.0)
        else:
            llr = channel.qpsk_awgn_llr(bits, snr_db, gen)
    soft = channel.quantize(llr)
    buffer = rate_recovery.recover(soft, c_init, code["k"], e, code["n"])
    return code, buffer, payload


def dci_job(gen, spec):
    """Draw one PDCCH job: its tables and channel buffer."""
    rntis = list(spec.get("rntis", RNTIS))
    tie_index = spec.get("tie_index")
    rnti_index = spec.get("rnti_index", 0)
    c_init = int(gen.integers(0, 1 << 31))
    code, buffer, payload = job_channel(gen, spec["a"], spec.get("al", 0), rntis[rnti_index],
                                        spec.get("snr"), spec.get("noise_only", False), c_init,
                                        None if tie_index is None else rntis[tie_index],
                                        spec.get("e"), spec.get("soft"))
    buffer = np.array(buffer, dtype=np.int64)
    if spec.get("minus128"):
        # the buffer may hold -128, which the core reads as -127
        pick = np.flatnonzero(buffer[: code["n"]] == -127)
        buffer[pick[: len(pick) // 2]] = -128
    return {"pbch": False, "spec": spec, "code": code, "buffer": buffer, "rntis": rntis,
            "payload": payload}


def dci_case(job, **override):
    """One case of a drawn PDCCH job, at the spec's list size unless overridden."""
    spec = dict(job["spec"], **override)
    code = dict(job["code"], crc_init=int(job["code"]["crc_init"]) ^ spec.get("crc_init_xor", 0))
    buffer = job["buffer"]
    rntis = job["rntis"]
    list_size = spec.get("list_size", 8)
    et_en = spec.get("et_en", 0)
    rnti_mask = spec.get("rnti_mask", 0x0F)
    abort_after = spec.get("abort_after", -1)
    model_channel = np.maximum(buffer, -127)
    trace = spec.get("trace")
    if abort_after >= 0:
        report = aborted_report(code["k"])
    else:
        report = decoder.decode(model_channel, code, rnti_mask, rntis, list_size, et_en, trace)
    budget = BUDGET.get(list_size, {}).get(code["k"], 0) if code["n"] == 512 and not et_en else 0
    head = [
        f"case {code['n_log']} {spec['a']} {code['k']} {LIST_CODE[list_size]} {et_en} {rnti_mask} "
        f"{abort_after} {budget if spec.get('budget') else 0} 0 {code['k']}",
        "rnti " + " ".join(str(r) for r in rntis),
        "llr " + " ".join(str(int(v)) for v in buffer[: code["n"]]),
        "flip " + " ".join(["0"] * (NMAX // 32)),
        f"nodes {len(code['nodes'])}",
    ]
    for kind, size_log, start, k0 in code["nodes"]:
        head.append(f"{kind} {size_log} {start} {k0}")
    head.append(f"crc_init {int(code['crc_init'])}")
    for k in range(code["k"]):
        head.append(f"tab {int(code['pi'][k])} {int(code['crc_col'][k])}")
    return {"head": head, "report": report_lines(report, code["k"]), "model": report,
            "code": code, "rntis": rntis, "list_size": list_size, "et_en": et_en,
            "abort_after": abort_after}


def sfn_payload_bits(sfn):
    """Payload bits of a 10-bit SFN: a_1 to a_6 its six MSBs, a_24 to a_27 its four LSBs."""
    bits = sum(((sfn >> (10 - i)) & 1) << i for i in range(1, 7))
    return bits | sum(((sfn >> (27 - i)) & 1) << i for i in range(24, 28))


def pbch_job(gen, spec):
    """Draw one PBCH job: cell, payload and the soft bits as received.

    The RNTI registers hold nonzero values, which a PBCH job must ignore.
    """
    job = {"pbch": True, "spec": spec}
    job["n_id"] = spec.get("n_id", int(gen.integers(0, pbch.N_ID_MAX + 1)))
    job["lmax"] = spec.get("lmax", int(gen.integers(0, 3)))
    job["v"] = spec.get("v", int(gen.integers(0, 8)))
    job["payload"] = spec.get("payload", int(gen.integers(0, 1 << 32)))
    snr = spec.get("snr")
    if spec.get("noise_only"):
        llr = gen.normal(0.0, 1.0, pbch.E) * 4.0
    else:
        bits = pbch.encode(job["payload"], job["n_id"], job["lmax"], job["v"])
        if snr is None:
            llr = np.where(np.asarray(bits) == 1, -8.0, 8.0)
        else:
            llr = channel.qpsk_awgn_llr(bits, snr, gen)
    job["soft"] = channel.quantize(llr)
    return job


def pbch_case(job, **override):
    """One case of a drawn PBCH job: flip pattern and tables from the model."""
    spec = dict(job["spec"], **override)
    payload = job["payload"]
    mask = spec.get("mask", 0)
    kval = (payload ^ spec.get("wrong", 0)) & mask
    list_size = spec.get("list_size", 8)
    et_en = spec.get("et_en", 0)
    result = pbch.decode(job["soft"], job["n_id"], job["lmax"], job["v"], mask, kval, list_size,
                         et_en)
    tabs = result.tabs
    if spec.get("need_one_chips"):
        buf = tabs["pbch_buf"]
        chip_ones = [m for m in range(pbch.A) if (buf["known_pos"] >> m) & 1
                     and ((buf["known_bits"] >> m) & 1) != ((kval >> pbch.G_INVERSE[m]) & 1)]
        if not chip_ones or buf["known_bits"] == 0:
            sys.exit("gen_cases.py: PBCH case lacks a known bit under a chip of 1")
    if spec.get("must_find") and not (result.found and result.payload == payload):
        sys.exit(f"gen_cases.py: model misses a clean PBCH payload {payload:08x} "
                 f"at L = {list_size}")
    report = result.report
    buffer = np.array(result.channel, dtype=np.int64)
    if spec.get("minus128"):
        # Rate recovery gives at most 62 here, so -128 is planted at flipped and
        # unflipped positions alike, and the model decodes the buffer as the
        # core reads it (-127, then the flip)
        flips = np.array(tabs["flip"])
        pick = np.concatenate([np.flatnonzero(flips == 1)[::40], np.flatnonzero(flips == 0)[::40]])
        buffer[pick] = -128
        model_channel = np.maximum(buffer, -127)
        report = decoder.decode(np.where(flips == 1, -model_channel, model_channel), tabs, 0x01,
                                [0] * NUM_RNTI, list_size, et_en)
    flip = sum(int(b) << x for x, b in enumerate(tabs["flip"]))
    budget = PBCH_BUDGET[list_size] if spec.get("budget") else 0
    head = [
        f"case {pbch.N_LOG} {pbch.A} {pbch.K} {LIST_CODE[list_size]} {et_en} 1 -1 {budget} 1 "
        f"{tabs['k']}",
        "rnti " + " ".join(str(r) for r in RNTIS),
        "llr " + " ".join(str(int(value)) for value in buffer),
        "flip " + " ".join(f"{(flip >> (32 * w)) & 0xFFFFFFFF:x}" for w in range(NMAX // 32)),
        f"nodes {len(tabs['nodes'])}",
    ]
    for kind, size_log, start, k0 in tabs["nodes"]:
        head.append(f"{kind} {size_log} {start} {k0}")
    head.append(f"crc_init {int(tabs['crc_init'])}")
    for k in range(tabs["k"]):
        head.append(f"tab {int(tabs['pi'][k])} {int(tabs['crc_col'][k])}")
    return {"head": head, "report": report_lines(report, tabs["k"]), "model": report,
            "code": tabs, "list_size": list_size, "et_en": et_en, "abort_after": -1,
            "result": result}


def draw(gen, spec):
    return pbch_job(gen, spec) if spec.get("pbch") else dci_job(gen, spec)


def case_of(job, **override):
    return pbch_case(job, **override) if job["pbch"] else dci_case(job, **override)


def pbch_suite():
    """PBCH test name -> list of case specs."""
    tests = {}
    sfn = PBCH_SFN_HALF_FRAME
    tests["pbch_plain"] = [dict(lmax=lmax, list_size=8, snr=snr, must_find=snr is None)
                           for lmax, snr in [(0, None), (1, None), (2, None), (1, -6.0),
                                             (2, -8.0), (0, -10.0)]]
    tests["pbch_sfn"] = [dict(lmax=lmax, mask=sfn, list_size=ls, snr=snr,
                              must_find=snr is None)
                         for lmax, ls, snr in [(1, 8, None), (0, 4, None), (2, 2, None),
                                               (1, 8, -8.0), (2, 4, -7.0), (0, 2, -6.0),
                                               (1, 2, -9.0), (2, 8, -10.0)]]
    # Known bits whose first-scrambling chip is 1, so their transmitted value
    # differs from the asserted one (N_ID 2, L_max 8, SFN 8)
    sfn8 = sfn_payload_bits(8)
    tests["pbch_chips"] = [dict(n_id=2, lmax=1, v=v, mask=sfn, list_size=ls, snr=snr,
                                payload=(payload & ~sfn) | sfn8, need_one_chips=True,
                                must_find=snr is None)
                           for v, ls, snr, payload in [(3, 8, None, 0x00A5C3F0),
                                                       (0, 4, None, 0x0F0F0F0F),
                                                       (5, 2, None, 0x12345678),
                                                       (7, 8, -8.0, 0x00FFFF00),
                                                       (1, 4, -7.0, 0x00C0FFEE)]]
    tests["pbch_et"] = [dict(noise_only=True, et_en=et, mask=mask, list_size=ls)
                        for et, mask, ls in [(1, 0, 8), (0, 0, 8), (1, sfn, 4), (0, sfn, 2)]]
    tests["pbch_et"] += [dict(snr=None, et_en=1, mask=sfn, list_size=8, must_find=True),
                         dict(snr=-8.0, et_en=1, list_size=4),
                         dict(snr=None, et_en=1, mask=sfn, wrong=1 << 24, list_size=8),
                         dict(snr=None, et_en=0, mask=sfn, wrong=1 << 3, list_size=2)]
    tests["pbch_clip"] = [dict(mask=mask, snr=snr, list_size=ls, minus128=True)
                          for mask, snr, ls in [(sfn, None, 8), (sfn, -6.0, 4), (0xFFFFFFFF, None, 2)]]
    tests["pbch_budget"] = [dict(lmax=lmax, mask=mask, snr=snr, list_size=8, budget=True)
                            for lmax, mask, snr in [(1, 0, None), (1, sfn, None), (2, 0, -8.0),
                                                    (0, sfn, -8.0), (2, 0xFFFFFFFF, None)]]
    return {name: [dict(spec, pbch=True) for spec in specs] for name, specs in tests.items()}


def mixed_specs():
    """PDCCH and PBCH jobs in turn, so that each runs beside the other's buffer."""
    specs = []
    for index in range(6):
        if index % 2:
            specs.append(dict(pbch=True, mask=PBCH_SFN_HALF_FRAME, snr=-7.0,
                              list_size=[2, 4, 8][index // 2]))
        else:
            specs.append(dict(a=40, al=8, snr=1.0, rnti_index=index % 4,
                              list_size=[8, 4, 2][index // 2]))
    return specs


def suite():
    """Test name -> list of case specs."""
    tests = {}
    tests["smoke"] = [dict(a=40, al=8, snr=None), dict(a=40, al=8, snr=None, rnti_index=2)]
    tests["k64"] = [dict(a=40, al=al, snr=snr, rnti_index=i % 4)
                    for i, (al, snr) in enumerate([(8, 2.0), (16, 0.0), (8, -1.0), (8, 0.5),
                                                   (16, -2.0), (8, 1.0)])]
    tests["k164"] = [dict(a=140, al=al, snr=snr, rnti_index=i % 4)
                     for i, (al, snr) in enumerate([(16, 4.0), (8, 8.0), (16, 2.0), (16, 3.0)])]
    tests["small_n"] = [dict(a=a, al=al, snr=snr, rnti_index=1)
                        for a, al, snr in [(12, 1, 4.0), (20, 1, 3.0), (40, 2, 2.0), (12, 2, 0.0),
                                           (60, 2, 6.0), (30, 4, 1.0), (100, 2, 20.0),
                                           (80, 4, 4.0)]]
    tests["list2"] = [dict(a=a, al=al, snr=snr, list_size=2)
                      for a, al, snr in [(40, 8, 0.5), (40, 4, 1.0), (140, 16, 3.0), (20, 2, 2.0)]]
    tests["list4"] = [dict(a=a, al=al, snr=snr, list_size=4)
                      for a, al, snr in [(40, 8, 0.5), (64, 4, 2.0), (140, 16, 3.0), (12, 1, 3.0)]]
    tests["et"] = [dict(a=40, al=al, noise_only=True, et_en=et) for al in (8, 16) for et in (1, 0)]
    tests["et"] += [dict(a=40, al=8, snr=1.0, et_en=1), dict(a=140, al=16, snr=3.0, et_en=1),
                    dict(a=40, al=4, snr=-3.0, et_en=1, list_size=4)]
    tests["noise"] = [dict(a=a, al=al, noise_only=True, list_size=ls)
                      for a, al, ls in [(40, 8, 8), (140, 16, 8), (20, 2, 8), (64, 4, 4), (12, 1, 8),
                                        (100, 8, 8)]]
    tests["noise"] += [dict(a=a, al=al, snr=-4.0, list_size=8) for a, al in [(40, 8), (140, 16)]]
    tests["abort"] = [dict(a=40, al=8, snr=2.0, abort_after=t) for t in (0, 3, 37, 250)]
    tests["abort"] += [dict(a=40, al=8, snr=2.0)]
    tests["clip"] = [dict(a=40, al=16, snr=12.0, minus128=True),
                     dict(a=140, al=16, snr=12.0, minus128=True)]
    tests["budget"] = [dict(a=40, al=16, snr=None, budget=True),
                       dict(a=140, al=16, snr=None, budget=True),
                       dict(a=40, al=8, snr=1.0, budget=True),
                       dict(a=140, al=8, snr=3.0, budget=True),
                       dict(a=40, al=4, snr=2.0, budget=True),
                       dict(a=140, al=4, snr=6.0, budget=True)]
    # Runs of 32-bit rate-1 nodes, back to back
    tests["r1_run"] = [dict(a=a, al=1, snr=snr, list_size=ls)
                       for a, snr, ls in [(84, 12.0, 2), (84, 8.0, 4), (84, 6.0, 8), (83, 8.0, 2),
                                          (82, 10.0, 2)]]
    tests["r1_run"] += [dict(a=84, al=1, noise_only=True, list_size=2)]
    # Jobs that the testbench runs again, aborted in each cycle of a window before the end
    tests["abort_tail"] = [dict(a=40, al=8, snr=2.0), dict(a=140, al=16, snr=3.0, list_size=4)]
    # Two RNTIs passing on different paths: codewords under both tie
    tests["two_rnti"] = [dict(a=40, al=8, rntis=TIE_RNTIS, rnti_index=0, tie_index=t,
                              rnti_mask=(1 << t) | 1, et_en=et, list_size=ls)
                         for t, et, ls in [(1, 1, 8), (2, 0, 8), (3, 0, 4), (5, 1, 2)]]
    pick = channel.rng("scl-unit-random-specs")
    tests["random"] = []
    for _ in range(12):
        al = int(pick.choice([1, 2, 4, 8, 16]))
        a_max = min(140, 108 * al - 24)
        tests["random"].append(dict(a=int(pick.integers(12, a_max + 1)), al=al,
                                    snr=float(pick.uniform(-2.0, 6.0)),
                                    list_size=int(pick.choice([2, 4, 8])),
                                    et_en=int(pick.integers(0, 2)),
                                    rnti_index=int(pick.integers(0, 8)),
                                    rnti_mask=int(pick.integers(1, 256)),
                                    noise_only=bool(pick.random() < 0.2)))
    return tests



def release_tests():
    """Case file name -> (generator name, specs) of the tests that release 1.1 had."""
    tests = {name: (f"scl-unit-{name}", specs) for name, specs in suite().items()}
    tests.update({name: (f"scl-unit-{name}", specs) for name, specs in pbch_suite().items()})
    tests["pbch_mixed"] = ("scl-unit-pbch-mixed", mixed_specs())
    return tests


def l16_tests():
    """Case file name -> specs of the cases at list size 16 drawn from specs alone."""
    sfn = PBCH_SFN_HALF_FRAME
    tests = {}
    pick = channel.rng("scl-unit-l16-random-specs")
    tests["l16_random"] = []
    for _ in range(16):
        al = int(pick.choice([1, 2, 4, 8, 16]))
        a_max = min(140, 108 * al - 24)
        tests["l16_random"].append(dict(a=int(pick.integers(12, a_max + 1)), al=al,
                                        snr=float(pick.uniform(-2.0, 6.0)), list_size=16,
                                        et_en=int(pick.integers(0, 2)),
                                        rnti_index=int(pick.integers(0, 8)),
                                        rnti_mask=int(pick.integers(1, 256)),
                                        noise_only=bool(pick.random() < 0.2)))
    tests["l16_budget"] = [dict(a=a, al=al, snr=snr, list_size=16, budget=True)
                           for a, al, snr in [(40, 16, None), (140, 16, None), (40, 8, 1.0),
                                              (140, 8, 3.0), (40, 4, 2.0), (140, 4, 6.0)]]
    tests["l16_small_n"] = [dict(a=a, al=al, snr=snr, rnti_index=1, list_size=16)
                            for a, al, snr in [(12, 1, 4.0), (20, 1, 3.0), (40, 2, 2.0),
                                               (60, 2, 6.0), (30, 4, 1.0), (84, 1, 8.0)]]
    tests["l16_et"] = [dict(a=a, al=al, noise_only=True, et_en=et, list_size=16)
                       for a, al in [(40, 8), (140, 16)] for et in (1, 0)]
    tests["l16_et"] += [dict(a=40, al=8, snr=1.0, et_en=1, list_size=16),
                        dict(a=140, al=16, snr=3.0, et_en=1, list_size=16)]
    tests["l16_two_rnti"] = [dict(a=40, al=8, rntis=TIE_RNTIS, rnti_index=0, tie_index=t,
                                  rnti_mask=(1 << t) | 1, et_en=et, list_size=16)
                             for t, et in [(1, 1), (2, 0), (3, 0), (5, 1)]]
    tests["l16_pbch"] = [dict(pbch=True, lmax=lmax, mask=mask, snr=snr, et_en=et,
                              list_size=16, must_find=snr is None and mask != 0xFFFFFFFF)
                         for lmax, mask, snr, et in [(0, 0, None, 0), (1, 0, -6.0, 0),
                                                     (2, sfn, None, 0), (1, sfn, -8.0, 1),
                                                     (0, sfn, -10.0, 0), (2, 0xFFFFFFFF, None, 0),
                                                     (1, 0xFFFFFFFF, -7.0, 1)]]
    tests["l16_pbch"] += [dict(pbch=True, noise_only=True, et_en=et, mask=mask, list_size=16)
                          for et, mask in [(1, 0), (0, sfn)]]
    tests["l16_pbch"] += [dict(pbch=True, snr=None, et_en=1, mask=sfn, wrong=1 << 24,
                               list_size=16),
                          dict(pbch=True, mask=sfn, snr=None, list_size=16, minus128=True)]
    sfn8 = sfn_payload_bits(8)
    tests["l16_pbch"] += [dict(pbch=True, n_id=2, lmax=1, v=v, mask=sfn, list_size=16, snr=snr,
                               payload=(payload & ~sfn) | sfn8, need_one_chips=True,
                               must_find=snr is None)
                          for v, snr, payload in [(3, None, 0x00A5C3F0), (6, -8.0, 0x00FFFF00)]]
    tests["l16_pbch_budget"] = [dict(pbch=True, lmax=lmax, mask=mask, snr=snr, list_size=16,
                                     budget=True)
                                for lmax, mask, snr in [(1, 0, None), (1, sfn, None),
                                                        (2, 0, -8.0), (0, sfn, -8.0),
                                                        (2, 0xFFFFFFFF, None)]]
    # List sizes in turn, so that no state of a larger list leaks into a smaller one
    tests["l16_switch"] = [dict(a=40, al=8, snr=1.0, rnti_index=i % 4, list_size=ls)
                           for i, ls in enumerate([16, 2, 16, 8, 4, 16])]
    tests["l16_switch"] += [dict(pbch=True, mask=sfn, snr=-7.0, list_size=ls) for ls in (16, 8)]
    tests["l16_switch"] += [dict(a=140, al=16, snr=3.0, list_size=16, minus128=True)]
    # Jobs that the testbench runs again, aborted in each cycle of a window before the end
    tests["l16_abort_tail"] = [dict(a=40, al=8, snr=2.0, list_size=16),
                               dict(a=140, al=16, snr=3.0, list_size=16),
                               dict(pbch=True, mask=sfn, snr=None, list_size=16)]
    # Jobs that the testbench runs again, cancelled at points through the decode
    tests["cancel"] = [dict(a=40, al=8, snr=2.0),
                       dict(a=140, al=16, snr=3.0, list_size=16),
                       dict(a=40, al=8, noise_only=True, et_en=1),
                       dict(a=40, al=4, snr=1.0, list_size=2),
                       dict(pbch=True, mask=sfn, snr=None, list_size=8)]
    return tests


def range_cases():
    """Jobs at E on the rate-matching edges of the code construction, which E = 108 AL
    reaches only in part, and on saturated and all-zero soft bits, each run with early
    termination on and then off."""
    gen = channel.rng("scl-unit-l16_range")
    cases = []
    for a, e, snr, soft in [(12, 63, 2.0, None), (12, 64, 6.0, None), (40, 64, 8.0, None),
                            (40, 127, 3.0, None), (40, 128, 3.0, None), (76, 228, 2.0, None),
                            (76, 229, 2.0, None), (137, 288, 3.0, None),
                            (137, 289, 3.0, None), (140, 374, 1.0, None),
                            (140, 375, 1.0, None), (100, 511, -1.0, None),
                            (100, 512, -1.0, None), (84, 108, 6.0, None),
                            (100, 864, None, "saturated"), (12, 1728, None, "saturated"),
                            (40, 1728, None, "saturated"), (140, 1000, None, "saturated"),
                            (40, 432, None, "zero"), (140, 1728, None, "zero")]:
        job = dci_job(gen, dict(a=a, e=e, snr=snr, soft=soft, list_size=16, rnti_mask=0x0F))
        cases += [dci_case(job, et_en=1), dci_case(job, et_en=0)]
    return cases


def l16_abort_cases(job, table):
    """Aborts of release 1.1's whole abort job at L = 16, at fixed cycles and at cycles
    placed from the job's own count (release 1.1's count at L = 8 and the cycle rule),
    then the job whole."""
    base = dci_case(job)
    base_cycles = table.get(job_digest(base["head"]))
    if base_cycles is None:
        sys.exit("gen_cases.py: the abort job is not in the release 1.1 cycle table")
    total = base_cycles + cycles.extra_cycles(base["code"]["nodes"], base["code"]["n_log"])
    cases = [dci_case(job, list_size=16, abort_after=t)
             for t in (0, 3, 37, 250, total // 2, total - 60, total - 24, total - 12, total - 6)]
    return cases + [dci_case(job, list_size=16)]


def crc_kill_cases():
    """Clean jobs with crc_init inverted in the row of the first CRC bit, kept when the
    model kills every one of the 16 paths at the node of that bit, with et on and off."""
    gen = channel.rng("scl-unit-l16-first-crc")
    cases = []
    for a, al in [(140, 2), (140, 8), (64, 16), (140, 16)]:
        for _ in range(8):
            job = dci_job(gen, dict(a=a, al=al, snr=None, list_size=16))
            code = job["code"]
            first = min(k for k in range(code["k"]) if code["pi"][k] >= a)
            row = int(code["pi"][first]) - a
            if row >= 8:
                sys.exit("gen_cases.py: first CRC bit in an RNTI row")
            trace = []
            case = dci_case(job, crc_init_xor=1 << row, trace=trace)
            if all_killed_at(trace, case["code"], first, row):
                cases += [case, dci_case(job, crc_init_xor=1 << row, et_en=1)]
                break
        else:
            sys.exit(f"gen_cases.py: no first-CRC kill job at A = {a}, AL {al}")
    return cases


def all_killed_at(trace, code, first, row):
    """True when all 16 slots are occupied at the node that decides the first CRC bit,
    every one of them has that row wrong, and none is alive after that node."""
    info = np.zeros((SLOTS, code["k"]), dtype=np.int64)
    for event in (t for t in trace if "node" in t):
        parents = padded(event["parents"])
        bits = padded(event["bits"], [])
        info = info[parents]
        for slot in range(SLOTS):
            info[slot, event["k0"]:event["k0"] + len(bits[slot])] = bits[slot]
        count = len(event["bits"][0]) if event["bits"] else 0
        if event["k0"] <= first < event["k0"] + count:
            occupied = padded(event["occupied"])
            if sum(occupied) != SLOTS or any(event["alive"]):
                return False
            for slot in range(SLOTS):
                syndrome = int(code["crc_init"])
                for k in range(first + 1):
                    if info[slot, k]:
                        syndrome ^= int(code["crc_col"][k])
                if not (syndrome >> row) & 1:
                    return False
            return True
    return False


def high_winner_cases():
    """Noisy jobs kept when the model's winner (best live path) sits in slots 8 to 15."""
    gen = channel.rng("scl-unit-l16-high-winner")
    cases = []
    for a, al, snr in [(40, 1, 1.0), (40, 1, 1.0), (100, 2, 1.5)]:
        for _ in range(80):
            job = dci_job(gen, dict(a=a, al=al, snr=snr, list_size=16, rnti_mask=0x01))
            case = dci_case(job)
            winner = decoder.select_output(case["model"], case["code"], case["rntis"])["slot"]
            if winner is not None and winner >= 8:
                cases.append(case)
                break
        else:
            sys.exit(f"gen_cases.py: no job with its winner in slots 8 to 15 at A = {a}")
    return cases


def upper_tie_cases():
    """Noisy jobs whose codewords under two RNTIs tie, kept when paths of both RNTIs
    pass and one of them sits in slots 8 to 15."""
    gen = channel.rng("scl-unit-l16-upper-tie")
    pick = channel.rng("scl-unit-l16-upper-tie-specs")
    cases = []
    for _ in range(300):
        tie = int(pick.integers(1, 6))
        spec = dict(a=int(pick.choice([20, 40])), al=int(pick.choice([1, 2])),
                    snr=float(pick.uniform(-2.0, 1.5)), rntis=TIE_RNTIS, rnti_index=0,
                    tie_index=tie, rnti_mask=(1 << tie) | 1, list_size=16)
        job = dci_job(gen, spec)
        case = dci_case(job)
        report = case["model"]
        live = [s for s in range(len(report["alive"])) if report["alive"][s]]
        if len({report["mask"][s] for s in live}) >= 2 and max(live) >= 8:
            cases += [case] if cases else [case, dci_case(job, et_en=1)]
            if len(cases) == 4:
                return cases
    sys.exit("gen_cases.py: too few jobs with two RNTIs passing and one in slots 8 to 15")


def rule_cases(release_jobs):
    """Every release 1.1 job that is not aborted, at L = 8 and then at L = 16 with early
    termination off, the second checked against the first by the cycle rule."""
    cases = []
    for job in release_jobs:
        if job["spec"].get("abort_after", -1) >= 0:
            continue
        base = case_of(job, list_size=8, et_en=0)
        large = case_of(job, list_size=16, et_en=0)
        code = base["code"]
        large["pair"] = (len(cases), cycles.extra_cycles(code["nodes"], code["n_log"]))
        cases += [base, large]
    return cases


def drawn_cases(name, specs):
    """Cases of a test's specs, drawn in turn from the test's own generator."""
    gen = channel.rng(f"scl-unit-{name}")
    return [case_of(draw(gen, spec)) for spec in specs]


def write_cases(folder, name, cases, table):
    lines = [f"cases {len(cases)}"]
    digests = []
    for case in cases:
        digest = job_digest(case["head"])
        digests.append(digest)
        pair, delta = case.get("pair", (-1, 0))
        lines += case["head"] + case["report"]
        lines.append(f"cycles {table.get(digest, -1)} {pair} {delta}")
    (folder / f"scl_{name}.txt").write_text("\n".join(lines) + "\n")
    return digests


# Uplink control (UCI) jobs. The model has no UCI construction or PC-leaf
# decoder yet, so the functions below restate the rules of the code
# construction and decoding pages for UCI jobs, on the model's own tables,
# node decoders, sorter and tracker.

NODE_PC = 4
CRC_KIND = {6: 2, 11: 1}
PC_K_MAX = 25
PC_CLASS = 5
METRIC_MAX = 4095
METRIC_ABS_MAX = 65535
UCI_NLOG_MAX = 10

# Core cycle budgets of UCI jobs at L = 8, early termination off: a PC code of
# N up to 256, and CRC11 codes by the DCI budgets of N = 512
UCI_PC_BUDGET = 450
UCI_CRC11_BUDGET = {64: 650, 164: 800}


def uci_crc_len(a):
    return 6 if a <= 19 else 11


def uci_n_log(k, e):
    """log2 N by the mother code rule with n_max = 10."""
    ceil_log_e = (e - 1).bit_length()
    if 8 * e <= 9 * (1 << (ceil_log_e - 1)) and 16 * k < 9 * e:
        n1 = ceil_log_e - 1
    else:
        n1 = ceil_log_e
    n2 = (8 * k - 1).bit_length()
    return max(min(n1, n2, UCI_NLOG_MAX), construct.N_LOG_MIN)


def row_weight(u):
    return 1 << bin(u).count("1")


def gf2_mod(value, poly):
    """value mod poly over GF(2), both as integers."""
    top = poly.bit_length() - 1
    while value.bit_length() - 1 >= top:
        value ^= poly << (value.bit_length() - 1 - top)
    return value


def uci_construct(a, e):
    """Every code table of a UCI job, by the uplink rules of the code construction page."""
    crc_len = uci_crc_len(a)
    k = a + crc_len
    n_pc = 3 if 18 <= k <= 25 else 0
    n_pc_wm = 1 if n_pc == 3 and e - k + 3 > 192 else 0
    size_log = uci_n_log(k, e)
    if size_log > construct.N_LOG_MAX or k + n_pc > e or k > 164:
        raise ValueError(f"UCI of A = {a}, E = {e} is out of range")
    n = 1 << size_log
    prefrozen = set(construct.prefrozen_set(k, e, n).tolist())
    order = [int(q) for q in reliability(n) if q not in prefrozen]
    chosen = order[len(order) - (k + n_pc):]
    pc = chosen[: n_pc - n_pc_wm]
    rest = chosen[n_pc - n_pc_wm:]
    if n_pc_wm:
        top = rest[len(rest) - k:]
        least = min(row_weight(u) for u in top)
        pick = [u for u in top if row_weight(u) == least][-1]
        pc.append(pick)
        rest.remove(pick)
    info_set = sorted(rest)
    pc = sorted(pc)
    frozen = np.ones(n, dtype=int)
    frozen[info_set] = 0
    pc_set = set(pc)

    nodes = []

    def walk(start, level):
        size = 1 << level
        inside = [p for p in pc if start <= p < start + size]
        kind = None
        if inside and size == 1:
            kind = NODE_PC
        elif not inside:
            kind = construct.classify(frozen, start, size)
        if kind is None:
            walk(start, level - 1)
            walk(start + size // 2, level - 1)
        else:
            nodes.append((kind, level, start, int(start - frozen[:start].sum())))

    walk(0, size_log)

    poly = {6: 0b1100001, 11: 0b111000100001}[crc_len]
    columns = []
    for index in range(k):
        if index < a:
            remainder = gf2_mod(1 << (crc_len + a - 1 - index), poly)
            columns.append(sum(((remainder >> (crc_len - 1 - j)) & 1) << j
                               for j in range(crc_len)))
        else:
            columns.append(1 << (index - a))
    masks = []
    for p in pc:
        masks.append(sum(1 << index for index, u in enumerate(info_set)
                         if u < p and (p - u) % PC_CLASS == 0))
    return {
        "a": a, "k": k, "e": e, "n_log": size_log, "n": n, "crc_len": crc_len,
        "n_pc": n_pc, "n_pc_wm": n_pc_wm, "mode": construct.mode(k, e, n),
        "info_set": np.array(info_set), "pc": pc, "pc_set": pc_set, "frozen": frozen,
        "nodes": nodes, "pi": np.arange(k), "crc_col": np.array(columns, dtype=np.int64),
        "crc_init": 0, "pc_masks": masks,
    }


def uci_encode(payload, code):
    """Mother codeword of a UCI: CRC by py3gpp, PC bits by the cyclic register of
    TS 38.212 clause 5.3.1.2, then x = u G_N."""
    crc_name = str(code["crc_len"])
    c = nrCRCEncode(np.asarray(payload, dtype=int).reshape(-1, 1), crc_name).ravel()
    u = np.zeros(code["n"], dtype=np.int64)
    register = [0] * PC_CLASS
    taken = 0
    for position in range(code["n"]):
        register = register[1:] + register[:1]
        if position in code["pc_set"]:
            u[position] = register[0]
        elif code["frozen"][position] == 0:
            u[position] = int(c[taken])
            register[0] ^= u[position]
            taken += 1
    return decoder.transform(u[None, :])[0], u


def uci_buffer(code, gen, payload=None, snr=None, noise_only=False):
    """Channel LLR buffer of a UCI: E soft bits through bit selection, combined
    and saturated as rate recovery does, punctured 0 and shortened +127."""
    e, n, k = code["e"], code["n"], code["k"]
    if noise_only:
        soft = channel.quantize(gen.normal(0.0, 1.0, e) * 4.0)
    else:
        x, _ = uci_encode(payload, code)
        bits = x[rate_recovery.codeword_positions(k, e, n)]
        if snr is None:
            soft = channel.noiseless(bits, 8)
        else:
            soft = channel.quantize(channel.qpsk_awgn_llr(bits, snr, gen))
    buffer = np.zeros(NMAX, dtype=np.int64)
    if code["mode"] == construct.SHORTENING:
        buffer[subblock_indices(n)[e:]] = 127
    for position, value in zip(rate_recovery.codeword_positions(k, e, n), soft):
        buffer[position] = min(max(buffer[position] + int(value), -127), 127)
    return buffer


def run_pc_leaf(state, node, code, mask):
    """A PC leaf: each slot decides the XOR of its information bits under the
    leaf's class mask, pays |alpha| on disagreement with hd(alpha), saturating at
    4,095, and keeps its place."""
    _, _, start, _ = node
    alpha = decoder.node_alpha(state["channel"], state["u"], start, 0, code["n_log"])[:, 0]
    picks = [index for index in range(code["k"]) if (mask >> index) & 1]
    value = state["info"][:, picks].sum(axis=1) % 2 if picks else np.zeros(decoder.LMAX, int)
    penalty = np.where(value != decoder.hard(alpha), np.abs(alpha), 0)
    occupied = state["occupied"] == 1
    state["metric"] = np.where(occupied, np.minimum(state["metric"] + penalty, METRIC_MAX), 0)
    state["u"][:, start] = np.where(occupied, value, 0)
    return np.arange(decoder.LMAX), np.zeros((decoder.LMAX, 0), dtype=np.int64)


def uci_decode(buffer, code, list_size, et_en):
    """Core report of a UCI job, metric_base included."""
    rntis = [0] * NUM_RNTI
    state = decoder.new_state(buffer[: code["n"]], code, 0x01, list_size)
    leaf = 0
    for node in code["nodes"]:
        if node[0] == NODE_PC:
            origin, bits = run_pc_leaf(state, node, code, code["pc_masks"][leaf])
            leaf += 1
        else:
            origin, bits = decoder.run_node(state, node, code)
        state["tracker"] = tracker.event(
            state["tracker"], origin, state["occupied"], node[3],
            [list(row) for row in bits], code["crc_col"], code["pi"], code["a"], rntis)
        if et_en and not tracker.any_alive(state["tracker"]):
            break
    report = {
        "aborted": 0, "early_term": 0, "offset": int(state["offset"]),
        "metric_base": min(int(state["offset"]), METRIC_ABS_MAX),
        "occupied": [int(v) for v in state["occupied"]],
        "alive": [int(v) for v in state["tracker"]["alive"]],
        "mask": [int(v) for v in state["tracker"]["mask"]],
        "metric": [int(v) for v in state["metric"]],
        "info": [[int(v) for v in row] if state["occupied"][slot] else [0] * code["k"]
                 for slot, row in enumerate(state["info"])],
    }
    if et_en and not tracker.any_alive(state["tracker"]):
        report.update(early_term=1, offset=0, metric_base=0, occupied=[0] * decoder.LMAX,
                      alive=[0] * decoder.LMAX, mask=[0] * decoder.LMAX,
                      metric=[0] * decoder.LMAX, info=[[0] * code["k"]] * decoder.LMAX)
    return report


def uci_record(report, code):
    """Found flag, payload and absolute metric of the UCI record (the result
    unit's choice of the live path of smallest stored metric, lower slot first)."""
    live = [s for s in range(len(report["occupied"]))
            if report["occupied"][s] and report["alive"][s]]
    if not live:
        return (0, None, 0)
    slot = min(live, key=lambda s: (report["metric"][s], s))
    metric = min(report["metric_base"] + report["metric"][slot], METRIC_ABS_MAX)
    return (1, tuple(report["info"][slot][: code["a"]]), metric)


def uci_job(gen, spec):
    code = uci_construct(spec["a"], spec["e"])
    payload = None if spec.get("noise_only") else gen.integers(0, 2, spec["a"])
    buffer = uci_buffer(code, gen, payload, spec.get("snr"), spec.get("noise_only", False))
    return {"pbch": False, "uci": True, "spec": spec, "code": code, "buffer": buffer,
            "payload": payload}


def uci_case(job, **override):
    """One case of a drawn UCI job. The uci line gives the CRC kind, n_PC,
    n_PC^wm, the PC leaf count and masks, and the expected metric base."""
    spec = dict(job["spec"], **override)
    code = job["code"]
    list_size = spec.get("list_size", 8)
    et_en = spec.get("et_en", 0)
    report = uci_decode(job["buffer"], code, list_size, et_en)
    if spec.get("must_find") and uci_record(report, code)[1] != tuple(job["payload"]):
        sys.exit(f"gen_cases.py: reference misses a clean UCI of A = {code['a']}, "
                 f"E = {code['e']} at L = {list_size}")
    budget = 0
    if spec.get("budget"):
        budget = UCI_PC_BUDGET if code["n_pc"] else UCI_CRC11_BUDGET[64 if code["k"] <= 64 else 164]
    masks = code["pc_masks"] + [0] * (3 - len(code["pc_masks"]))
    head = [
        f"case {code['n_log']} {code['a']} {code['k']} {LIST_CODE[list_size]} {et_en} 1 -1 "
        f"{budget} 0 {code['k']}",
        "rnti " + " ".join(str(r) for r in RNTIS),
        "llr " + " ".join(str(int(v)) for v in job["buffer"][: code["n"]]),
        "flip " + " ".join(["0"] * (NMAX // 32)),
        f"nodes {len(code['nodes'])}",
    ]
    for kind, size_log, start, k0 in code["nodes"]:
        head.append(f"{kind} {size_log} {start} {k0}")
    head.append("crc_init 0")
    for k in range(code["k"]):
        head.append(f"tab {int(code['pi'][k])} {int(code['crc_col'][k])}")
    head.append(f"uci {code['e']} {CRC_KIND[code['crc_len']]} {code['n_pc']} {code['n_pc_wm']} "
                f"{len(code['pc'])} " + " ".join(f"{m:x}" for m in masks) +
                f" {report['metric_base']}")
    return {"head": head, "report": report_lines(report, code["k"]), "model": report,
            "code": code, "list_size": list_size, "et_en": et_en, "abort_after": -1}


def uci_specs():
    """UCI test name -> specs of its jobs (a, e and the case options)."""
    tests = {}
    tests["uci_pc"] = [dict(a=a, e=e, snr=snr, list_size=ls, must_find=snr is None)
                       for a, e, snr, ls in [(12, 32, None, 2), (12, 600, None, 8),
                                             (15, 100, 2.0, 4), (19, 200, 1.0, 8),
                                             (12, 250, 0.0, 16), (17, 64, 3.0, 16),
                                             (19, 420, -1.0, 2), (14, 150, 1.0, 4),
                                             (13, 300, None, 16), (18, 80, 2.0, 8),
                                             (16, 207, 0.5, 2), (12, 208, 0.5, 4)]]
    # N = 32 and 64
    tests["uci_small_n"] = [dict(a=a, e=e, snr=snr, list_size=ls, must_find=snr is None)
                            for a, e, snr, ls in [(12, 32, 2.0, 8), (12, 21, None, 16),
                                                  (19, 28, None, 4), (20, 31, None, 8),
                                                  (12, 40, 1.0, 2), (19, 64, 1.0, 16),
                                                  (25, 36, None, 8), (40, 60, 3.0, 4),
                                                  (53, 64, None, 16), (30, 48, 2.0, 8)]]
    # Codes of N = 32 that are one node: parity (A = 20) and rate-1 (A = 21)
    tests["uci_whole"] = [dict(a=a, e=32, snr=snr, noise_only=snr == "noise", list_size=ls,
                               must_find=snr is None, pair_et=snr == "noise")
                          for a, snr, ls in [(20, None, 8), (21, None, 2), (21, 4.0, 16),
                                             (20, 3.0, 4), (21, "noise", 8), (20, "noise", 16)]]
    tests["uci_crc11"] = [dict(a=a, e=e, snr=snr, list_size=ls, must_find=snr is None)
                          for a, e, snr, ls in [(20, 100, 1.0, 8), (40, 96, 2.0, 8),
                                                (53, 320, 0.0, 8), (100, 400, 1.0, 4),
                                                (153, 500, 2.0, 16), (64, 200, 1.5, 2),
                                                (30, 1000, -3.0, 8), (153, 576, None, 8),
                                                (20, 8192, -12.0, 16), (80, 160, None, 2)]]
    tests["uci_budget"] = [dict(a=a, e=e, snr=snr, list_size=8, budget=True)
                           for a, e, snr in [(12, 600, None), (12, 600, -3.0), (19, 250, None),
                                             (19, 250, 0.0), (12, 120, 1.0), (16, 256, 0.0),
                                             (53, 320, None), (53, 320, 0.0), (53, 500, -1.0),
                                             (153, 576, None), (153, 576, 1.0),
                                             (153, 400, 2.0)]]
    # Shortened CRC11 codes of N = 512 with the longest decodes: 55 nodes at
    # (150, 351), (151, 351), (144, 345) and (152, 353), 53 at (148, 345)
    tests["uci_budget_short"] = [dict(a=a, e=e, snr=snr, list_size=ls, budget=True,
                                      must_find=snr is None)
                                 for a, e, snr, ls in [(150, 351, None, 8), (151, 351, 1.0, 8),
                                                       (144, 345, None, 8), (152, 353, 0.5, 8),
                                                       (148, 345, None, 8), (153, 359, 2.0, 8),
                                                       (150, 351, 1.0, 4), (153, 359, None, 4),
                                                       (151, 351, None, 2)]]
    tests["uci_noise"] = [dict(a=a, e=e, noise_only=True, list_size=ls)
                          for a, e, ls in [(12, 600, 8), (19, 120, 8), (40, 96, 8), (53, 320, 8),
                                           (153, 576, 8), (12, 32, 8), (12, 600, 2),
                                           (17, 300, 16), (53, 8192, 16)]]
    tests["uci_et"] = [dict(a=a, e=e, snr=snr, noise_only=snr == "noise", list_size=ls,
                            pair_et=True)
                       for a, e, snr, ls in [(12, 600, "noise", 8), (19, 120, "noise", 8),
                                             (40, 96, "noise", 4), (53, 320, "noise", 16),
                                             (12, 600, None, 8), (19, 120, -1.0, 8),
                                             (40, 96, 0.0, 2), (153, 576, 1.0, 8),
                                             (12, 32, 0.0, 16)]]
    return tests


def late_pc_cases():
    """Jobs whose last PC leaf is among the last three nodes, at L = 8 and 16, each
    with early termination off and on."""
    gen = channel.rng("scl-unit-uci_pc_late")
    cases = []
    found = []
    for a in range(12, 20):
        for e in range(a + 9, 700, 7):
            try:
                code = uci_construct(a, e)
            except ValueError:
                continue
            kinds = [node[0] for node in code["nodes"]]
            if NODE_PC in kinds[-3:]:
                found.append((a, e))
                break
    if len(found) < 3:
        sys.exit("gen_cases.py: too few codes with a PC leaf among the last three nodes")
    for index, (a, e) in enumerate(found[:4]):
        job = uci_job(gen, dict(a=a, e=e, snr=1.0 if index % 2 else None))
        for ls in (8, 16):
            cases += [uci_case(job, list_size=ls), uci_case(job, list_size=ls, et_en=1)]
    return cases


def mixed_uci_cases():
    """UCI jobs between PDCCH and PBCH jobs, so that neither leaves state to the other."""
    gen = channel.rng("scl-unit-uci_mixed")
    cases = []
    for index, spec in enumerate([dict(a=12, e=600, snr=-2.0), dict(a=40, e=96, snr=1.0),
                                  dict(a=19, e=28, snr=None), dict(a=153, e=576, snr=1.0)]):
        cases.append(case_of(draw(gen, dict(a=40, al=8, snr=1.0, rnti_index=index % 4,
                                            list_size=[8, 16, 4, 2][index]))))
        cases.append(uci_case(uci_job(gen, dict(spec, list_size=[16, 8, 2, 4][index]))))
        cases.append(case_of(draw(gen, dict(pbch=True, mask=PBCH_SFN_HALF_FRAME, snr=-7.0,
                                            list_size=[2, 4, 8, 16][index]))))
    return cases


def uci_cases(name, specs):
    """Cases of a UCI test. A spec with pair_et gives early termination on and off,
    whose records must agree."""
    gen = channel.rng(f"scl-unit-{name}")
    cases = []
    for spec in specs:
        job = uci_job(gen, spec)
        whole = len(job["code"]["nodes"]) == 1
        if whole != (name == "uci_whole"):
            sys.exit(f"gen_cases.py: {name} holds a code of one node or misses one")
        if spec.get("pair_et"):
            on, off = uci_case(job, et_en=1), uci_case(job, et_en=0)
            if uci_record(on["model"], job["code"]) != uci_record(off["model"], job["code"]):
                sys.exit(f"gen_cases.py: UCI records differ with early termination on and off "
                         f"(A = {spec['a']}, E = {spec['e']})")
            cases += [on, off]
        else:
            cases.append(uci_case(job))
    return cases


def check_uci_examples():
    """The worked examples of the code construction page, A = 12 with E = 32 and 600."""
    code = uci_construct(12, 32)
    want = [(2, 3, 0, 0), (0, 1, 8, 1), (4, 0, 10, 1), (1, 0, 11, 1), (4, 0, 12, 2),
            (1, 0, 13, 2), (1, 1, 14, 3), (0, 1, 16, 5), (4, 0, 18, 5), (1, 0, 19, 5),
            (1, 2, 20, 6), (1, 3, 24, 10)]
    if (code["n"], code["pc"], code["pc_masks"], code["nodes"]) != (32, [10, 12, 18], [0, 1, 4],
                                                                   want):
        sys.exit("gen_cases.py: the UCI example of A = 12, E = 32 is not reproduced")
    if int(code["crc_col"][0]) != 0x2B:
        sys.exit("gen_cases.py: the CRC6 column of a(0) is not 0x2B")
    code = uci_construct(12, 600)
    if (code["n"], code["pc"], code["n_pc_wm"]) != (256, [190, 221, 252], 1) or \
            235 not in code["info_set"]:
        sys.exit("gen_cases.py: the UCI example of A = 12, E = 600 is not reproduced")


def write_uci_tests(folder, table):
    check_uci_examples()
    for name, specs in uci_specs().items():
        write_cases(folder, name, uci_cases(name, specs), table)
    write_cases(folder, "uci_pc_late", late_pc_cases(), table)
    write_cases(folder, "uci_mixed", mixed_uci_cases(), table)


def model_refusal(list_size):
    """Why the reference model does not decode at this list size, or None."""
    code = construct.construct(12, 108)
    try:
        decoder.decode(np.zeros(code["n"], dtype=np.int64), code, 1, RNTIS, list_size)
    except (ValueError, RuntimeError) as error:
        return f"the reference model refuses list size {list_size} ({error})"
    return None


def write_unavailable(folder, name, reason):
    """A case file that fails its test with the reason, where cases cannot be made."""
    (folder / f"scl_{name}.txt").write_text(f"unavailable {reason}\n")
    print(f"gen_cases.py: scl_{name}.txt not made: {reason}", file=sys.stderr)


def main(argv):
    if len(argv) != 2:
        sys.exit(__doc__)
    folder = Path(argv[1])
    folder.mkdir(parents=True, exist_ok=True)
    table, table_jobs = reference_cycles()

    # Release 1.1's cases, every job the same as at the release
    release_jobs = {}
    written = {}
    for name, (generator, specs) in release_tests().items():
        gen = channel.rng(generator)
        jobs = [draw(gen, spec) for spec in specs]
        release_jobs[name] = jobs
        written[name] = write_cases(folder, name, [case_of(job) for job in jobs], table)
    for (name, index), digest in table_jobs.items():
        if index >= len(written.get(name, [])) or written[name][index] != digest:
            sys.exit(f"gen_cases.py: {name} case {index} is not release 1.1's job")

    # Cases at L = 16, which fail their tests while the model refuses that list size
    later = {name: (lambda name=name, specs=specs: drawn_cases(name, specs))
             for name, specs in l16_tests().items()}
    later["l16_abort"] = lambda: l16_abort_cases(release_jobs["abort"][-1], table)
    later["l16_first_crc"] = crc_kill_cases
    later["l16_range"] = range_cases
    later["l16_high_winner"] = high_winner_cases
    later["l16_upper_tie"] = upper_tie_cases
    later["cycle_rule"] = lambda: rule_cases([job for jobs in release_jobs.values()
                                              for job in jobs])
    refusal = model_refusal(16)
    for name, make in later.items():
        if refusal is None:
            write_cases(folder, name, make(), table)
        else:
            write_unavailable(folder, name, refusal)

    # UCI jobs of the base-station build, from the restated rules above
    write_uci_tests(folder, table)


if __name__ == "__main__":
    main(sys.argv)
