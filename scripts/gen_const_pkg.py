#!/usr/bin/env python3
"""Write rtl/common/cmr_const_pkg.sv from the tables of the installed py3gpp."""

import argparse
import importlib.metadata
import inspect
import os
import sys

import numpy as np
import py3gpp
from py3gpp import helper
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrRateMatchPolar import subblock_interleaving

NMAX = 512
K_IL_MAX = 164
A_MAX = 140
CRC_W = 24
GOLD_W = 31
GOLD_NC = 1600


def reliability_sequence():
    # Q_0^(1023) of the standard, least reliable first, restricted to N = 512
    full = np.asarray(helper.frozen_pos_table, dtype=int)
    assert sorted(full.tolist()) == list(range(1024))
    seq = [int(q) for q in full if q < NMAX]
    assert len(seq) == NMAX
    for k in (1, 40, 64, 100, 164, 300, 511):
        info = sorted(seq[NMAX - k:])
        _, ref = helper.generate_5g_ranking(k, NMAX)
        assert info == [int(v) for v in ref], k
    return seq


def crc_interleaver():
    pattern = [int(v) for v in helper.polar_precode_interleave(K_IL_MAX)]
    assert sorted(pattern) == list(range(K_IL_MAX))
    for k in (36, 64, 100, 163):
        short = [v - (K_IL_MAX - k) for v in pattern if v >= K_IL_MAX - k]
        assert short == [int(v) for v in helper.polar_precode_interleave(k)]
    return pattern


def subblock_pattern():
    perm = [int(v) for v in subblock_interleaving(np.arange(32))]
    assert sorted(perm) == list(range(32))
    for n in (64, 512):
        ref = subblock_interleaving(np.arange(n))
        mine = [perm[i // (n // 32)] * (n // 32) + i % (n // 32) for i in range(n)]
        assert [int(v) for v in ref] == mine
    return perm


def crc_bits(message):
    # CRC bits p_0..p_23 of a message, p_0 first (coefficient of x^23)
    block = nrCRCEncode(np.asarray(message, dtype=int), "24C")
    return [int(v) for v in block[len(message):, 0]]


def bits_to_vec(bits):
    # Row j of a CRC vector is bit j
    return sum(bit << j for j, bit in enumerate(bits))


def crc_tables():
    # x^24 mod g is the polynomial without its x^24 term
    rem = crc_bits([1])
    poly = sum(bit << (CRC_W - 1 - j) for j, bit in enumerate(rem))
    pow_vec = []
    state = poly
    for m in range(K_IL_MAX):
        bits = crc_bits([1] + [0] * m)
        vec = bits_to_vec(bits)
        # same remainder by polynomial arithmetic
        natural = sum(bit << (CRC_W - 1 - j) for j, bit in enumerate(bits))
        assert natural == state, m
        state = ((state << 1) ^ (poly if state >> (CRC_W - 1) else 0)) & ((1 << CRC_W) - 1)
        pow_vec.append(vec)

    init = []
    for a in range(A_MAX + 1):
        vec = 0
        for m in range(a, a + CRC_W):
            vec ^= pow_vec[m]
        init.append(vec)

    # Syndrome of a full DCI codeword block is zero
    rng = np.random.default_rng(1)
    for a in (12, 40, 140):
        payload = rng.integers(0, 2, a)
        parity = crc_bits(np.concatenate([np.ones(CRC_W, dtype=int), payload]))
        synd = init[a]
        for i, bit in enumerate(payload):
            if bit:
                synd ^= pow_vec[a - 1 - i]
        assert synd == bits_to_vec(parity), a
    return poly, pow_vec, init


def state_after(seed_bits, taps, offset=GOLD_NC):
    seq = helper._calc_m_seq(GOLD_W, np.asarray(seed_bits), taps, offset + GOLD_W)
    return sum(int(seq[offset + i]) << i for i in range(GOLD_W))


def gold_tables():
    # Taps of x1 and x2, as nrPRBS passes them to the m-sequence helper
    source = inspect.getsource(nrPRBS)
    assert "[0, 3]" in source and "[0, 1, 2, 3]" in source
    x1_taps = [0, 3]
    x2_taps = [0, 1, 2, 3]
    unit = np.zeros(GOLD_W, dtype=int)
    unit[0] = 1
    x1 = state_after(unit, x1_taps)
    cols = []
    for j in range(GOLD_W):
        seed = np.zeros(GOLD_W, dtype=int)
        seed[j] = 1
        cols.append(state_after(seed, x2_taps))

    # c(n) from the advanced states against nrPRBS
    rng = np.random.default_rng(2)
    for c_init in [1, 0x7FFFFFFF, 0x12345] + [int(v) for v in rng.integers(0, 1 << 31, 5)]:
        x2 = 0
        for j in range(GOLD_W):
            if (c_init >> j) & 1:
                x2 ^= cols[j]
        length = 200
        s1 = [(x1 >> i) & 1 for i in range(GOLD_W)]
        s2 = [(x2 >> i) & 1 for i in range(GOLD_W)]
        for n in range(length):
            s1.append(s1[n] ^ s1[n + 3])
            s2.append(s2[n] ^ s2[n + 1] ^ s2[n + 2] ^ s2[n + 3])
        mine = [s1[n] ^ s2[n] for n in range(length)]
        ref = [int(v) for v in nrPRBS(c_init, length)]
        assert mine == ref, hex(c_init)
    return x1, cols


def sv_array(name, width, values, fmt="d"):
    lines = [f"  localparam logic [{width - 1}:0] {name}[0:{len(values) - 1}] = '{{"]
    digits = (width + 3) // 4
    # One entry a line, as the formatter lays it out
    for i, value in enumerate(values):
        text = f"{width}'h{value:0{digits}x}" if fmt == "h" else f"{width}'d{value}"
        tail = "," if i + 1 < len(values) else ""
        lines.append(f"      {text}{tail}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser.add_argument("-o", "--output", default=os.path.join(root, "rtl", "common", "cmr_const_pkg.sv"))
    args = parser.parse_args()

    version = importlib.metadata.version("py3gpp")
    q_rel = reliability_sequence()
    pi_il = crc_interleaver()
    sbi = subblock_pattern()
    sbi_inv = [sbi.index(b) for b in range(32)]
    poly, pow_vec, init = crc_tables()
    x1, x2_cols = gold_tables()

    parts = [
        f"// Generated by scripts/gen_const_pkg.py from py3gpp {version}. Do not edit.",
        "package cmr_const_pkg;",
        "",
        "  // Polar reliability sequence below 512, least reliable first",
        sv_array("CMR_Q_REL", 9, q_rel),
        "",
        "  // Distributed CRC interleaver pattern for K = 164",
        sv_array("CMR_PI_IL_MAX", 8, pi_il),
        "",
        "  // Sub-block interleaver pattern and its inverse",
        sv_array("CMR_SBI_PERM", 5, sbi),
        sv_array("CMR_SBI_INV", 5, sbi_inv),
        "",
        "  // CRC24C generator, bit i = coefficient of x^i, x^24 omitted",
        f"  localparam logic [23:0] CMR_CRC24C_POLY = 24'h{poly:06x};",
        "",
        "  // CRC vectors hold CRC bit p_j (coefficient of x^(23-j)) in bit j",
        "  // x^(24+m) mod g",
        sv_array("CMR_CRC_POW", 24, pow_vec, "h"),
        "",
        "  // Leading ones for payload size A",
        sv_array("CMR_CRC_INIT", 24, init, "h"),
        "",
        "  // Gold sequence states after Nc = 1600 steps, bit i = x(1600 + i)",
        f"  localparam logic [30:0] CMR_GOLD_X1_ADV = 31'h{x1:08x};",
        "  // Column j is the x2 state reached from the seed with only bit j set",
        sv_array("CMR_GOLD_X2_ADV", 31, x2_cols, "h"),
        "",
        "endpackage",
        "",
    ]
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write("\n".join(parts))
    print(f"wrote {args.output} (py3gpp {version})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
