#!/usr/bin/env python3
"""Writes the path sorter's unit test cases with their expected survivors."""

import argparse
import os
import random

LMAX = 8
NUM_CAND = 2 * LMAX
PM_MAX = (1 << 12) - 1
PEN_MAX = (1 << 16) - 1
LIST_CODES = {2: 1, 4: 2, 8: 3}


def list_size(code):
    return {1: 2, 2: 4}.get(code, 8)


def select(metrics, occupied, cand_valid, penalties, size):
    """Survivors, their normalized metrics and the best candidate metric."""
    taking = [c for c in range(NUM_CAND)
              if cand_valid[c] and occupied[c // 2] and c // 2 < size]
    cand_metric = {c: metrics[c // 2] + penalties[c] for c in taking}
    order = sorted(taking, key=lambda c: (cand_metric[c], c))
    survivors = order[:min(size, len(order))]
    best = cand_metric[survivors[0]] if survivors else 0
    normalized = [min(cand_metric[c] - best, PM_MAX) for c in survivors]
    return survivors, normalized, best


def case_line(code, metrics, occupied, cand_valid, penalties):
    survivors, normalized, best = select(metrics, occupied, cand_valid, penalties,
                                         list_size(code))
    surv_valid = sum(1 << r for r in range(len(survivors)))
    cands = survivors + [0] * (LMAX - len(survivors))
    norms = list(normalized) + [0] * (LMAX - len(normalized))
    fields = [f"{code:x}", f"{bits(occupied):02x}", f"{bits(cand_valid):04x}"]
    fields += [f"{m:03x}" for m in metrics]
    fields += [f"{p:04x}" for p in penalties]
    fields += [f"{surv_valid:02x}"]
    fields += [f"{c:x}" for c in cands]
    fields += [f"{n:03x}" for n in norms]
    fields += [f"{best:05x}"]
    return " ".join(fields)


def bits(flags):
    return sum(1 << i for i, f in enumerate(flags) if f)


def full_list(size):
    return [s < size for s in range(LMAX)]


def directed():
    cases = []
    for size in (2, 4, 8):
        code = LIST_CODES[size]
        # All tied at zero: index order decides
        cases.append((code, [0] * LMAX, full_list(size), [True] * NUM_CAND, [0] * NUM_CAND))
        # Everything occupied and valid, slots past L must not take part
        cases.append((code, [5] * LMAX, [True] * LMAX, [True] * NUM_CAND,
                      [NUM_CAND - c for c in range(NUM_CAND)]))
        # No candidate at all
        cases.append((code, [0] * LMAX, [False] * LMAX, [True] * NUM_CAND, [0] * NUM_CAND))
        cases.append((code, [0] * LMAX, full_list(size), [False] * NUM_CAND, [0] * NUM_CAND))
        # Exactly one candidate, the last one inside L
        valid = [c == 2 * size - 1 for c in range(NUM_CAND)]
        cases.append((code, [7] * LMAX, full_list(size), valid, [3] * NUM_CAND))
        # Fewer candidates than L
        valid = [c % 4 == 1 for c in range(NUM_CAND)]
        cases.append((code, [100 * s for s in range(LMAX)], full_list(size), valid,
                      [1] * NUM_CAND))
        # Largest sums, where 12-bit metrics would have saturated
        cases.append((code, [PM_MAX] * LMAX, full_list(size), [True] * NUM_CAND,
                      [PEN_MAX - (c % 3) for c in range(NUM_CAND)]))
        # Normalized metric past 12 bits saturates
        penalties = [0 if c == 3 else 5580 + c for c in range(NUM_CAND)]
        cases.append((code, [0] * LMAX, full_list(size), [True] * NUM_CAND, penalties))
        # Ties across slots between the penalty and the parent metric
        metrics = [10 * (LMAX - s) for s in range(LMAX)]
        penalties = [10 * (c // 2) + (c % 2) * 10 for c in range(NUM_CAND)]
        cases.append((code, metrics, full_list(size), [True] * NUM_CAND, penalties))
        # Unoccupied slots inside L
        occupied = [s % 2 == 0 and s < size for s in range(LMAX)]
        cases.append((code, [1] * LMAX, occupied, [True] * NUM_CAND,
                      [c for c in range(NUM_CAND)]))
    # Reserved list code behaves as eight
    cases.append((0, [0] * LMAX, [True] * LMAX, [True] * NUM_CAND,
                  [(c * 7) % 5 for c in range(NUM_CAND)]))
    return cases


def random_cases(rng, count, sizes, narrow):
    cases = []
    for _ in range(count):
        size = rng.choice(sizes)
        code = LIST_CODES[size]
        mode = rng.random()
        if narrow:
            metrics = [rng.randrange(4) for _ in range(LMAX)]
            penalties = [rng.randrange(4) for _ in range(NUM_CAND)]
        elif mode < 0.3:
            metrics = [rng.randrange(PM_MAX + 1) for _ in range(LMAX)]
            penalties = [rng.randrange(PEN_MAX + 1) for _ in range(NUM_CAND)]
        elif mode < 0.6:
            metrics = [rng.randrange(64) for _ in range(LMAX)]
            penalties = [rng.choice([0, 0, rng.randrange(64), rng.randrange(PEN_MAX + 1)])
                         for _ in range(NUM_CAND)]
        else:
            metrics = [rng.choice([0, PM_MAX, rng.randrange(PM_MAX + 1)]) for _ in range(LMAX)]
            penalties = [rng.choice([0, 4095, 5580, PEN_MAX, rng.randrange(8192)])
                         for _ in range(NUM_CAND)]
        occupied = [rng.random() < 0.85 for _ in range(LMAX)]
        cand_valid = [rng.random() < 0.8 for _ in range(NUM_CAND)]
        cases.append((code, metrics, occupied, cand_valid, penalties))
    return cases


def write(path, cases):
    with open(path, "w") as handle:
        handle.write(f"{len(cases):x}\n")
        for case in cases:
            handle.write(case_line(*case) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    write(os.path.join(args.out, "directed.txt"), directed())
    write(os.path.join(args.out, "ties.txt"), random_cases(rng, 3000, [2, 4, 8], True))
    for size in (2, 4, 8):
        write(os.path.join(args.out, f"random_l{size}.txt"),
              random_cases(rng, 3000, [size], False))
    write(os.path.join(args.out, "mixed.txt"), random_cases(rng, 5000, [2, 4, 8], False))


if __name__ == "__main__":
    main()
