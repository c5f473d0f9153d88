#!/usr/bin/env python3
"""Write the SCL core unit-test cases, with expected reports from the reference model.

Usage: gen_cases.py BUILD_FOLDER
"""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

try:
    from cmrmodel import channel, construct, decoder, encode, pbch, rate_recovery
except ImportError as error:
    sys.exit(f"gen_cases.py: reference model cmrmodel not importable ({error})")

LMAX = 8
NMAX = 512
LIST_CODE = {2: 1, 4: 2, 8: 3}
RNTIS = [0x4601, 0xFFFF, 0x1234, 0xBEEF, 0x0001, 0x8000, 0x5A5A, 0xC3C3]
# 0x4601 and the same value with one bit inverted (bits 7, 11, 13, 14, 15)
TIE_RNTIS = [0x4601, 0x4681, 0x4E01, 0x6601, 0x0601, 0xC601, 0x1234, 0xBEEF]

# Core cycle budgets for N = 512, L = 8, early termination off
BUDGET = {64: 650, 164: 800}
PBCH_BUDGET = 650

# Known payload bits: the ten SFN bits and the half-frame bit
PBCH_SFN_HALF_FRAME = sum(1 << i for i in pbch.SFN_BITS + (pbch.HALF_FRAME,))


def job_channel(gen, a, al, rnti, snr_db, noise_only, c_init, tie_rnti=None):
    """Channel LLR buffer of one job through the model's own rate recovery.

    With tie_rnti, the soft bits are erased wherever the codeword differs from
    that of the same payload under tie_rnti, so that both codewords tie.
    """
    e = 108 * al
    code = construct.construct(a, e)
    if noise_only:
        llr = gen.normal(0.0, 1.0, e) * 4.0
    else:
        payload = gen.integers(0, 2, a)
        bits = encode.job_bits(payload, rnti, e, c_init)
        if tie_rnti is not None:
            other = encode.job_bits(payload, tie_rnti, e, c_init)
            bits = np.asarray(bits)
            llr = np.where(bits == np.asarray(other), np.where(bits == 1, -8.0, 8.0), 0.0)
        elif snr_db is None:
            llr = np.where(np.asarray(bits) == 1, -8.0, 8.0)
        else:
            llr = channel.qpsk_awgn_llr(bits, snr_db, gen)
    soft = channel.quantize(llr)
    buffer = rate_recovery.recover(soft, c_init, code["k"], e, code["n"])
    return code, buffer


def case_lines(gen, spec):
    a = spec["a"]
    al = spec["al"]
    list_size = spec.get("list_size", 8)
    et_en = spec.get("et_en", 0)
    rnti_index = spec.get("rnti_index", 0)
    rnti_mask = spec.get("rnti_mask", 0x0F)
    rntis = spec.get("rntis", RNTIS)
    tie_index = spec.get("tie_index")
    c_init = int(gen.integers(0, 1 << 31))
    code, buffer = job_channel(gen, a, al, rntis[rnti_index], spec.get("snr"),
                               spec.get("noise_only", False), c_init,
                               None if tie_index is None else rntis[tie_index])
    buffer = np.array(buffer, dtype=np.int64)
    if spec.get("minus128"):
        # the buffer may hold -128, which the core reads as -127
        pick = np.flatnonzero(buffer[: code["n"]] == -127)
        buffer[pick[: len(pick) // 2]] = -128
    model_channel = np.maximum(buffer, -127)
    abort_after = spec.get("abort_after", -1)
    if abort_after >= 0:
        report = {"aborted": 1, "early_term": 0, "offset": 0, "occupied": [0] * LMAX,
                  "alive": [0] * LMAX, "mask": [0] * LMAX, "metric": [0] * LMAX,
                  "info": [[0] * code["k"]] * LMAX}
    else:
        report = decoder.decode(model_channel, code, rnti_mask, rntis, list_size, et_en)
    budget = BUDGET.get(code["k"], 0) if (code["n"] == 512 and list_size == 8 and not et_en) else 0
    lines = [
        f"case {code['n_log']} {a} {code['k']} {LIST_CODE[list_size]} {et_en} {rnti_mask} "
        f"{abort_after} {budget if spec.get('budget') else 0} 0 {code['k']}",
        "rnti " + " ".join(str(r) for r in rntis),
        "llr " + " ".join(str(int(v)) for v in buffer[: code["n"]]),
        "flip " + " ".join(["0"] * (NMAX // 32)),
        f"nodes {len(code['nodes'])}",
    ]
    for kind, size_log, start, k0 in code["nodes"]:
        lines.append(f"{kind} {size_log} {start} {k0}")
    lines.append(f"crc_init {int(code['crc_init'])}")
    for k in range(code["k"]):
        lines.append(f"tab {int(code['pi'][k])} {int(code['crc_col'][k])}")
    occupied = sum(int(v) << s for s, v in enumerate(report["occupied"]))
    lines.append(f"exp {report['aborted']} {report['early_term']} {report['offset']} {occupied}")
    for s in range(LMAX):
        info = decoder.info_word(report["info"][s])
        lines.append(f"slot {report['alive'][s]} {report['mask'][s]} {report['metric'][s]} {info:x}")
    return lines


def sfn_payload_bits(sfn):
    """Payload bits of a 10-bit SFN: a_1 to a_6 its six MSBs, a_24 to a_27 its four LSBs."""
    bits = sum(((sfn >> (10 - i)) & 1) << i for i in range(1, 7))
    return bits | sum(((sfn >> (27 - i)) & 1) << i for i in range(24, 28))


def pbch_case_lines(gen, spec):
    """One PBCH job: payload, channel, flip pattern and tables from the model.

    The RNTI registers hold nonzero values, which a PBCH job must ignore.
    """
    n_id = spec.get("n_id", int(gen.integers(0, pbch.N_ID_MAX + 1)))
    lmax = spec.get("lmax", int(gen.integers(0, 3)))
    v = spec.get("v", int(gen.integers(0, 8)))
    payload = spec.get("payload", int(gen.integers(0, 1 << 32)))
    mask = spec.get("mask", 0)
    kval = (payload ^ spec.get("wrong", 0)) & mask
    list_size = spec.get("list_size", 8)
    et_en = spec.get("et_en", 0)
    snr = spec.get("snr")
    if spec.get("noise_only"):
        llr = gen.normal(0.0, 1.0, pbch.E) * 4.0
    else:
        bits = pbch.encode(payload, n_id, lmax, v)
        if snr is None:
            llr = np.where(np.asarray(bits) == 1, -8.0, 8.0)
        else:
            llr = channel.qpsk_awgn_llr(bits, snr, gen)
    soft = channel.quantize(llr)
    result = pbch.decode(soft, n_id, lmax, v, mask, kval, list_size, et_en)
    tabs = result.tabs
    if spec.get("need_one_chips"):
        buf = tabs["pbch_buf"]
        chip_ones = [m for m in range(pbch.A) if (buf["known_pos"] >> m) & 1
                     and ((buf["known_bits"] >> m) & 1) != ((kval >> pbch.G_INVERSE[m]) & 1)]
        if not chip_ones or buf["known_bits"] == 0:
            sys.exit("gen_cases.py: PBCH case lacks a known bit under a chip of 1")
    if spec.get("must_find") and not (result.found and result.payload == payload):
        sys.exit(f"gen_cases.py: model misses a clean PBCH payload {payload:08x}")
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
                                [0] * LMAX, list_size, et_en)
    flip = sum(int(b) << x for x, b in enumerate(tabs["flip"]))
    budget = PBCH_BUDGET if spec.get("budget") else 0
    lines = [
        f"case {pbch.N_LOG} {pbch.A} {pbch.K} {LIST_CODE[list_size]} {et_en} 1 -1 {budget} 1 "
        f"{tabs['k']}",
        "rnti " + " ".join(str(r) for r in RNTIS),
        "llr " + " ".join(str(int(value)) for value in buffer),
        "flip " + " ".join(f"{(flip >> (32 * w)) & 0xFFFFFFFF:x}" for w in range(NMAX // 32)),
        f"nodes {len(tabs['nodes'])}",
    ]
    for kind, size_log, start, k0 in tabs["nodes"]:
        lines.append(f"{kind} {size_log} {start} {k0}")
    lines.append(f"crc_init {int(tabs['crc_init'])}")
    for k in range(tabs["k"]):
        lines.append(f"tab {int(tabs['pi'][k])} {int(tabs['crc_col'][k])}")
    occupied = sum(int(value) << slot for slot, value in enumerate(report["occupied"]))
    lines.append(f"exp {report['aborted']} {report['early_term']} {report['offset']} {occupied}")
    for slot in range(LMAX):
        info = decoder.info_word(report["info"][slot])
        lines.append(f"slot {report['alive'][slot]} {report['mask'][slot]} "
                     f"{report['metric'][slot]} {info:x}")
    return lines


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
    return tests


def mixed_cases(gen):
    """PDCCH and PBCH jobs in turn, so that each runs beside the other's buffer."""
    lines = []
    count = 0
    for index in range(6):
        if index % 2:
            lines += pbch_case_lines(gen, dict(mask=PBCH_SFN_HALF_FRAME, snr=-7.0,
                                               list_size=[2, 4, 8][index // 2]))
        else:
            lines += case_lines(gen, dict(a=40, al=8, snr=1.0, rnti_index=index % 4,
                                          list_size=[8, 4, 2][index // 2]))
        count += 1
    return count, lines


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


def main(argv):
    if len(argv) != 2:
        sys.exit(__doc__)
    folder = Path(argv[1])
    folder.mkdir(parents=True, exist_ok=True)
    for name, specs in suite().items():
        gen = channel.rng(f"scl-unit-{name}")
        lines = [f"cases {len(specs)}"]
        for spec in specs:
            lines += case_lines(gen, spec)
        (folder / f"scl_{name}.txt").write_text("\n".join(lines) + "\n")
    for name, specs in pbch_suite().items():
        gen = channel.rng(f"scl-unit-{name}")
        lines = [f"cases {len(specs)}"]
        for spec in specs:
            lines += pbch_case_lines(gen, spec)
        (folder / f"scl_{name}.txt").write_text("\n".join(lines) + "\n")
    count, lines = mixed_cases(channel.rng("scl-unit-pbch-mixed"))
    (folder / "scl_pbch_mixed.txt").write_text("\n".join([f"cases {count}"] + lines) + "\n")


if __name__ == "__main__":
    main(sys.argv)
