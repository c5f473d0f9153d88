"""CRC tracker: running syndrome, alive flag and RNTI hypotheses per path slot."""

import numpy as np

from .crc import CRC_PLAIN
from .tables import CRC_LEN

LMAX = 16


def start(crc_init, rnti_mask, slots=LMAX):
    """Tracker state at job start: slot 0 occupied and alive, the rest empty."""
    state = {
        "occupied": np.zeros(slots, dtype=int),
        "syndrome": np.zeros(slots, dtype=np.int64),
        "alive": np.zeros(slots, dtype=int),
        "mask": np.zeros(slots, dtype=int),
    }
    state["occupied"][0] = 1
    state["syndrome"][0] = crc_init
    state["alive"][0] = 1
    state["mask"][0] = rnti_mask
    return state


def check_row(syndrome, alive, mask, row, rntis):
    """Apply the check of CRC row `row` to one path. Returns (alive, mask)."""
    bit = (syndrome >> row) & 1
    if row < CRC_PLAIN:
        if bit:
            alive = 0
        return alive, mask
    for h in range(len(rntis)):
        if (mask >> h) & 1 and ((rntis[h] >> (CRC_LEN - 1 - row)) & 1) != bit:
            mask &= ~(1 << h)
    if mask == 0:
        alive = 0
    return alive, mask


def event(state, parents, occupied, k0, bits, crc_col, pi, a, rntis):
    """One node event.

    parents[r]: slot before the node from which new slot r descends
    occupied[r]: new slot r occupied
    k0: decoding index of the node's first information bit
    bits[r]: the node's information bits of new slot r (list of 0/1, n entries)
    crc_col, pi: code tables by decoding index, a: payload size
    rntis: the eight RNTI register values of the job's context

    Returns the new state, with as many slots as occupied has. Unoccupied
    slots come out with zero syndrome, alive and mask.
    """
    slots = len(occupied)
    new = {key: np.zeros(slots, dtype=value.dtype) for key, value in state.items()}
    for r in range(slots):
        if not occupied[r]:
            continue
        p = parents[r]
        syndrome = int(state["syndrome"][p])
        alive = int(state["alive"][p])
        mask = int(state["mask"][p])

        # syndrome update
        for j, bit in enumerate(bits[r]):
            if bit:
                syndrome ^= int(crc_col[k0 + j])

        # CRC rows decided in this node
        # A dead path keeps narrowing its mask, because the rule makes no
        # exception for it. Only the reported mask of dead slots depends on this.
        for j in range(len(bits[r])):
            row = int(pi[k0 + j]) - a
            if row >= 0:
                alive, mask = check_row(syndrome, alive, mask, row, rntis)

        new["occupied"][r] = 1
        new["syndrome"][r] = syndrome
        new["alive"][r] = alive
        new["mask"][r] = mask
    return new


def any_alive(state):
    return bool(np.any(state["alive"][state["occupied"] == 1]))
