#!/usr/bin/env python3
"""Writes the register map, write cases and bank images that the register file's testbench checks."""

import argparse
import os
import random
import re

NUM_DESC, NUM_RNTI, NUM_SIZE, NUM_SEED, NUM_PBCH = 48, 8, 4, 2, 4
A_MIN, A_MAX = 12, 140
NID_MAX, LMAX_RESERVED, PBCH_CCE_MAX = 1007, 3, 88
ACTIVE = 0x400

# Global registers: address, name, access, reset, writable bits
GLOBAL = [
    (0x000, "ID", "ro", 0x434D5253, 0),
    (0x004, "VERSION", "ro", 0x00010001, 0),
    (0x008, "CTRL", "wo", 0, 0x7),
    (0x00C, "STATUS", "ro", 0, 0),
    (0x010, "IRQ_STATUS", "w1c", 0, 0x3F),
    (0x014, "IRQ_ENABLE", "rw", 0, 0x3F),
    (0x018, "SLOT_SEQ", "ro", 0, 0),
    (0x01C, "ERR_STATUS", "w1c", 0, 0xF),
] + [(0x020 + 4 * i, name, "ro", 0, 0) for i, name in enumerate(
    ("SLOTS_OPENED", "SLOTS_DROPPED", "RECORDS", "DCIS", "BEATS_DROPPED", "PAIRS_SKIPPED",
     "DEADLINE_JOBS", "PBCHS"))]

DESC_MASK = 0x7 | (0x7F << 4) | (0x7 << 12) | (0xF << 16) | (0xFF << 24)
PBCH_CFG_MASK = 0x3FF | (0x3 << 16)
PBCH_DESC_MASK = 0x1 | (0x7F << 4) | (0x7 << 12)


def bank_registers():
    regs = [(0x040, "CFG", 0x3, 0x3 | (0x3 << 4) | (1 << 8)),
            (0x044, "DEADLINE_GUARD", 0x800, 0xFFFF),
            (0x048, "CYCLES_PER_MS", 0x61A80, 0xFFFFF)]
    regs += [(0x050 + 4 * i, f"CINIT{i}", 0, 0x7FFFFFFF) for i in range(NUM_SEED)]
    regs += [(0x060 + 4 * i, f"DCI_SIZE{i}", 0, 0xFF) for i in range(NUM_SIZE)]
    regs += [(0x080 + 4 * i, f"RNTI{i}", 0, 0xFFFF) for i in range(NUM_RNTI)]
    regs += [(0x100 + 4 * i, f"DESC{i}", 0, DESC_MASK) for i in range(NUM_DESC)]
    regs += [(0x1C0, "PBCH_CFG", 0, PBCH_CFG_MASK),
             (0x1C4, "PBCH_KMASK", 0, 0xFFFFFFFF),
             (0x1C8, "PBCH_KVAL", 0, 0xFFFFFFFF)]
    regs += [(0x1D0 + 4 * i, f"PBCH_DESC{i}", 0, PBCH_DESC_MASK) for i in range(NUM_PBCH)]
    return regs


BANK = bank_registers()
BANK_BY_ADDR = {addr: (name, reset, mask) for addr, name, reset, mask in BANK}
GLOBAL_BY_ADDR = {addr: (name, access, reset, mask) for addr, name, access, reset, mask in GLOBAL}


def legal(addr, data):
    """Field values that a shadow write may carry."""
    name = BANK_BY_ADDR[addr][0]
    if name == "CFG":
        return (data & 0x3) != 0
    if name.startswith("DCI_SIZE"):
        size = data & 0xFF
        return size == 0 or A_MIN <= size <= A_MAX
    if name.startswith("DESC"):
        return ((data >> 4) & 0x7F) <= 95 and ((data >> 12) & 0x7) <= 4
    if name == "PBCH_CFG":
        return (data & 0x3FF) <= NID_MAX and ((data >> 16) & 0x3) != LMAX_RESERVED
    if name.startswith("PBCH_DESC"):
        return ((data >> 4) & 0x7F) <= PBCH_CCE_MAX
    return True


def register_map():
    """Every word address: kind, read error, reset read value, writable bits."""
    rows = []
    for addr in range(0, 0x1000, 4):
        if addr in GLOBAL_BY_ADDR:
            name, access, reset, mask = GLOBAL_BY_ADDR[addr]
            rows.append((addr, access, 0, reset if access != "wo" else 0, mask))
        elif addr in BANK_BY_ADDR:
            name, reset, mask = BANK_BY_ADDR[addr]
            rows.append((addr, "shadow", 0, reset, mask))
        elif addr - ACTIVE in BANK_BY_ADDR:
            name, reset, mask = BANK_BY_ADDR[addr - ACTIVE]
            rows.append((addr, "active", 0, reset, 0))
        else:
            rows.append((addr, "none", 1, 0, 0))
    return rows


def random_value(rng, addr, want_legal):
    mask = BANK_BY_ADDR[addr][2]
    for _ in range(1000):
        data = rng.getrandbits(32)
        name = BANK_BY_ADDR[addr][0]
        if name.startswith("DCI_SIZE") and rng.random() < 0.7:
            data = (data & ~0xFF) | rng.choice((0, 11, 12, 13, 40, 64, 65, 139, 140, 141, 255))
        if name.startswith("DESC") and rng.random() < 0.7:
            data = (data & ~0x7FF0) | (rng.choice((0, 94, 95, 96, 127)) << 4) | (rng.randrange(8) << 12)
        if name == "PBCH_CFG" and rng.random() < 0.7:
            n_id = rng.choice((0, 1, 1006, 1007, 1008, 1023))
            data = (data & ~0x303FF) | n_id | (rng.randrange(4) << 16)
        if name.startswith("PBCH_DESC") and rng.random() < 0.7:
            data = (data & ~0x7F0) | (rng.choice((0, 87, 88, 89, 95, 127)) << 4)
        if legal(addr, data) == want_legal:
            return data
    raise RuntimeError(f"no {'legal' if want_legal else 'illegal'} value for {addr:#x} mask {mask:#x}")


def write_cases(rng, count):
    """Writes with their PSLVERR and the value read back right after, from reset."""
    shadow = {addr: reset for addr, (name, reset, mask) in BANK_BY_ADDR.items()}
    enable = 0
    cases = []
    illegal_capable = [a for a in BANK_BY_ADDR
                       if BANK_BY_ADDR[a][0].startswith(("CFG", "DCI", "DESC", "PBCH_CFG", "PBCH_DESC"))]
    for _ in range(count):
        kind = rng.choice(("shadow", "shadow", "shadow", "illegal", "strobe", "ro", "active",
                           "unmapped", "unaligned", "ctrl", "enable"))
        strb = 0xF
        data = rng.getrandbits(32)
        if kind == "shadow":
            addr = rng.choice(list(BANK_BY_ADDR))
            data = random_value(rng, addr, True)
        elif kind == "illegal":
            addr = rng.choice(illegal_capable)
            data = random_value(rng, addr, False)
        elif kind == "strobe":
            addr = rng.choice(list(BANK_BY_ADDR) + [0x014])
            strb = rng.choice([s for s in range(16) if s != 0xF])
        elif kind == "ro":
            addr = rng.choice([a for a, n, acc, r, m in GLOBAL if acc == "ro"])
        elif kind == "active":
            addr = rng.choice(list(BANK_BY_ADDR)) + ACTIVE
        elif kind == "unmapped":
            addr = rng.choice([a for a, k, e, r, m in register_map() if k == "none"])
        elif kind == "unaligned":
            addr = rng.choice(list(BANK_BY_ADDR) + [0x000, 0x014]) + rng.randrange(1, 4)
        elif kind == "ctrl":
            addr = 0x008
            data = rng.choice((0x3, 0x7, 0x2, 0x0, 0x4))
        else:
            addr = 0x014
        err = 0
        if kind in ("illegal", "strobe", "ro", "active", "unmapped", "unaligned"):
            err = 1
        if kind == "ctrl" and (data & 0x3) == 0x3:
            err = 1
        if not err and kind == "shadow":
            shadow[addr] = data & BANK_BY_ADDR[addr][2]
        if not err and kind == "enable":
            enable = data & 0x3F
        read_addr = addr & ~0x3
        if read_addr in BANK_BY_ADDR:
            expect = shadow[read_addr]
        elif read_addr - ACTIVE in BANK_BY_ADDR:
            expect = BANK_BY_ADDR[read_addr - ACTIVE][1]
        elif read_addr == 0x014:
            expect = enable
        elif read_addr in GLOBAL_BY_ADDR:
            expect = GLOBAL_BY_ADDR[read_addr][2] if GLOBAL_BY_ADDR[read_addr][1] != "wo" else 0
        else:
            expect = None
        cases.append((addr, data, strb, err, read_addr, 0 if expect is not None else 1, expect or 0))
    return cases


# Read timing: the latest cycle, counted from a read's setup phase, in which an
# event, applying strobe or input change is still returned by that read. Status
# bits and the commit change at the end of their cycle, counters one cycle
# later, and the read samples in its wait state, one cycle after the setup.
READ_SEES_UP_TO = {"irq": 0, "err": 0, "commit": 0, "count": -1, "busy": 1, "seq": 1}


def read_timing_cases():
    """Source, cycle relative to the setup phase (-2 to 2), and whether the read sees it."""
    return [(source, offset, int(offset <= last))
            for source, last in READ_SEES_UP_TO.items() for offset in range(-2, 3)]


class Packer:
    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        assert 0 <= value < (1 << width)
        self.value = (self.value << width) | value
        self.width += width


def bank_image(rng):
    """A legal shadow bank as register writes, and its packed bank_t value."""
    writes = {}
    for addr in BANK_BY_ADDR:
        writes[addr] = random_value(rng, addr, True) & BANK_BY_ADDR[addr][2]
    packer = Packer()
    for p in reversed(range(NUM_PBCH)):
        word = writes[0x1D0 + 4 * p]
        packer.add(word & 1, 1)
        packer.add((word >> 4) & 0x7F, 7)
        packer.add((word >> 12) & 0x7, 3)
    cfg = writes[0x1C0]
    packer.add(cfg & 0x3FF, 10)
    packer.add((cfg >> 16) & 0x3, 2)
    packer.add(writes[0x1C4], 32)
    packer.add(writes[0x1C8], 32)
    for d in reversed(range(NUM_DESC)):
        word = writes[0x100 + 4 * d]
        packer.add(word & 1, 1)
        packer.add((word >> 1) & 1, 1)
        packer.add((word >> 2) & 1, 1)
        packer.add((word >> 4) & 0x7F, 7)
        packer.add((word >> 12) & 0x7, 3)
        packer.add((word >> 16) & 0xF, 4)
        packer.add((word >> 24) & 0xFF, 8)
    for r in reversed(range(NUM_RNTI)):
        packer.add(writes[0x080 + 4 * r], 16)
    for s in reversed(range(NUM_SIZE)):
        packer.add(writes[0x060 + 4 * s], 8)
    for s in reversed(range(NUM_SEED)):
        packer.add(writes[0x050 + 4 * s], 31)
    cfg = writes[0x040]
    packer.add(cfg & 0x3, 2)
    packer.add((cfg >> 4) & 0x3, 2)
    packer.add((cfg >> 8) & 1, 1)
    packer.add(writes[0x044], 16)
    packer.add(writes[0x048], 20)
    return writes, packer


def read_header(path):
    """Object-like and one-argument macros of the register header, as Python callables."""
    macros = {}
    for line in open(path):
        match = re.match(r"#define\s+(\w+)(\((\w+)\))?\s+(.+?)\s*(/\*.*)?$", line)
        if not match:
            continue
        name, arg, body = match.group(1), match.group(3), match.group(4)
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
        macros[name] = (arg, body)

    def value(name, index=None):
        arg, body = macros[name]
        text = body
        for _ in range(5):
            text = re.sub(r"\b(CMR_\w+)\b", lambda m: f"({macros[m.group(1)][1]})", text)
        text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", text)
        return eval(text, {arg: index} if arg else {})
    return value


# The counters share one reset value in the header, and CTRL has none
HEADER_RESETS_OPTIONAL = {f"CMR_{name}_RESET" for name in (
    "CTRL", "SLOTS_OPENED", "SLOTS_DROPPED", "RECORDS", "DCIS", "BEATS_DROPPED", "PAIRS_SKIPPED",
    "DEADLINE_JOBS", "PBCHS")}


def check_header(path):
    """The header must give every address and reset value of the register table."""
    value = read_header(path)
    for addr, name, access, reset, mask in GLOBAL:
        assert value(f"CMR_{name}") == addr, name
        if f"CMR_{name}_RESET" in HEADER_RESETS_OPTIONAL:
            continue
        assert value(f"CMR_{name}_RESET") == reset, name
    assert value("CMR_ID_RESET") == 0x434D5253 and value("CMR_VERSION_RESET") == 0x00010001
    assert value("CMR_ACTIVE_OFFSET") == ACTIVE
    for addr, name, reset, mask in BANK:
        indexed = re.match(r"(CINIT|DCI_SIZE|RNTI|DESC|PBCH_DESC)(\d+)$", name)
        if indexed:
            base, index = indexed.groups()
            assert value(f"CMR_{base}", int(index)) == addr, name
            assert value(f"CMR_{base}_RESET") == reset, name
        else:
            assert value(f"CMR_{name}") == addr, name
            assert value(f"CMR_{name}_RESET") == reset, name
    assert value("CMR_DESC_CCE_MASK") | value("CMR_DESC_AL_MASK") | value("CMR_DESC_VALID") | \
        value("CMR_DESC_CSS") | value("CMR_DESC_SEED") | value("CMR_DESC_SIZE_MASK_MASK") | \
        value("CMR_DESC_RNTI_MASK_MASK") == DESC_MASK
    assert value("CMR_CFG_LIST_MASK") | value("CMR_CFG_MU_MASK") | value("CMR_CFG_ET_EN") == \
        BANK_BY_ADDR[0x040][2]
    assert value("CMR_PBCH_CFG_NID_MASK") | value("CMR_PBCH_CFG_LMAX_MASK") == PBCH_CFG_MASK
    assert value("CMR_PBCH_CFG_NID_MAX") == NID_MAX
    assert value("CMR_PBCH_DESC_VALID") | value("CMR_PBCH_DESC_CCE_MASK") | \
        value("CMR_PBCH_DESC_V_MASK") == PBCH_DESC_MASK
    assert value("CMR_PBCH_DESC_CCE_MAX") == PBCH_CCE_MAX
    assert value("CMR_NUM_PBCH") == NUM_PBCH
    assert value("CMR_IRQ_PBCH") == 1 << 5 and value("CMR_IRQ_ALL") == 0x3F


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--header", default=os.path.join(os.path.dirname(__file__), "..", "..", "..",
                                                         "sw", "cmr_regs.h"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    check_header(args.header)

    with open(os.path.join(args.out, "regmap.txt"), "w") as out:
        for addr, kind, err, reset, mask in register_map():
            out.write(f"{addr:03x} {kind} {err} {reset:08x} {mask:08x}\n")

    with open(os.path.join(args.out, "writes.txt"), "w") as out:
        for addr, data, strb, err, read_addr, read_err, expect in write_cases(rng, 3000):
            out.write(f"{addr:03x} {data:08x} {strb:x} {err} {read_addr:03x} {read_err} {expect:08x}\n")

    with open(os.path.join(args.out, "read_timing.txt"), "w") as out:
        for source, offset, seen in read_timing_cases():
            out.write(f"{source} {offset} {seen}\n")

    with open(os.path.join(args.out, "banks.txt"), "w") as out:
        for _ in range(4):
            writes, packer = bank_image(rng)
            out.write(f"B {packer.width} {packer.value:x}\n")
            for addr, data in writes.items():
                out.write(f"{addr:03x} {data:08x}\n")
            out.write("E\n")


if __name__ == "__main__":
    main()
