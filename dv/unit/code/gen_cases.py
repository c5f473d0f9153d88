#!/usr/bin/env python3
"""Write the code constructor's unit-test cases from the reference model."""

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

try:
    from cmrmodel import construct as model
except ImportError as error:
    sys.exit(f"gen_cases: the reference model cmrmodel.construct cannot be imported ({error})")

if not hasattr(model, "construct"):
    sys.exit("gen_cases: cmrmodel.construct has no function construct(a, e)")

CRC_LEN = 24
CCE_BITS = 108
AGGREGATION = (1, 2, 4, 8, 16)
SPREAD = (12, 13, 19, 24, 31, 40, 41, 56, 64, 72, 80, 99, 100, 111, 120, 127, 128, 139, 140)


def al_cases():
    return [(a, CCE_BITS * al) for al in AGGREGATION for a in SPREAD if a + CRC_LEN <= CCE_BITS * al]


def boundary_cases():
    cases = []
    # E = N: repetition at and above, puncturing below
    for a, n in ((40, 512), (100, 512), (16, 256), (12, 128)):
        cases += [(a, n - 1), (a, n), (a, n + 1)]
    # 16K = 7E: puncturing at and above, shortening below
    for k in (70, 140, 49):
        e = 16 * k // 7
        cases += [(k - CRC_LEN, e - 1), (k - CRC_LEN, e), (k - CRC_LEN, e + 1)]
    # E = 3N/4 under puncturing
    for a, n in ((76, 512), (26, 256), (12, 128)):
        e = 3 * n // 4
        cases += [(a, e - 1), (a, e), (a, e + 1)]
    return cases


def random_cases(count, seed):
    import random
    generator = random.Random(seed)
    cases = []
    while len(cases) < count:
        a = generator.randint(12, 140)
        e = generator.randint(a + CRC_LEN, 1728)
        cases.append((a, e))
    return cases


def cycle_cases():
    # N = 512 at the extremes of K and of the rate matching modes
    return [(12, 864), (40, 864), (140, 864), (140, 1728), (140, 432), (100, 511), (140, 300), (76, 383)]


SETS = {
    "al": al_cases,
    "boundary": boundary_cases,
    "random": lambda: random_cases(60, 7),
    "cycles": cycle_cases,
}


def write_case(handle, tables):
    k = int(tables["k"])
    frozen = [int(v) for v in tables["frozen"]] + [1] * (512 - int(tables["n"]))
    frozen_hex = "%0128x" % sum(bit << u for u, bit in enumerate(frozen))
    nodes = tables["nodes"]
    handle.write(f"{int(tables['a'])} {k} {int(tables['e'])} {int(tables['n_log'])} {len(nodes)}\n")
    handle.write(frozen_hex + "\n")
    for kind, size_log, start, k0 in nodes:
        handle.write(f"{int(kind)} {int(size_log)} {int(start)} {int(k0)}\n")
    for index in range(k):
        handle.write(f"{int(tables['pi'][index])} {int(tables['crc_col'][index]):06x}\n")
    handle.write(f"{int(tables['crc_init']):06x}\n")


def stats():
    worst = (0, None)
    for al in AGGREGATION:
        for a in range(12, 141):
            if a + CRC_LEN > CCE_BITS * al:
                continue
            count = len(model.construct(a, CCE_BITS * al)["nodes"])
            if count > worst[0]:
                worst = (count, (a, al))
    print(f"largest node count over A = 12..140, AL 1..16: {worst[0]} at A = {worst[1][0]}, AL {worst[1][1]}")
    worst = (0, None)
    for k in range(36, 165):
        for e in range(k, 1729, 7):
            count = len(model.construct(k - CRC_LEN, e)["nodes"])
            if count > worst[0]:
                worst = (count, (k, e))
    print(f"largest node count over K = 36..164, E = K..1728 step 7: {worst[0]} at K = {worst[1][0]}, E = {worst[1][1]}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "code"))
    parser.add_argument("--stats", action="store_true", help="print the largest node counts")
    args = parser.parse_args()
    if args.stats:
        stats()
        return 0
    os.makedirs(args.build, exist_ok=True)
    for name, make in SETS.items():
        cases = make()
        path = os.path.join(args.build, f"cases_{name}.txt")
        with open(path, "w", encoding="ascii") as handle:
            handle.write(f"{len(cases)}\n")
            for a, e in cases:
                write_case(handle, model.construct(a, e))
        print(f"wrote {path} ({len(cases)} cases)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
