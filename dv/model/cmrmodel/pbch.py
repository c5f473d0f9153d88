"""PBCH path: payload generation, scrambling and encoding of TS 38.212 section 7.1 and
TS 38.211 section 7.3.3, known-bit tables and the decoder's view of a PBCH job.

Payload, mask and value integers carry a_i in bit i. lmax is the register code
(0 = L_max 4, 1 = L_max 8, 2 = L_max 64).
"""

from functools import lru_cache
from types import SimpleNamespace

import numpy as np

from . import construct, crc, decoder, float_scl
from . import encode as polar
from .tables import CRC_LEN, subblock_indices

A = 32
K = A + CRC_LEN
E = 864
N_LOG = 9
N = 1 << N_LOG
CHIP_COUNT = 116
NC = 1600
N_ID_MAX = 1007

LMAX_4 = 0
LMAX_8 = 1
LMAX_64 = 2
LMAX_CODES = (LMAX_4, LMAX_8, LMAX_64)

# payload bits by role
SFN_MSB = tuple(range(1, 7))
SFN_LSB = (24, 25, 26, 27)
SFN_3RD = 25
SFN_2ND = 26
HALF_FRAME = 28
BLOCK_BITS = (29, 30, 31)
SFN_BITS = SFN_MSB + SFN_LSB

# interleaving pattern G(j), TS 38.212 table 7.1.1-1
G_TABLE = (16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
           9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31)


def _g_perm():
    # TS 38.212 section 7.1.1: SFN bits from j = 0, the half-frame bit at 10,
    # a_29..a_31 from 11 and every other bit from 14
    j_sfn, j_block, j_other = 0, 11, 14
    perm = []
    for i in range(A):
        if i in SFN_BITS:
            perm.append(G_TABLE[j_sfn])
            j_sfn += 1
        elif i == HALF_FRAME:
            perm.append(G_TABLE[10])
        elif i in BLOCK_BITS:
            perm.append(G_TABLE[j_block])
            j_block += 1
        else:
            perm.append(G_TABLE[j_other])
            j_other += 1
    return perm


G_PERM = _g_perm()
G_INVERSE = [G_PERM.index(m) for m in range(A)]


def bit(value, i):
    return (int(value) >> i) & 1


def to_bits(value, count=A):
    return [bit(value, i) for i in range(count)]


def from_bits(bits):
    return int(sum(int(b) << i for i, b in enumerate(bits)))


def v_effective(v, lmax):
    """SSB index LSBs used for the second scrambling: bit 2 cleared at L_max 4."""
    return int(v) & (3 if lmax == LMAX_4 else 7)


def unscrambled(lmax):
    """Payload indices that the first scrambling leaves alone."""
    if lmax not in LMAX_CODES:
        raise ValueError("LMAX code must be 0, 1 or 2")
    bits = {SFN_3RD, SFN_2ND, HALF_FRAME}
    if lmax == LMAX_64:
        bits |= set(BLOCK_BITS)
    return bits


def m_step(lmax):
    """M of TS 38.212 section 7.1.2."""
    return A - 6 if lmax == LMAX_64 else A - 3


def gold(c_init, count, offset=0):
    """c(offset..offset+count-1) of TS 38.211 section 5.2.1."""
    return list(_gold(int(c_init), int(count), int(offset)))


@lru_cache(maxsize=256)
def _gold(c_init, count, offset):
    length = NC + offset + count
    x1 = np.zeros(length + 31, dtype=np.uint8)
    x2 = np.zeros(length + 31, dtype=np.uint8)
    x1[0] = 1
    for n in range(31):
        x2[n] = (int(c_init) >> n) & 1
    for n in range(length):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    start = NC + offset
    return tuple(int(v) for v in x1[start:start + count] ^ x2[start:start + count])


def chips(n_id, count=CHIP_COUNT):
    """c(0..count-1) with c_init = N_ID."""
    return gold(n_id, count)


def second_chips(n_id, v, count=E):
    """c(864 v + i) with c_init = N_ID, the second scrambling (TS 38.211 section 7.3.3.1)."""
    return gold(n_id, count, E * int(v))


def chip_index(lmax, v_prime):
    """{CRC-input position: index n of its first-scrambling chip c(n)} over scrambled positions."""
    skip = {G_PERM[i] for i in unscrambled(lmax)}
    index = {}
    j = 0
    for m in range(A):
        if m not in skip:
            index[m] = v_prime * m_step(lmax) + j
            j += 1
    return index


def interleave_payload(payload):
    """a' with a'_G(i) = a_i, as a bit list."""
    a = to_bits(payload)
    out = [0] * A
    for i in range(A):
        out[G_PERM[i]] = a[i]
    return out


def crc_input(payload, n_id, lmax):
    """Scrambled, interleaved bits c_0..c_31 (TS 38.212 sections 7.1.1 and 7.1.2)."""
    a_prime = interleave_payload(payload)
    v_prime = 2 * bit(payload, SFN_3RD) + bit(payload, SFN_2ND)
    sequence = chips(n_id)
    for m, n in chip_index(lmax, v_prime).items():
        a_prime[m] ^= sequence[n]
    return a_prime


def attach(c32):
    """c_0..c_55: CRC24C of the 32 bits with no leading ones, appended."""
    parity = crc.register_to_bits(crc.crc24c_register(c32))
    return np.concatenate([np.asarray(c32, dtype=int), parity])


def crc_ok(c56):
    c56 = np.asarray(c56, dtype=int)
    return bool(np.array_equal(attach(c56[:A])[A:], c56[A:]))


def base_code():
    return construct.construct(A, E)


def encode_steps(payload, n_id, lmax, v):
    """Every step of the BCH and PBCH chain for one block."""
    code = base_code()
    c32 = crc_input(payload, n_id, lmax)
    c = attach(c32)
    u = polar.place(polar.interleave(c), code)
    x = polar.polar_transform(u)
    y = polar.subblock_interleave(x)
    rate_matched = polar.bit_select(y, K, E)
    sent = rate_matched ^ np.array(second_chips(n_id, v_effective(v, lmax)), dtype=int)
    return {"c32": c32, "c": c, "u": u, "x": x, "e_bits": rate_matched, "sent": sent}


def encode(payload, n_id, lmax, v):
    """864 channel bits after the second scrambling."""
    return encode_steps(payload, n_id, lmax, v)["sent"]


def llrs(soft864, n_id, v):
    """Channel LLR buffer (512 entries) that rate recovery writes for a PBCH job, before any flip.

    v is the effective v. Soft bits are clamped to -31..31, negated where
    c(864 v + i) = 1 and added at codeword position J(i mod 512), saturating to
    -127..127 after every addition.
    """
    soft = np.asarray(soft864, dtype=np.int64)
    if len(soft) != E:
        raise ValueError("expected 864 soft bits")
    values = np.clip(soft, -31, 31)
    values = np.where(np.array(second_chips(n_id, v)) == 1, -values, values)
    pattern = subblock_indices(N)
    buffer = np.zeros(N, dtype=np.int64)
    for i, value in enumerate(values):
        x = pattern[i % N]
        buffer[x] = min(max(buffer[x] + value, -127), 127)
    return buffer


def float_llrs(llr864, n_id, v):
    """Unquantized counterpart of llrs(): second descrambling and repetitions summed."""
    llr = np.asarray(llr864, dtype=float)
    llr = np.where(np.array(second_chips(n_id, v)) == 1, -llr, llr)
    buffer = np.zeros(N)
    np.add.at(buffer, subblock_indices(N)[np.arange(E) % N], llr)
    return buffer


def known_setup(n_id, lmax, mask, kval):
    """Applied mask, known CRC-input positions and their transmitted values.

    The whole mask applies when a_25 and a_26 are both in it, else only the
    mask bits of unscrambled payload bits.
    """
    mask = int(mask) & 0xFFFFFFFF
    kval = int(kval) & 0xFFFFFFFF
    free = unscrambled(lmax)
    if bit(mask, SFN_3RD) and bit(mask, SFN_2ND):
        applied = mask
        v_prime = 2 * bit(kval, SFN_3RD) + bit(kval, SFN_2ND)
        index = chip_index(lmax, v_prime)
        sequence = chips(n_id)
    else:
        applied = mask & sum(1 << i for i in free)
        v_prime = None
        index = {}
        sequence = []
    known_pos = 0
    known_bits = 0
    for i in range(A):
        if not bit(applied, i):
            continue
        m = G_PERM[i]
        value = bit(kval, i)
        if i not in free:
            value ^= sequence[index[m]]
        known_pos |= 1 << m
        known_bits |= value << m
    return {"applied_mask": applied, "known_pos": known_pos, "known_bits": known_bits,
            "v_prime": v_prime}


def tables(n_id, lmax, mask, kval):
    """Code constructor outputs of a PBCH job.

    Same keys as construct.construct(). frozen, info_set and nodes use the
    extended frozen map, and pi and crc_col run over the decoding indices of
    the information bits that are not known, so k is 56 less the known count.
    crc_init is the XOR of the CRC columns of the known bits sent as 1. flip is
    s = u_known G_N by codeword position. pbch_buf holds lmax, the applied
    mask, known_pos, known_bits and the chips c(0..115) as an integer.
    """
    setup = known_setup(n_id, lmax, mask, kval)
    code = base_code()
    frozen = np.array(code["frozen"], dtype=int)
    u_known = np.zeros(N, dtype=int)
    pi = []
    crc_col = []
    crc_init = 0
    for k, (position, u_index) in enumerate(zip(code["pi"], code["info_set"])):
        position = int(position)
        if position < A and bit(setup["known_pos"], position):
            frozen[u_index] = 1
            value = bit(setup["known_bits"], position)
            u_known[u_index] = value
            if value:
                crc_init ^= construct.payload_column(A, position)
            continue
        pi.append(position)
        crc_col.append(construct.payload_column(A, position) if position < A
                       else 1 << (position - A))
    flip = polar.polar_transform(u_known)
    return {
        "a": A,
        "k": len(pi),
        "e": E,
        "n_log": N_LOG,
        "n": N,
        "mode": construct.REPETITION,
        "prefrozen": code["prefrozen"],
        "info_set": np.flatnonzero(frozen == 0),
        "frozen": frozen,
        "nodes": construct.node_list(frozen),
        "pi": np.array(pi, dtype=int),
        "crc_col": np.array(crc_col, dtype=np.int64),
        "crc_init": crc_init,
        "flip": [int(s) for s in flip],
        "u_known": u_known,
        "setup": setup,
        "pbch_buf": {
            "lmax": lmax,
            "mask": setup["applied_mask"],
            "known_pos": setup["known_pos"],
            "known_bits": setup["known_bits"],
            "chips": from_bits(chips(n_id)),
        },
    }


def restore(info_bits, tabs):
    """c_0..c_55 from one path's decided bits (decoding order) and the known bits."""
    c = np.zeros(K, dtype=int)
    c[tabs["pi"]] = np.asarray(info_bits, dtype=int)[: len(tabs["pi"])]
    buf = tabs["pbch_buf"]
    for m in range(A):
        if bit(buf["known_pos"], m):
            c[m] = bit(buf["known_bits"], m)
    return c


def descramble(c32, lmax, sequence):
    """Payload integer from the 32 CRC-input bits: v' from a_25 and a_26, first
    scrambling and G undone. sequence is c(0..115) as a list."""
    c32 = [int(b) for b in c32]
    v_prime = 2 * c32[G_PERM[SFN_3RD]] + c32[G_PERM[SFN_2ND]]
    for m, n in chip_index(lmax, v_prime).items():
        c32[m] ^= sequence[n]
    return from_bits(c32[G_PERM[i]] for i in range(A))


def extract(info_bits, tabs):
    """Payload integer of one path: restore, v', first descrambling, G^-1."""
    buf = tabs["pbch_buf"]
    c = restore(info_bits, tabs)
    return descramble(c[:A], buf["lmax"], to_bits(buf["chips"], CHIP_COUNT))


def decode(soft864, n_id, lmax, v, mask, kval, list_size=8, et_en=0, trace=None):
    """Decode one PBCH job as the pipeline does.

    Rate recovery with the second descrambling, the flip s on the channel LLRs,
    the bit-exact SCL core on the extended frozen map with one RNTI hypothesis
    of value 0, then the result unit. The result carries found, payload,
    metric, applied_mask and v (effective), and for the unit tests slot (the
    chosen path slot or None), c (its 56 restored bits), v_prime (read from
    c), info (per-slot decided bits in decoding order), report (the core
    report), tabs, channel (before the flip) and flipped (as the core reads it).
    """
    v = v_effective(v, lmax)
    tabs = tables(n_id, lmax, mask, kval)
    channel = llrs(soft864, n_id, v)
    flipped = np.where(np.array(tabs["flip"]) == 1, -channel, channel)
    report = decoder.decode(flipped, tabs, 0x01, [0] * 8, list_size, et_en, trace)
    live = [s for s in range(decoder.LMAX) if report["occupied"][s] and report["alive"][s]]
    result = SimpleNamespace(
        found=False, payload=0, metric=0, applied_mask=tabs["setup"]["applied_mask"], v=v,
        slot=None, c=None, v_prime=None, info=report["info"], report=report, tabs=tabs, channel=channel,
        flipped=flipped)
    if live:
        slot = min(live, key=lambda s: (report["metric"][s], s))
        result.found = True
        result.slot = slot
        result.c = restore(report["info"][slot], tabs)
        result.v_prime = 2 * int(result.c[G_PERM[SFN_3RD]]) + int(result.c[G_PERM[SFN_2ND]])
        result.payload = extract(report["info"][slot], tabs)
        result.metric = min(report["offset"] + report["metric"][slot], decoder.METRIC_OUT_MAX)
    return result


def float_decode(llr512, n_id, lmax, mask, kval, list_size=8):
    """Float CA-SCL with the known u positions frozen at their transmitted values
    in the ordinary domain (no flip). Returns (found, payload)."""
    setup = known_setup(n_id, lmax, mask, kval)
    code = base_code()
    frozen = np.array(code["frozen"], dtype=int)
    values = np.zeros(N, dtype=int)
    for position, u_index in zip(code["pi"], code["info_set"]):
        if position < A and bit(setup["known_pos"], int(position)):
            frozen[u_index] = 1
            values[u_index] = bit(setup["known_bits"], int(position))
    paths, _ = float_scl.decode(np.asarray(llr512, dtype=float)[:N], frozen, list_size, values)
    sequence = chips(n_id)
    for path in paths:
        c = np.zeros(K, dtype=int)
        c[code["pi"]] = path[code["info_set"]]
        if crc_ok(c):
            return True, descramble(c[:A], lmax, sequence)
    return False, 0
