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


if __name__ == "__main__":
    main(sys.argv)
