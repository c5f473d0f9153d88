"""Path sorter: L of 2L candidates on (metric, candidate index)."""

PM_MAX = 4095


def sat12(value):
    return min(max(value, 0), PM_MAX)


def candidate_metrics(metrics, occupied, cand_valid, penalties, list_size):
    """{c: metric} for every candidate that takes part in the sort."""
    taking_part = {}
    for c in range(len(cand_valid)):
        slot = c // 2
        if cand_valid[c] and occupied[slot] and slot < list_size:
            taking_part[c] = int(metrics[slot]) + int(penalties[c])
    return taking_part


def select(metrics, occupied, cand_valid, penalties, list_size):
    """Sort one decision.

    metrics: stored 12-bit metric per path slot
    occupied: occupied flag per path slot
    cand_valid, penalties: per candidate c = 2 * slot + choice, two per slot
    list_size: L (2, 4, 8 or 16), at most the number of slots given

    Returns (survivors, new_metrics, best): survivors lists the candidate
    index of survivor r in rank order (survivor r takes path slot r),
    new_metrics[r] = sat12(candidate metric - best), and best is the smallest
    candidate metric (0 when no candidate takes part).
    """
    if len(cand_valid) != 2 * len(metrics) or list_size > len(metrics):
        raise ValueError("sorter inputs need two candidates per slot and L slots or more")
    taking_part = candidate_metrics(metrics, occupied, cand_valid, penalties, list_size)
    ranked = sorted(taking_part, key=lambda c: (taking_part[c], c))
    survivors = ranked[:list_size]
    best = taking_part[survivors[0]] if survivors else 0
    new_metrics = [sat12(taking_part[c] - best) for c in survivors]
    return survivors, new_metrics, best
