"""Polar code construction for one job (3GPP TS 38.212 sections 5.3.1, 5.3.1.2 and 5.4.1)."""

import numpy as np

from . import crc
from .tables import CRC_LEN, N_MAX, crc_interleaver, reliability, subblock_indices

N_LOG_MIN = 5
N_LOG_MAX = 9
N_LOG_MAX_UPLINK = 10
SPECIAL_MAX = 32

NODE_R0 = 0
NODE_R1 = 1
NODE_REP = 2
NODE_SPC = 3
NODE_PC = 4
NODE_NAMES = {NODE_R0: "R0", NODE_R1: "R1", NODE_REP: "REP", NODE_SPC: "SPC", NODE_PC: "PC"}

REPETITION = "repetition"
PUNCTURING = "puncturing"
SHORTENING = "shortening"


def n_log(k, e, n_max=N_LOG_MAX):
    """log2 N for K bits into E soft bits, TS 38.212 section 5.3.1 (n_max 9 on the downlink)."""
    ceil_log_e = (e - 1).bit_length()
    if 8 * e <= 9 * (1 << (ceil_log_e - 1)) and 16 * k < 9 * e:
        n1 = ceil_log_e - 1
    else:
        n1 = ceil_log_e
    n2 = (8 * k - 1).bit_length()
    return max(min(n1, n2, n_max), N_LOG_MIN)


def mode(k, e, n):
    """Rate matching mode of TS 38.212 section 5.4.1.2."""
    if e >= n:
        return REPETITION
    if 16 * k <= 7 * e:
        return PUNCTURING
    return SHORTENING


def prefrozen_set(k, e, n):
    """Sorted u indices frozen by rate matching (Q_F,tmp of TS 38.212 section 5.3.1.2)."""
    how = mode(k, e, n)
    if how == REPETITION:
        return np.zeros(0, dtype=int)
    pattern = subblock_indices(n)
    if how == SHORTENING:
        return np.unique(pattern[e:])
    if 4 * e >= 3 * n:
        low = -(-(3 * n - 2 * e) // 4)
    else:
        low = -(-(9 * n - 4 * e) // 16)
    return np.unique(np.concatenate([pattern[: n - e], np.arange(low)]))


def information_set(k, e, n):
    """Sorted u indices of the K information bits."""
    prefrozen = set(prefrozen_set(k, e, n).tolist())
    order = [q for q in reliability(n) if q not in prefrozen]
    if len(order) < k:
        raise ValueError(f"K = {k} does not fit N = {n}, E = {e}")
    return np.sort(np.array(order[len(order) - k:], dtype=int))


def frozen_mask(k, e, n):
    """Length-N array, 1 where the u index is frozen (pre-frozen included)."""
    frozen = np.ones(n, dtype=int)
    frozen[information_set(k, e, n)] = 0
    return frozen


def classify(frozen, start, size):
    """Node kind of the subtree [start, start + size), or None when it must be split."""
    part = frozen[start:start + size]
    information = size - int(part.sum())
    if information == 0:
        return NODE_R0
    if information == size and size <= SPECIAL_MAX:
        return NODE_R1
    if information == 1 and part[-1] == 0 and 2 <= size <= SPECIAL_MAX:
        return NODE_REP
    if information == size - 1 and part[0] == 1 and 4 <= size <= SPECIAL_MAX:
        return NODE_SPC
    return None


def node_list(frozen, parity=None):
    """Leaves of the pruned tree in decoding order, as (kind, size_log, start, k0) tuples.

    parity marks the PC positions, which are frozen in frozen. A subtree that
    holds one is split down to it, and the position becomes a PC leaf.
    """
    frozen = np.asarray(frozen, dtype=int)
    parity = np.zeros(len(frozen), dtype=int) if parity is None else np.asarray(parity, dtype=int)
    nodes = []

    def walk(start, size_log):
        size = 1 << size_log
        if parity[start:start + size].any():
            kind = NODE_PC if size == 1 else None
        else:
            kind = classify(frozen, start, size)
        if kind is None:
            walk(start, size_log - 1)
            walk(start + size // 2, size_log - 1)
        else:
            k0 = int(start - frozen[:start].sum())
            nodes.append((kind, size_log, start, k0))

    walk(0, len(frozen).bit_length() - 1)
    return nodes


def node_bits(kind, size_log):
    """Number of information bits in a node."""
    size = 1 << size_log
    return {NODE_R0: 0, NODE_R1: size, NODE_REP: 1, NODE_SPC: size - 1, NODE_PC: 0}[kind]


def pi_table(k):
    """pi[k'] for every decoding index: position of that bit in c = [a, p]."""
    return crc_interleaver(k)


def payload_column(a, i):
    """Syndrome column (row j at bit j) of payload bit a_i for payload size a."""
    unit = np.zeros(a, dtype=int)
    unit[i] = 1
    return crc.rows_to_int(crc.register_to_bits(crc.crc24c_register(unit)))


def crc_col_table(a):
    """Syndrome column of each information bit, in decoding order."""
    columns = []
    for position in pi_table(a + CRC_LEN):
        if position < a:
            columns.append(payload_column(a, int(position)))
        else:
            columns.append(1 << int(position - a))
    return np.array(columns, dtype=np.int64)


def crc_init(a):
    """Syndrome contribution of the 24 leading ones for payload size a."""
    message = np.concatenate([np.ones(CRC_LEN, dtype=int), np.zeros(a, dtype=int)])
    return crc.rows_to_int(crc.register_to_bits(crc.crc24c_register(message)))


def construct(a, e):
    """Every code table of a job with payload size a and E = e soft bits."""
    k = a + CRC_LEN
    size_log = n_log(k, e)
    n = 1 << size_log
    frozen = frozen_mask(k, e, n)
    return {
        "a": a,
        "k": k,
        "e": e,
        "n_log": size_log,
        "n": n,
        "mode": mode(k, e, n),
        "prefrozen": prefrozen_set(k, e, n),
        "info_set": information_set(k, e, n),
        "frozen": frozen,
        "nodes": node_list(frozen),
        "pi": pi_table(k),
        "crc_col": crc_col_table(a),
        "crc_init": crc_init(a),
    }


def frozen_mask_512(frozen):
    """Frozen mask padded to 512 u indices. Indices at N and above read as frozen."""
    padded = np.ones(N_MAX, dtype=int)
    padded[: len(frozen)] = frozen
    return padded


# Uplink control information (TS 38.212 sections 5.3.1.2, 6.3.1.2 and 6.3.1.3.1)

UCI_A_MIN = 12
UCI_K_MAX = 164
UCI_E_MAX = 8192
UCI_N_MAX = 512
PC_PERIOD = 5


def uci_params(a, e):
    """CRC length, K, n_PC, n_PC^wm and n of a UCI of a payload bits in e soft bits."""
    crc_len = 6 if a <= 19 else 11
    k = a + crc_len
    n_pc = 3 if 18 <= k <= 25 else 0
    n_pc_wm = 1 if n_pc and e - k + 3 > 192 else 0
    return {"a": a, "e": e, "crc_len": crc_len, "k": k, "n_pc": n_pc, "n_pc_wm": n_pc_wm,
            "n_log": n_log(k, e, N_LOG_MAX_UPLINK)}


def uci_out_of_range(a, e):
    """Reason a UCI cannot be decoded by the core, or None. N is computed only
    once the other rules hold, because the rule of N has no value at E = 1."""
    if a < UCI_A_MIN:
        return "A below 12"
    if e > UCI_E_MAX:
        return "E above 8192"
    k = a + (6 if a <= 19 else 11)
    if k > UCI_K_MAX:
        return "K above 164"
    if k + (3 if 18 <= k <= 25 else 0) > e:
        return "K + n_PC above E"
    if (1 << uci_params(a, e)["n_log"]) > UCI_N_MAX:
        return "N above 512"
    return None


def row_weight(u):
    return 1 << bin(u).count("1")


def uci_positions(k, e, n, n_pc, n_pc_wm):
    """(information positions, PC positions), both sorted u indices."""
    prefrozen = set(prefrozen_set(k, e, n).tolist())
    order = [int(q) for q in reliability(n) if q not in prefrozen]
    if len(order) < k + n_pc:
        raise ValueError(f"K + n_PC = {k + n_pc} does not fit N = {n}, E = {e}")
    chosen = order[len(order) - k - n_pc:]
    parity = chosen[: n_pc - n_pc_wm]
    if n_pc_wm:
        # most reliable first, so min() keeps the most reliable of equal weight
        parity.append(min(reversed(chosen[n_pc:]), key=row_weight))
    information = sorted(set(chosen) - set(parity))
    return np.array(information, dtype=int), np.array(sorted(parity), dtype=int)


def uci_crc_col_table(a):
    """Syndrome column (row j at bit j) of each information bit, natural order."""
    poly, length = crc.uci_poly(a)
    columns = []
    for i in range(a):
        unit = np.zeros(a, dtype=int)
        unit[i] = 1
        register = crc.crc_register(unit, poly, length)
        columns.append(sum(((register >> (length - 1 - j)) & 1) << j for j in range(length)))
    columns += [1 << j for j in range(length)]
    return np.array(columns, dtype=np.int64)


def pc_class_masks(information, parity):
    """For each PC position, the information bits (mask over decoding index) below it
    in its class modulo 5."""
    return [sum(1 << index for index, u in enumerate(information)
                if u < position and (position - u) % PC_PERIOD == 0)
            for position in parity]


def construct_uci(a, e):
    """Every code table of a UCI job. Same keys as construct(), plus the PC fields."""
    params = uci_params(a, e)
    k = params["k"]
    n = 1 << params["n_log"]
    information, parity = uci_positions(k, e, n, params["n_pc"], params["n_pc_wm"])
    frozen = np.ones(n, dtype=int)
    frozen[information] = 0
    pc_mask = np.zeros(n, dtype=int)
    pc_mask[parity] = 1
    params.update({
        "n": n,
        "mode": mode(k, e, n),
        "prefrozen": prefrozen_set(k, e, n),
        "info_set": information,
        "pc_pos": parity,
        "pc_class": pc_class_masks(information, parity),
        "frozen": frozen,
        "pc_mask": pc_mask,
        "nodes": node_list(frozen, pc_mask),
        "pi": np.arange(k),
        "crc_col": uci_crc_col_table(a),
        "crc_init": 0,
    })
    return params
