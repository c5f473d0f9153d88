#!/usr/bin/env python3
"""Write the rate recovery unit-test cases, with expected LLR buffers from the reference model.

The model has no UCI rate recovery yet, so the UCI cases take their expected buffers
from uci_reference below, written from 3GPP TS 38.212, clauses 5.3.1, 5.4.1.1 and
5.4.1.3, with the combining rules of the model's downlink rate recovery. Every case
also carries the confidence sum M of its expected buffer (see confidence below).
"""

import argparse
import math
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

try:
    from cmrmodel import construct
    from cmrmodel import pbch
    from cmrmodel import rate_recovery as model
    from cmrmodel.scramble import prbs
    from cmrmodel.tables import subblock_indices
except ImportError as error:
    sys.exit(f"gen_cases: the reference model cannot be imported ({error})")

if not hasattr(model, "recover"):
    sys.exit("gen_cases: cmrmodel.rate_recovery has no function recover(soft, c_init, k, e, n)")
if not hasattr(pbch, "llrs"):
    sys.exit("gen_cases: cmrmodel.pbch has no function llrs(soft864, n_id, v)")

CRC_LEN = 24
CCE_BITS = 108
MAX_CCE = 96
SLOT_BITS = CCE_BITS * MAX_CCE
AGGREGATION = (1, 2, 4, 8, 16)
PBCH_K, PBCH_E, PBCH_CCE_MAX, NID_MAX = 56, 864, 88, 1007
SPREAD = (12, 13, 19, 24, 31, 40, 41, 56, 64, 72, 80, 99, 100, 111, 120, 127, 128, 139, 140)

# Packet endings
END_TLAST = 0
END_STROBE = 1

# UCI
UCI_E_MAX = 8192
UCI_SB_UNIT = 4
UCI_N_LOG_MAX = 10
SOFT_MAX = 31
LLR_MAX = 127


def triangle_side(e):
    """Smallest T with T(T+1)/2 >= E (clause 5.4.1.3)."""
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    return side


def channel_order(e):
    """e index of each received soft bit: the filled cells of the triangle in column order."""
    side = triangle_side(e)
    index = {}
    k = 0
    for row in range(side):
        for col in range(side - row):
            if k < e:
                index[(row, col)] = k
            k += 1
    order = []
    for col in range(side):
        for row in range(side - col):
            if (row, col) in index:
                order.append(index[(row, col)])
    return order


def n_log_uci(k, e):
    """log2 N of the uplink (clause 5.3.1, n_max = 10, R_min = 1/8), limited to 5."""
    ceil_log_e = math.ceil(math.log2(e))
    if e <= (9 / 8) * 2 ** (ceil_log_e - 1) and k / e < 9 / 16:
        n1 = ceil_log_e - 1
    else:
        n1 = ceil_log_e
    n2 = math.ceil(math.log2(8 * k))
    return max(min(n1, n2, UCI_N_LOG_MAX), construct.N_LOG_MIN)


def uci_reference(soft, k, e, n):
    """Channel LLR buffer of a UCI: clamp, undo the channel interleaver, combine."""
    values = [min(max(v, -SOFT_MAX), SOFT_MAX) for v in soft]
    in_e_order = [0] * e
    for m, position in enumerate(channel_order(e)):
        in_e_order[position] = values[m]
    buffer = [0] * 512
    if construct.mode(k, e, n) == construct.SHORTENING:
        for position in subblock_indices(n)[e:]:
            buffer[int(position)] = LLR_MAX
    for position, value in zip(model.codeword_positions(k, e, n), in_e_order):
        buffer[int(position)] = min(max(buffer[int(position)] + value, -LLR_MAX), LLR_MAX)
    return buffer


def confidence(buffer, k, e, n):
    """M of the SC pre-screen: the sum of |LLR| over the buffer positions that are not
    shortened, with the shortened positions of the model's rate matching."""
    shortened = set()
    if construct.mode(k, e, n) == construct.SHORTENING:
        shortened = {int(x) for x in subblock_indices(n)[e:]}
    return sum(abs(int(buffer[x])) for x in range(n) if x not in shortened)


def al_cases():
    return [(a + CRC_LEN, CCE_BITS * al) for al in AGGREGATION for a in SPREAD
            if a + CRC_LEN <= CCE_BITS * al]


def boundary_cases():
    cases = []
    # E = N: repetition at and above, puncturing or shortening below
    for k, n in ((64, 512), (124, 512), (40, 256), (100, 256), (36, 128), (50, 128)):
        cases += [(k, n - 1), (k, n), (k, n + 1)]
    # 16K = 7E: puncturing at and above, shortening below
    for k in (70, 140, 49, 63):
        e = 16 * k // 7
        cases += [(k, e - 1), (k, e), (k, e + 1)]
    # Codes of 32 and 64 bits, reachable only with K below the PDCCH minimum
    for k, e in ((4, 31), (4, 32), (4, 33), (4, 40), (10, 40), (10, 63), (10, 64), (10, 70)):
        cases.append((k, e))
    # One K either side of the ratio at a fixed E
    for e in (224, 448, 112):
        k = 7 * e // 16
        cases += [(k - 1, e), (k, e), (k + 1, e)]
    return cases


class Writer:
    def __init__(self, path, seed):
        self.handle = open(path, "w")
        self.random = random.Random(seed)
        self.count = 0

    def case(self, k, e, cce=None, length=None, end=END_TLAST, throttle=0, abort=0, late=0,
             n_id=None, v=0, uci_start=None, n_log=None, coherent=False, buf=None):
        """One job, a PBCH job when n_id is given (its c_init is N_ID), a UCI when uci_start is.

        A coherent PDCCH job gets soft bits whose descrambled values keep one sign per
        codeword position most of the time, as a codeword's do, so that repetition
        drives positions into saturation."""
        rng = self.random
        uci = uci_start is not None
        if n_log is None:
            n_log = n_log_uci(k, e) if uci else construct.n_log(k, e)
        n = 1 << n_log
        max_cce = (SLOT_BITS - e) // CCE_BITS
        if n_id is not None:
            max_cce = PBCH_CCE_MAX
        if cce is None:
            cce = 0 if uci else rng.randint(0, max_cce)
        first = UCI_SB_UNIT * uci_start if uci else CCE_BITS * cce
        assert first + e <= SLOT_BITS
        beats = (first + e + 7) // 8
        if length is None:
            length = beats
        soft = [rng.randint(-32, 31) for _ in range(8 * length)]
        written = soft + [0] * max(0, first + e - len(soft))
        job_soft = written[first:first + e]
        if coherent:
            assert not uci and n_id is None and length == beats
            c_init = rng.randrange(1 << 31)
            sign = [rng.choice((-1, 1)) for _ in range(n)]
            positions = model.codeword_positions(k, e, n)
            chips = prbs(c_init, e)
            for i in range(e):
                value = sign[int(positions[i])] * rng.randint(0, 31)
                if rng.random() < 0.15:
                    value = -value
                if chips[i]:
                    value = -value
                soft[first + i] = value if value != -31 or rng.random() < 0.5 else -32
            job_soft = soft[first:first + e]
        if uci:
            c_init = rng.randrange(1 << 31)
            expected = uci_reference(job_soft, k, e, n)
            expected = uci_reference(job_soft, k, e, n)
        elif n_id is None:
            if not coherent:
                c_init = rng.randrange(1 << 31)
            expected = model.recover(job_soft, c_init, k, e, n)
        else:
            c_init = n_id
            expected = pbch.llrs(job_soft, n_id, v)
        ctx = rng.randint(0, 1)
        if buf is None:
            buf = rng.randint(0, 1)
        fields = [cce, e, k, n_log, c_init, length, end, ctx, buf, throttle, abort, late,
                  int(n_id is not None), v, int(uci), first]
        self.handle.write("case " + " ".join(str(v) for v in fields) + "\n")
        for b in range(length):
            word = 0
            for lane in range(8):
                byte = (soft[8 * b + lane] & 0x3F) | (rng.randint(0, 3) << 6)
                word |= byte << (8 * lane)
            self.handle.write(f"{word:016x}\n")
        for row in range(8):
            self.handle.write(" ".join(str(int(v)) for v in expected[64 * row:64 * row + 64]) + "\n")
        self.handle.write(f"conf {confidence(expected, k, e, n)}\n")
        self.count += 1

    def close(self):
        self.handle.write("end\n")
        self.handle.close()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    writer = Writer(os.path.join(args.build, "rate_al.txt"), 1)
    for k, e in al_cases():
        writer.case(k, e, throttle=writer.random.randint(0, 2))
    writer.close()

    writer = Writer(os.path.join(args.build, "rate_boundary.txt"), 2)
    for k, e in boundary_cases():
        writer.case(k, e)
        writer.case(k, e, throttle=2)
    writer.close()

    # Short slots: the packet stops inside the job, by TLAST or at the next strobe
    writer = Writer(os.path.join(args.build, "rate_short.txt"), 3)
    for al in AGGREGATION:
        for end in (END_TLAST, END_STROBE):
            for a in (12, 40, 140):
                k, e = a + CRC_LEN, CCE_BITS * al
                if k > e:
                    continue
                cce = writer.random.randint(0, MAX_CCE - al)
                first = CCE_BITS * cce
                length = writer.random.randint(first // 8, (first + e) // 8)
                writer.case(k, e, cce=cce, length=length, end=end, throttle=1)
    writer.close()

    # Job started after its soft bits are in the bank, and jobs aborted in flight
    writer = Writer(os.path.join(args.build, "rate_random.txt"), 4)
    for index in range(40):
        al = writer.random.choice(AGGREGATION)
        a = writer.random.randint(12, min(140, CCE_BITS * al - CRC_LEN))
        writer.case(a + CRC_LEN, CCE_BITS * al, throttle=writer.random.randint(0, 3),
                    abort=1 if index % 7 == 3 else 0, late=index % 2)
    writer.close()

    # Latency at N = 512: the job is last in a full slot or first in the slot
    writer = Writer(os.path.join(args.build, "rate_cycles.txt"), 5)
    for al in (4, 8, 16):
        for a in (40, 140):
            writer.case(a + CRC_LEN, CCE_BITS * al, cce=MAX_CCE - al)
            writer.case(a + CRC_LEN, CCE_BITS * al, cce=0)
    writer.close()

    # Jobs whose soft bits are all in the bank before they start, for the cycle overhead
    writer = Writer(os.path.join(args.build, "rate_overhead.txt"), 6)
    for al in AGGREGATION:
        for a in (12, 60, 140):
            if a + CRC_LEN <= CCE_BITS * al:
                writer.case(a + CRC_LEN, CCE_BITS * al, late=1)
    writer.close()

    # PBCH jobs at every v and at N_ID 0, 1007 and others, some in a full slot's last units
    writer = Writer(os.path.join(args.build, "rate_pbch.txt"), 7)
    n_ids = [0, 1007, 1, 511, 512, 1006] + writer.random.sample(range(2, 1006), 4)
    for n_id in n_ids:
        for v in range(8):
            cce = writer.random.choice((0, PBCH_CCE_MAX, None))
            writer.case(PBCH_K, PBCH_E, cce=cce, throttle=writer.random.randint(0, 2), n_id=n_id, v=v,
                        late=writer.random.randint(0, 1))
    for index in range(12):
        writer.case(PBCH_K, PBCH_E, n_id=writer.random.randint(0, NID_MAX), v=index % 8,
                    throttle=writer.random.randint(0, 3), abort=1 if index % 3 == 1 else 0)
    # A short packet that stops inside the block, by TLAST and at a strobe
    for end in (END_TLAST, END_STROBE):
        cce = writer.random.randint(0, PBCH_CCE_MAX)
        first = CCE_BITS * cce
        length = writer.random.randint(first // 8, (first + PBCH_E) // 8)
        writer.case(PBCH_K, PBCH_E, cce=cce, length=length, end=end, throttle=1,
                    n_id=writer.random.randint(0, NID_MAX), v=writer.random.randrange(8))
    writer.close()

    # Cycle counts: each PBCH job follows an AL 8 PDCCH job at the same CCE, both started
    # with their soft bits in the bank, and one pair at the end of a full slot
    writer = Writer(os.path.join(args.build, "rate_pbch_cycles.txt"), 8)
    for cce in (0, 1, 2, 3, 44, 87, PBCH_CCE_MAX):
        for v in (0, 7, writer.random.randrange(8)):
            writer.case(writer.random.choice((PBCH_K, 36, 164)), PBCH_E, cce=cce, late=1)
            writer.case(PBCH_K, PBCH_E, cce=cce, late=1, n_id=writer.random.randint(0, NID_MAX), v=v)
    writer.case(PBCH_K, PBCH_E, cce=PBCH_CCE_MAX)
    writer.case(PBCH_K, PBCH_E, cce=PBCH_CCE_MAX, n_id=NID_MAX, v=7)
    writer.close()

    # UCI at every T boundary, E = T(T+1)/2 and E + 1, and at the largest E
    writer = Writer(os.path.join(args.build, "rate_uci_triangle.txt"), 9)
    sizes = []
    for side in range(1, 128):
        cells = side * (side + 1) // 2
        sizes += [cells, cells + 1]
    sizes.append(UCI_E_MAX)
    for e in sizes:
        k = writer.random.randint(1, min(e, 64))
        start = writer.random.randint(0, (SLOT_BITS - e) // UCI_SB_UNIT)
        writer.case(k, e, uci_start=start, throttle=writer.random.choice((0, 0, 1, 3)),
                    late=writer.random.randint(0, 1))
    writer.close()

    # UCI rate matching modes, codes of 32 and 64 bits, odd starts, short packets and aborts
    writer = Writer(os.path.join(args.build, "rate_uci.txt"), 10)
    start_max = (SLOT_BITS - UCI_E_MAX) // UCI_SB_UNIT
    for n_log in (5, 6, 7, 8, 9):
        for start in (0, 1, start_max):
            writer.case(18, UCI_E_MAX, uci_start=start, n_log=n_log, throttle=start % 2)
    for k, e, n_log in ((8, 20, 5), (12, 20, 5), (18, 31, 5), (18, 32, 5), (18, 40, 5), (30, 300, 5),
                        (12, 40, 6), (20, 40, 6), (20, 63, 6), (20, 64, 6), (30, 100, 6), (60, 2000, 6)):
        for start in (2, 3):
            writer.case(k, e, uci_start=start, n_log=n_log, throttle=writer.random.randint(0, 2))
    # UCIs of the uplink rule: A = 12 with E = 600, A = 19 with E = 120, A = 40 with E = 96, and more
    for k, e in ((18, 600), (25, 120), (51, 96), (17, 54), (25, 1000), (64, 500), (31, 2048), (64, 8192)):
        for start in (0, 5, 101):
            writer.case(k, e, uci_start=start, throttle=writer.random.randint(0, 3),
                        late=start % 2)
    # The packet ends inside the UCI, by TLAST or at the next strobe
    for end in (END_TLAST, END_STROBE):
        for e in (96, 1000, UCI_E_MAX):
            start = writer.random.randint(0, (SLOT_BITS - e) // UCI_SB_UNIT)
            first = UCI_SB_UNIT * start
            length = writer.random.randint(first // 8, (first + e) // 8)
            writer.case(25, e, uci_start=start, length=length, end=end, throttle=1)
    # Aborts in either pass, and PDCCH jobs between UCIs
    for index in range(12):
        e = writer.random.choice((40, 333, 2000, UCI_E_MAX))
        start = writer.random.randint(0, (SLOT_BITS - e) // UCI_SB_UNIT)
        writer.case(writer.random.randint(18, 40), e, uci_start=start, abort=1,
                    throttle=writer.random.randint(0, 2))
        writer.case(writer.random.randint(36, 164), CCE_BITS * 16)
    writer.close()

    # Cycle counts: UCIs waiting on the write pointer with the stream at full rate
    writer = Writer(os.path.join(args.build, "rate_uci_cycles.txt"), 11)
    for e, start in ((UCI_E_MAX, 0), (UCI_E_MAX, 1), (UCI_E_MAX, start_max), (8129, 7), (5000, 40),
                     (2080, 3), (1000, 0), (300, 9), (36, 0), (1, 1)):
        writer.case(min(18, e), e, uci_start=start)
    # and with all soft bits in the bank before the start
    for start in (0, 1, start_max):
        writer.case(18, UCI_E_MAX, uci_start=start, late=1)
    writer.close()

    # Confidence sums: repetition into saturation, puncturing and shortening at every N,
    # PBCH and UCI jobs, each buffer filled back to back and refilled
    writer = Writer(os.path.join(args.build, "rate_conf.txt"), 12)
    pdcch = [(4, 1728), (10, 864), (20, 1728), (36, 432), (164, 1728), (64, 512), (40, 216),
             (64, 200), (164, 400), (164, 216), (164, 350), (36, 50), (36, 100), (10, 31),
             (10, 40), (100, 250), (140, 300)]
    for index, (k, e) in enumerate(pdcch):
        for coherent in (True, False):
            writer.case(k, e, coherent=coherent, buf=index % 2, throttle=writer.random.randint(0, 2),
                        late=writer.random.randint(0, 1))
    for v in (0, 5):
        writer.case(PBCH_K, PBCH_E, n_id=writer.random.randint(0, NID_MAX), v=v, buf=v % 2)
    for k, e, n_log in ((18, UCI_E_MAX, 5), (18, 2000, 6), (30, 100, 6), (12, 20, 5), (40, 300, 9),
                        (64, 500, None), (25, 1000, None), (51, 96, None)):
        writer.case(k, e, uci_start=writer.random.randint(0, 40), n_log=n_log,
                    throttle=writer.random.randint(0, 2))
    # The same buffer twice in a row, then the other, with jobs aborted in between
    for index in range(12):
        al = writer.random.choice(AGGREGATION)
        a = writer.random.randint(12, min(140, CCE_BITS * al - CRC_LEN))
        writer.case(a + CRC_LEN, CCE_BITS * al, buf=(index // 2) % 2,
                    abort=1 if index % 5 == 4 else 0, coherent=index % 3 == 0,
                    throttle=writer.random.randint(0, 3))
    writer.close()

    # Screen read port: every job fills one buffer while the screen port reads
    # the other, which holds the job before, at one to eight beats a cycle
    writer = Writer(os.path.join(args.build, "rate_screen.txt"), 13)
    for index in range(24):
        al = writer.random.choice(AGGREGATION)
        a = writer.random.randint(12, min(140, CCE_BITS * al - CRC_LEN))
        writer.case(a + CRC_LEN, CCE_BITS * al, buf=index % 2, late=int(index % 3 == 0),
                    throttle=writer.random.randint(0, 2))
    for k, e in ((36, 50), (10, 40), (4, 1728), (164, 350)):
        for buf in (0, 1):
            writer.case(k, e, buf=buf, late=1)
    for index in range(6):
        e = writer.random.choice((40, 333, 2000))
        writer.case(writer.random.randint(18, 40), e, uci_start=writer.random.randint(0, 200),
                    buf=index % 2)
    writer.close()


if __name__ == "__main__":
    main()
