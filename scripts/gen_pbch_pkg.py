#!/usr/bin/env python3
"""Write rtl/common/cmr_pbch_pkg.sv, the PBCH constants, from TS 38.212 and py3gpp."""

import argparse
import importlib.metadata
import os
import re
import sys

import numpy as np
from py3gpp import helper
from py3gpp.nrBCH import nrBCH
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPBCHPRBS import nrPBCHPRBS
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrPRBS import nrPRBS

import gen_const_pkg as const

A = 32
K = 56
E = 864
N = 512
CRC_W = 24
NUM_V = 8
CHIPS = 116
LMAX_CODES = {0: 4, 1: 8, 2: 64}

# TS 38.212 table 7.1.1-1
G_TABLE = [16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
           9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31]


def nid_width(root):
    with open(os.path.join(root, "rtl", "common", "cmr_pkg.sv"), encoding="ascii") as handle:
        match = re.search(r"NID_W\s*=\s*(\d+)", handle.read())
    assert match, "NID_W not found in cmr_pkg.sv"
    return int(match.group(1))


def payload_perm():
    # Section 7.1.1: a_1..a_6 and a_24..a_27 are SFN bits (j_SFN from 0), a_28 the
    # half-frame bit (G(10)), a_29..a_31 use j_SSB from 11, the rest j_other from 14
    perm = []
    j_sfn, j_ssb, j_other = 0, 11, 14
    for i in range(A):
        if 1 <= i <= 6 or 24 <= i <= 27:
            perm.append(G_TABLE[j_sfn])
            j_sfn += 1
        elif i == 28:
            perm.append(G_TABLE[10])
        elif i >= 29:
            perm.append(G_TABLE[j_ssb])
            j_ssb += 1
        else:
            perm.append(G_TABLE[j_other])
            j_other += 1
    assert sorted(perm) == list(range(A))
    return perm


def scrambling(perm, lmax_index):
    # Section 7.1.2: a_25, a_26, a_28 never scrambled, a_29..a_31 not at L_max 64
    fixed = {25, 26, 28} | ({29, 30, 31} if lmax_index == 1 else set())
    mask = 0
    for m in range(A):
        if m not in {perm[i] for i in fixed}:
            mask |= 1 << m
    j_of = []
    count = 0
    for m in range(A):
        j_of.append(count if (mask >> m) & 1 else 0)
        count += (mask >> m) & 1
    assert count == (29 if lmax_index == 0 else 26)
    return mask, j_of


def gold_bits(x1, x2, count):
    s1 = [(x1 >> i) & 1 for i in range(const.GOLD_W)]
    s2 = [(x2 >> i) & 1 for i in range(const.GOLD_W)]
    for n in range(count):
        s1.append(s1[n] ^ s1[n + 3])
        s2.append(s2[n] ^ s2[n + 1] ^ s2[n + 2] ^ s2[n + 3])
    return [s1[n] ^ s2[n] for n in range(count)], s1[:count], s2[:count]


def gold_tables(nid_w):
    unit = np.zeros(const.GOLD_W, dtype=int)
    unit[0] = 1
    x1_adv, x2_adv = [], []
    for v in range(NUM_V):
        offset = const.GOLD_NC + E * v
        x1_adv.append(const.state_after(unit, [0, 3], offset))
        cols = []
        for b in range(nid_w):
            seed = np.zeros(const.GOLD_W, dtype=int)
            seed[b] = 1
            cols.append(const.state_after(seed, [0, 1, 2, 3], offset))
        x2_adv.append(cols)

    # Chips c(0..115) as an N_ID-free part and one N_ID mask per chip
    _, s1, _ = gold_bits(x1_adv[0], 0, CHIPS)
    chip_x1 = sum(bit << n for n, bit in enumerate(s1))
    chip_nid = [0] * CHIPS
    for b in range(nid_w):
        _, _, s2 = gold_bits(0, x2_adv[0][b], CHIPS)
        for n in range(CHIPS):
            chip_nid[n] |= s2[n] << b

    # Against py3gpp for a spread of cell identities
    for n_id in (0, 1, 2, 321, 511, 512, 1000, 1007):
        ref = [int(bit) for bit in nrPRBS(n_id, CHIPS)]
        mine = [((chip_x1 >> n) & 1) ^ (bin(chip_nid[n] & n_id).count("1") & 1) for n in range(CHIPS)]
        assert mine == ref, n_id
        for v in range(NUM_V):
            x2 = 0
            for b in range(nid_w):
                if (n_id >> b) & 1:
                    x2 ^= x2_adv[v][b]
            chips, _, _ = gold_bits(x1_adv[v], x2, E)
            assert chips == [int(bit) for bit in nrPBCHPRBS(n_id, v, E)], (n_id, v)
    return chip_x1, chip_nid, x1_adv, x2_adv


def code_tables():
    # K = 56 most reliable positions of N = 512, none pre-frozen under repetition
    info = sorted(const.reliability_sequence()[N - K:])
    _, ref = helper.generate_5g_ranking(K, N)
    assert info == [int(u) for u in ref]
    pattern = const.crc_interleaver()
    pi = [p - (const.K_IL_MAX - K) for p in pattern if p >= const.K_IL_MAX - K]
    assert pi == [int(p) for p in helper.polar_precode_interleave(K)]
    u_of = [0] * K
    for k, m in enumerate(pi):
        u_of[m] = info[k]

    rows = []
    for m in range(K):
        row = 0
        for x in range(N):
            if (x & u_of[m]) == x:
                row |= 1 << x
        unit = np.zeros(K, dtype=int)
        unit[m] = 1
        ref = nrPolarEncode(unit, E, nmax=9, iil=True)
        assert row == sum(int(bit) << x for x, bit in enumerate(ref)), m
        rows.append(row)

    # Syndrome column of c_m, CRC bit p_j in bit j, no leading ones
    _, pow_vec, _ = const.crc_tables()
    cols = []
    for m in range(A):
        unit = np.zeros(A, dtype=int)
        unit[m] = 1
        parity = [int(bit) for bit in nrCRCEncode(unit, "24C")[A:, 0]]
        assert const.bits_to_vec(parity) == pow_vec[A - 1 - m]
        cols.append(pow_vec[A - 1 - m])
    return u_of, rows, cols


def encode(payload, n_id, lmax_index, tabs):
    perm, masks, js, ms, chip_x1, chip_nid, u_of, rows, cols = tabs
    crc_in = [0] * A
    for i in range(A):
        crc_in[perm[i]] = (payload >> i) & 1
    v_prime = 2 * ((payload >> 25) & 1) + ((payload >> 26) & 1)
    for m in range(A):
        if (masks[lmax_index] >> m) & 1:
            n = v_prime * ms[lmax_index] + js[lmax_index][m]
            crc_in[m] ^= ((chip_x1 >> n) & 1) ^ (bin(chip_nid[n] & n_id).count("1") & 1)
    synd = 0
    for m in range(A):
        if crc_in[m]:
            synd ^= cols[m]
    block = crc_in + [(synd >> j) & 1 for j in range(CRC_W)]
    word = 0
    for m in range(K):
        if block[m]:
            word ^= rows[m]
    sbi = const.subblock_pattern()
    y = []
    for t in range(N):
        part = N // 32
        y.append((word >> (sbi[t // part] * part + t % part)) & 1)
    return [y[i % N] for i in range(E)]


def check_chain(tabs):
    # Whole PBCH transport channel against nrBCH for L_max 4, 8 and 64
    rng = np.random.default_rng(7)
    for trial in range(24):
        lmax_index = trial % 3
        n_id = int(rng.integers(0, 1008))
        mib = [int(bit) for bit in rng.integers(0, 2, 24)]
        sfn = int(rng.integers(0, 1024))
        hrf = int(rng.integers(0, 2))
        payload = sum(bit << i for i, bit in enumerate(mib))
        for b in range(4):
            payload |= ((sfn >> (3 - b)) & 1) << (24 + b)
        payload |= hrf << 28
        ref = [int(bit) for bit in nrBCH(np.asarray(mib), sfn, hrf, LMAX_CODES[lmax_index], 0, n_id)]
        scr_index = 1 if lmax_index == 2 else 0
        assert encode(payload, n_id, scr_index, tabs) == ref, trial


def check_review_case(tabs):
    # N_ID 2, L_max 8, SFN 8: SFN bit 3 lands on position 10 with chip c(8) = 1
    perm, masks, js, _, chip_x1, chip_nid, _, _, _ = tabs
    assert perm[24] == 10 and js[0][10] == 8
    assert ((chip_x1 >> 8) & 1) ^ (bin(chip_nid[8] & 2).count("1") & 1) == 1
    assert (masks[0] >> 10) & 1


def sv_array(name, width, values, fmt="d"):
    # Short tables on one line, as the formatter lays them out
    text = const.sv_array(name, width, values, fmt)
    lines = text.split("\n")
    flat = lines[0] + ", ".join(line.strip().rstrip(",") for line in lines[1:-1]) + "};"
    return flat if len(flat) <= 100 else text


def sv_array2(name, width, rows, inner):
    lines = [f"  localparam logic [{width - 1}:0] {name}[0:{len(rows) - 1}][0:{inner}] = '{{"]
    digits = (width + 3) // 4
    for r, values in enumerate(rows):
        lines.append("      '{")
        for i, value in enumerate(values):
            tail = "," if i + 1 < len(values) else ""
            lines.append(f"          {width}'h{value:0{digits}x}{tail}")
        lines.append("      }" + ("," if r + 1 < len(rows) else ""))
    lines.append("  };")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser.add_argument("-o", "--output", default=os.path.join(root, "rtl", "common", "cmr_pbch_pkg.sv"))
    args = parser.parse_args()

    version = importlib.metadata.version("py3gpp")
    nid_w = nid_width(root)
    perm = payload_perm()
    inv = [perm.index(m) for m in range(A)]
    scr = [scrambling(perm, index) for index in (0, 1)]
    masks = [mask for mask, _ in scr]
    js = [j_of for _, j_of in scr]
    ms = [29, 26]
    chip_x1, chip_nid, x1_adv, x2_adv = gold_tables(nid_w)
    u_of, rows, cols = code_tables()
    tabs = (perm, masks, js, ms, chip_x1, chip_nid, u_of, rows, cols)
    check_chain(tabs)
    check_review_case(tabs)

    parts = [
        f"// Generated by scripts/gen_pbch_pkg.py from TS 38.212 and py3gpp {version}. Do not edit.",
        "package cmr_pbch_pkg;",
        "",
        "  // CRC-input position of payload bit a_i, and its inverse",
        sv_array("PBCH_G_PERM", 5, perm),
        sv_array("PBCH_G_INV", 5, inv),
        "",
        "  // First scrambling, index 0 for L_max 4 and 8, 1 for L_max 64",
        "  // Bit m set: CRC-input position m is scrambled, with chip c(v' M + j)",
        sv_array("PBCH_SCR_MASK", 32, masks, "h"),
        sv_array2("PBCH_SCR_J", 5, js, A - 1),
        sv_array("PBCH_M", 5, ms),
        "",
        "  // c(n) = PBCH_CHIP_X1[n] ^ ^(PBCH_CHIP_NID[n] & N_ID) for c_init = N_ID",
        f"  localparam logic [{CHIPS - 1}:0] PBCH_CHIP_X1 = {CHIPS}'h{chip_x1:0{(CHIPS + 3) // 4}x};",
        sv_array("PBCH_CHIP_NID", nid_w, chip_nid, "h"),
        "",
        "  // Gold states at chip 1600 + 864 v, bit i = x(1600 + 864 v + i)",
        sv_array("PBCH_X1_ADV", 31, x1_adv, "h"),
        "  // x2 state contributed by N_ID bit b",
        sv_array2("PBCH_X2_ADV", 31, x2_adv, "cmr_pkg::NID_W - 1"),
        "",
        "  // u index of CRC-input position m in the K = 56, N = 512 code",
        sv_array("PBCH_U_POS", 9, u_of[:A]),
        "  // Syndrome column of c_m, CRC bit p_j in bit j, no leading ones",
        sv_array("PBCH_CRC_COL", 24, cols, "h"),
        "  // Row of G_N at PBCH_U_POS[m], bit x = codeword position x",
        sv_array("PBCH_GN_ROW", N, rows[:A], "h"),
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
