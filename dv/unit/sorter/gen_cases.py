#!/usr/bin/env python3
"""Writes the path sorter's unit test cases with their expected survivors from the reference model."""

import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

try:
    from cmrmodel import sorter as model
except ImportError as error:
    sys.exit(f"gen_cases: the reference model cmrmodel.sorter cannot be imported ({error})")

LMAX = 16
NUM_CAND = 2 * LMAX
PM_MAX = (1 << 12) - 1
PEN_MAX = (1 << 16) - 1
LIST_CODES = {2: 1, 4: 2, 8: 3, 16: 4}

# The cases of list sizes up to 8 are drawn on eight slots, as before the list
# size of 16, and the slots above are then filled from a generator of their own.
# Every such case keeps its draw and its expected survivors.
SHORT_SLOTS = 8
SHORT_CAND = 2 * SHORT_SLOTS


def list_size(code):
    return {1: 2, 2: 4, 4: 16}.get(code, 8)


def select(code, metrics, occupied, cand_valid, penalties):
    """Survivors, their normalized metrics and the best candidate metric."""
    return model.select(metrics, occupied, cand_valid, penalties, list_size(code))


def case_line(code, metrics, occupied, cand_valid, penalties):
    survivors, normalized, best = select(code, metrics, occupied, cand_valid, penalties)
    surv_valid = sum(1 << r for r in range(len(survivors)))
    cands = list(survivors) + [0] * (LMAX - len(survivors))
    norms = list(normalized) + [0] * (LMAX - len(normalized))
    fields = [f"{code:x}", f"{bits(occupied):04x}", f"{bits(cand_valid):08x}"]
    fields += [f"{m:03x}" for m in metrics]
    fields += [f"{p:04x}" for p in penalties]
    fields += [f"{surv_valid:04x}"]
    fields += [f"{c:02x}" for c in cands]
    fields += [f"{n:03x}" for n in norms]
    fields += [f"{best:05x}"]
    return " ".join(fields)


def bits(flags):
    return sum(1 << i for i, f in enumerate(flags) if f)


def full_list(size, slots=LMAX):
    return [s < size for s in range(slots)]


def widen(case, rng):
    """Fills slots 8 to 15 of a case drawn on eight slots with arbitrary values,
    which a list size of 8 or less must leave out of the sort."""
    code, metrics, occupied, cand_valid, penalties = case
    extra = LMAX - SHORT_SLOTS
    wide = (code,
            list(metrics) + [rng.randrange(PM_MAX + 1) for _ in range(extra)],
            list(occupied) + [rng.random() < 0.5 for _ in range(extra)],
            list(cand_valid) + [rng.random() < 0.5 for _ in range(2 * extra)],
            list(penalties) + [rng.choice([0, rng.randrange(PEN_MAX + 1)])
                               for _ in range(2 * extra)])
    if select(*wide) != select(*case):
        sys.exit("gen_cases: slots above the list size changed the model's survivors")
    return wide


def directed_short():
    """Directed cases of list sizes 2, 4 and 8, on eight slots."""
    slots, cands = SHORT_SLOTS, SHORT_CAND
    cases = []
    for size in (2, 4, 8):
        code = LIST_CODES[size]
        # All tied at zero: index order decides
        cases.append((code, [0] * slots, full_list(size, slots), [True] * cands, [0] * cands))
        # Everything occupied and valid, slots past L must not take part
        cases.append((code, [5] * slots, [True] * slots, [True] * cands,
                      [cands - c for c in range(cands)]))
        # No candidate at all
        cases.append((code, [0] * slots, [False] * slots, [True] * cands, [0] * cands))
        cases.append((code, [0] * slots, full_list(size, slots), [False] * cands, [0] * cands))
        # Exactly one candidate, the last one inside L
        valid = [c == 2 * size - 1 for c in range(cands)]
        cases.append((code, [7] * slots, full_list(size, slots), valid, [3] * cands))
        # Fewer candidates than L
        valid = [c % 4 == 1 for c in range(cands)]
        cases.append((code, [100 * s for s in range(slots)], full_list(size, slots), valid,
                      [1] * cands))
        # Largest sums, where 12-bit metrics would have saturated
        cases.append((code, [PM_MAX] * slots, full_list(size, slots), [True] * cands,
                      [PEN_MAX - (c % 3) for c in range(cands)]))
        # Normalized metric past 12 bits saturates
        penalties = [0 if c == 3 else 5580 + c for c in range(cands)]
        cases.append((code, [0] * slots, full_list(size, slots), [True] * cands, penalties))
        # Ties across slots between the penalty and the parent metric
        metrics = [10 * (slots - s) for s in range(slots)]
        penalties = [10 * (c // 2) + (c % 2) * 10 for c in range(cands)]
        cases.append((code, metrics, full_list(size, slots), [True] * cands, penalties))
        # Unoccupied slots inside L
        occupied = [s % 2 == 0 and s < size for s in range(slots)]
        cases.append((code, [1] * slots, occupied, [True] * cands, [c for c in range(cands)]))
    # Reserved list code behaves as eight
    cases.append((0, [0] * slots, [True] * slots, [True] * cands,
                  [(c * 7) % 5 for c in range(cands)]))
    return cases


def directed_16():
    """Directed cases of list size 16."""
    code = LIST_CODES[16]
    full = full_list(16)
    every = [True] * NUM_CAND
    cases = []
    # All tied at zero, and all equal at other values: index order decides
    cases.append((code, [0] * LMAX, full, every, [0] * NUM_CAND))
    cases.append((code, [PM_MAX] * LMAX, full, every, [PEN_MAX] * NUM_CAND))
    cases.append((code, [77] * LMAX, full, every, [300] * NUM_CAND))
    # Equal candidate metrics from unequal parents and penalties
    cases.append((code, [s for s in range(LMAX)], full, every,
                  [LMAX - c // 2 for c in range(NUM_CAND)]))
    # Reversed order, so that survivor r comes from the far end
    cases.append((code, [0] * LMAX, full, every, [NUM_CAND - c for c in range(NUM_CAND)]))
    # No candidate at all
    cases.append((code, [0] * LMAX, [False] * LMAX, every, [0] * NUM_CAND))
    cases.append((code, [0] * LMAX, full, [False] * NUM_CAND, [0] * NUM_CAND))
    # Exactly one candidate, the last one
    valid = [c == NUM_CAND - 1 for c in range(NUM_CAND)]
    cases.append((code, [9] * LMAX, full, valid, [3] * NUM_CAND))
    # Fewer valid candidates than 16, with invalid ones between them
    for step in (2, 3, 4, 5, 7):
        valid = [c % step == 1 for c in range(NUM_CAND)]
        cases.append((code, [100 * s for s in range(LMAX)], full, valid,
                      [(NUM_CAND - c) * 3 for c in range(NUM_CAND)]))
    # Exactly 15, 16 and 17 valid candidates
    for count in (15, 16, 17):
        valid = [c < 2 * count and c % 2 == 0 or c >= NUM_CAND - 2 * (count - 16) and c % 2 == 1
                 for c in range(NUM_CAND)]
        cases.append((code, [5 * s for s in range(LMAX)], full, valid, [c for c in range(NUM_CAND)]))
    # Candidates of the upper path half only
    valid = [c >= NUM_CAND // 2 for c in range(NUM_CAND)]
    cases.append((code, [3] * LMAX, full, valid, [(c * 11) % 17 for c in range(NUM_CAND)]))
    # Largest sums
    cases.append((code, [PM_MAX] * LMAX, full, every, [PEN_MAX - (c % 3) for c in range(NUM_CAND)]))
    # Normalization at the edge of 12 bits: differences of 4094, 4095, 4096 and more
    penalties = [0 if c == 21 else 4094 + c % 4 for c in range(NUM_CAND)]
    cases.append((code, [0] * LMAX, full, every, penalties))
    penalties = [5 if c == 6 else 5 + 4095 + (c % 5) - 2 for c in range(NUM_CAND)]
    cases.append((code, [0] * LMAX, full, every, penalties))
    # Saturation across the 12-bit boundary of the upper candidate metric bits
    metrics = [PM_MAX if s % 2 else 0 for s in range(LMAX)]
    penalties = [PEN_MAX - 4096 * (c % 4) for c in range(NUM_CAND)]
    cases.append((code, metrics, full, every, penalties))
    penalties = [0 if c == 0 else 60000 + c for c in range(NUM_CAND)]
    cases.append((code, [0] * LMAX, full, every, penalties))
    # Ties across slots between the penalty and the parent metric
    metrics = [10 * (LMAX - s) for s in range(LMAX)]
    penalties = [10 * (c // 2) + (c % 2) * 10 for c in range(NUM_CAND)]
    cases.append((code, metrics, full, every, penalties))
    # Unoccupied slots
    occupied = [s % 2 == 0 for s in range(LMAX)]
    cases.append((code, [1] * LMAX, occupied, every, [c for c in range(NUM_CAND)]))
    occupied = [s >= 8 for s in range(LMAX)]
    cases.append((code, [2] * LMAX, occupied, every, [NUM_CAND - c for c in range(NUM_CAND)]))
    return cases


def random_cases(rng, count, sizes, narrow, slots=LMAX, valid_rate=0.8):
    cands = 2 * slots
    cases = []
    for _ in range(count):
        size = rng.choice(sizes)
        code = LIST_CODES[size]
        mode = rng.random()
        if narrow:
            metrics = [rng.randrange(4) for _ in range(slots)]
            penalties = [rng.randrange(4) for _ in range(cands)]
        elif mode < 0.3:
            metrics = [rng.randrange(PM_MAX + 1) for _ in range(slots)]
            penalties = [rng.randrange(PEN_MAX + 1) for _ in range(cands)]
        elif mode < 0.6:
            metrics = [rng.randrange(64) for _ in range(slots)]
            penalties = [rng.choice([0, 0, rng.randrange(64), rng.randrange(PEN_MAX + 1)])
                         for _ in range(cands)]
        else:
            metrics = [rng.choice([0, PM_MAX, rng.randrange(PM_MAX + 1)]) for _ in range(slots)]
            penalties = [rng.choice([0, 4095, 5580, PEN_MAX, rng.randrange(8192)])
                         for _ in range(cands)]
        occupied = [rng.random() < 0.85 for _ in range(slots)]
        cand_valid = [rng.random() < valid_rate for _ in range(cands)]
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
    pad = random.Random(args.seed + 1000)

    # List sizes 2, 4 and 8, drawn as before and widened
    def short(cases):
        return [widen(case, pad) for case in cases]

    write(os.path.join(args.out, "directed.txt"), short(directed_short()))
    write(os.path.join(args.out, "ties.txt"),
          short(random_cases(rng, 3000, [2, 4, 8], True, SHORT_SLOTS)))
    for size in (2, 4, 8):
        write(os.path.join(args.out, f"random_l{size}.txt"),
              short(random_cases(rng, 3000, [size], False, SHORT_SLOTS)))
    mixed = short(random_cases(rng, 5000, [2, 4, 8], False, SHORT_SLOTS))
    write(os.path.join(args.out, "mixed.txt"), mixed)

    # List size 16
    rng16 = random.Random(args.seed + 16)
    write(os.path.join(args.out, "directed_l16.txt"), directed_16())
    write(os.path.join(args.out, "ties_l16.txt"), random_cases(rng16, 3000, [16], True))
    write(os.path.join(args.out, "random_l16.txt"), random_cases(rng16, 3000, [16], False))
    write(os.path.join(args.out, "sparse_l16.txt"),
          random_cases(rng16, 3000, [16], False, valid_rate=0.3))
    mixed_all = random_cases(rng16, 2000, [16], False)
    mixed_all += random_cases(rng16, 2000, [16], True)
    mixed_all += mixed[:3000]
    rng16.shuffle(mixed_all)
    write(os.path.join(args.out, "mixed_all.txt"), mixed_all)


if __name__ == "__main__":
    main()
