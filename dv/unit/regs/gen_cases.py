#!/usr/bin/env python3
"""Writes the register map, write cases and bank images that the register file's testbench checks."""

import argparse
import os
import random
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from cmrmodel import slots  # noqa: E402

# The register table is the reference model's: addresses, reset values,
# writable bits and the legal field values all come from it
NUM_DESC, NUM_RNTI, NUM_SIZE, NUM_PBCH = slots.NUM_DESC, slots.NUM_RNTI, slots.NUM_SIZE, slots.NUM_PBCH
NUM_SEED = sum(1 for name in vars(slots) if re.fullmatch(r"CINIT\d+", name))
NID_MAX, PBCH_CCE_MAX = slots.NID_MAX, slots.PBCH_CCE_MAX
ACTIVE = slots.ACTIVE_OFFSET

# The base-station build's registers, which the model of the phone build does
# not hold: from the register table of the interface specification
NUM_UCI = 32
UCI_DESC_LO0 = 0x200
UCI_LO_MASK = 0x0FFF0001
UCI_HI_MASK = 0x07FF3FFF
UCIS = 0x3F4
IRQ_MASK_BASE_STATION = 0x7F

# The SC pre-screen's registers, VERSION and CAPS of this release, from the
# interface specification (sections Registers and SC pre-screen). The model's
# register table does not hold them, so they are added to it here, and
# model_agrees() checks them against the model once it does.
SCREEN_THR0 = 0x058
SCREEN_THR1 = 0x05C
CFG_SCREEN_EN = 1 << 12
SCREEN_LEVELS_THR0 = 4
SCREEN_THR_RESET = slots.package_thresholds()
VERSION_VALUE = 0x00010004
CAPS_SCREEN = 1 << 1
CAPS_PHONE = 0x00000002
CAPS_BASE_STATION = 0x00002003

BANK_FIELDS = dict(slots.BANK_FIELDS)
BANK_FIELDS[slots.CFG] |= CFG_SCREEN_EN
BANK_FIELDS.update({SCREEN_THR0: 0xFFFFFFFF, SCREEN_THR1: 0xFF})
BANK_RESET = dict(slots.BANK_RESET)
BANK_RESET.update({SCREEN_THR0: sum(t << (8 * i) for i, t in enumerate(SCREEN_THR_RESET[:4])),
                   SCREEN_THR1: SCREEN_THR_RESET[4]})
ADDRESSES = {"SCREEN_THR0": SCREEN_THR0, "SCREEN_THR1": SCREEN_THR1}


def address_of(name):
    return ADDRESSES[name] if name in ADDRESSES else getattr(slots, name)


def model_agrees():
    """Once the model holds the screen's registers, its table must be the one used here."""
    if SCREEN_THR0 not in slots.BANK_FIELDS:
        return
    for addr in (slots.CFG, SCREEN_THR0, SCREEN_THR1):
        assert slots.BANK_FIELDS[addr] == BANK_FIELDS[addr], f"model's writable bits at {addr:#x}"
        assert slots.BANK_RESET[addr] == BANK_RESET[addr], f"model's reset value at {addr:#x}"
    assert slots.VERSION_VALUE == VERSION_VALUE, "model's VERSION"
    assert slots.CAPS_VALUE == CAPS_PHONE, "model's CAPS of the phone build"
    assert slots.CAPS_VALUE_BS == CAPS_BASE_STATION, "model's CAPS of the base-station build"

COUNTERS = ("SLOTS_OPENED", "SLOTS_DROPPED", "RECORDS", "DCIS", "BEATS_DROPPED", "PAIRS_SKIPPED",
            "DEADLINE_JOBS", "PBCHS")
WRITABLE = {"CTRL": ("wo", slots.CTRL_COMMIT | slots.CTRL_CANCEL | slots.CTRL_ABORT),
            "IRQ_STATUS": ("w1c", slots.IRQ_MASK),
            "IRQ_ENABLE": ("rw", slots.IRQ_MASK),
            "ERR_STATUS": ("w1c", slots.ERR_MASK)}


def global_registers(uci):
    """Address, name, access, reset and writable bits of the registers outside the banks."""
    rows = []
    for name in ("ID", "VERSION", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "SLOT_SEQ",
                 "ERR_STATUS") + COUNTERS + ("CAPS",):
        addr = getattr(slots, name)
        if name in WRITABLE:
            access, mask = WRITABLE[name]
            if uci and name != "CTRL" and mask == slots.IRQ_MASK:
                mask = IRQ_MASK_BASE_STATION
        else:
            assert addr in slots.READ_ONLY, name
            access, mask = "ro", 0
        reset = slots.STATUS_REGS.get(addr, 0)
        if name == "VERSION":
            reset = VERSION_VALUE
        if name == "CAPS":
            reset = CAPS_BASE_STATION if uci else CAPS_PHONE
        rows.append((addr, name, access, reset, mask))
    if uci:
        rows.append((UCIS, "UCIS", "ro", 0, 0))
    return rows


GLOBAL = global_registers(False)

# Bank registers by name, the indexed ones at 4-byte steps from their base
BANK_BASES = (("CFG", 1), ("DEADLINE_GUARD", 1), ("CYCLES_PER_MS", 1), ("CINIT", NUM_SEED),
              ("SCREEN_THR0", 1), ("SCREEN_THR1", 1), ("DCI_SIZE", NUM_SIZE), ("RNTI", NUM_RNTI),
              ("DESC", NUM_DESC), ("PBCH_CFG", 1), ("PBCH_KMASK", 1), ("PBCH_KVAL", 1),
              ("PBCH_DESC", NUM_PBCH))


def bank_registers():
    """Address, name, reset and writable bits of every shadow register."""
    regs = []
    for base, count in BANK_BASES:
        first = address_of(base if count == 1 else f"{base}0")
        for i in range(count):
            addr = first + 4 * i
            name = base if count == 1 else f"{base}{i}"
            regs.append((addr, name, BANK_RESET[addr], BANK_FIELDS[addr]))
    assert sorted(addr for addr, _, _, _ in regs) == sorted(BANK_FIELDS)
    return regs


def uci_registers():
    """Address, name, reset and writable bits of the UCI descriptor words."""
    regs = []
    for i in range(NUM_UCI):
        regs.append((UCI_DESC_LO0 + 8 * i, f"UCI_DESC_LO{i}", 0, UCI_LO_MASK))
        regs.append((UCI_DESC_LO0 + 8 * i + 4, f"UCI_DESC_HI{i}", 0, UCI_HI_MASK))
    return regs


BANK = bank_registers()
UCI_BANK = uci_registers()
BANK_BY_ADDR = {addr: (name, reset, mask) for addr, name, reset, mask in BANK}
GLOBAL_BY_ADDR = {addr: (name, access, reset, mask) for addr, name, access, reset, mask in GLOBAL}


class Build:
    """Register table of one build: the phone build, or the base-station build
    with the UCI descriptors, UCIS, IRQ bit 6 and its own CAPS value."""

    def __init__(self, uci):
        self.uci = uci
        self.suffix = "_uci" if uci else ""
        self.irq_mask = IRQ_MASK_BASE_STATION if uci else slots.IRQ_MASK
        self.glob = global_registers(uci)
        self.glob_by_addr = {addr: (name, access, reset, mask)
                             for addr, name, access, reset, mask in self.glob}
        self.bank_by_addr = dict(BANK_BY_ADDR)
        if uci:
            self.bank_by_addr.update({addr: (name, reset, mask)
                                      for addr, name, reset, mask in UCI_BANK})
DESC_MASK = BANK_BY_ADDR[slots.DESC0][2]
PBCH_CFG_MASK = BANK_BY_ADDR[slots.PBCH_CFG][2]
PBCH_DESC_MASK = BANK_BY_ADDR[slots.PBCH_DESC0][2]


def legal(addr, data):
    """Field values that a shadow write may carry."""
    return slots.legal_value(addr, data)


def register_map(build):
    """Every word address: kind, read error, reset read value, writable bits."""
    rows = []
    for addr in range(0, 0x1000, 4):
        if addr in build.glob_by_addr:
            name, access, reset, mask = build.glob_by_addr[addr]
            rows.append((addr, access, 0, reset if access != "wo" else 0, mask))
        elif addr in build.bank_by_addr:
            name, reset, mask = build.bank_by_addr[addr]
            rows.append((addr, "shadow", 0, reset, mask))
        elif addr - ACTIVE in build.bank_by_addr:
            name, reset, mask = build.bank_by_addr[addr - ACTIVE]
            rows.append((addr, "active", 0, reset, 0))
        else:
            rows.append((addr, "none", 1, 0, 0))
    return rows


def random_value(rng, addr, want_legal, bank=BANK_BY_ADDR):
    mask = bank[addr][2]
    for _ in range(1000):
        data = rng.getrandbits(32)
        name = bank[addr][0]
        if name.startswith("DCI_SIZE") and rng.random() < 0.7:
            data = (data & ~0xFF) | rng.choice((0, 11, 12, 13, 40, 64, 65, 139, 140, 141, 255))
        if name.startswith("DESC") and rng.random() < 0.7:
            data = (data & ~0x7FF0) | (rng.choice((0, 94, 95, 96, 127)) << 4) | (rng.randrange(8) << 12)
        if name == "PBCH_CFG" and rng.random() < 0.7:
            n_id = rng.choice((0, 1, 1006, 1007, 1008, 1023))
            data = (data & ~0x303FF) | n_id | (rng.randrange(4) << 16)
        if name.startswith("PBCH_DESC") and rng.random() < 0.7:
            data = (data & ~0x7F0) | (rng.choice((0, 87, 88, 89, 95, 127)) << 4)
        if name.startswith("SCREEN_THR") and rng.random() < 0.5:
            data = sum(rng.choice((0, 1, 127, 128, 254, 255)) << (8 * b) for b in range(4))
        if legal(addr, data) == want_legal:
            return data
    raise RuntimeError(f"no {'legal' if want_legal else 'illegal'} value for {addr:#x} mask {mask:#x}")


def write_cases(rng, count, build):
    """Writes with their PSLVERR and the value read back right after, from reset."""
    bank = build.bank_by_addr
    glob = build.glob_by_addr
    shadow = {addr: reset for addr, (name, reset, mask) in bank.items()}
    enable = 0
    cases = []
    illegal_capable = [a for a in bank
                       if bank[a][0].startswith(("CFG", "DCI", "DESC", "PBCH_CFG", "PBCH_DESC"))]
    for _ in range(count):
        kind = rng.choice(("shadow", "shadow", "shadow", "illegal", "strobe", "ro", "active",
                           "unmapped", "unaligned", "ctrl", "enable"))
        strb = 0xF
        data = rng.getrandbits(32)
        if kind == "shadow":
            addr = rng.choice(list(bank))
            data = random_value(rng, addr, True, bank)
        elif kind == "illegal":
            addr = rng.choice(illegal_capable)
            data = random_value(rng, addr, False)
        elif kind == "strobe":
            addr = rng.choice(list(bank) + [0x014])
            strb = rng.choice([s for s in range(16) if s != 0xF])
        elif kind == "ro":
            addr = rng.choice([a for a, n, acc, r, m in build.glob if acc == "ro"])
        elif kind == "active":
            addr = rng.choice(list(bank)) + ACTIVE
        elif kind == "unmapped":
            addr = rng.choice([a for a, k, e, r, m in register_map(build) if k == "none"])
        elif kind == "unaligned":
            addr = rng.choice(list(bank) + [0x000, 0x014]) + rng.randrange(1, 4)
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
            shadow[addr] = data & bank[addr][2]
        if not err and kind == "enable":
            enable = data & build.irq_mask
        read_addr = addr & ~0x3
        if read_addr in bank:
            expect = shadow[read_addr]
        elif read_addr - ACTIVE in bank:
            expect = bank[read_addr - ACTIVE][1]
        elif read_addr == 0x014:
            expect = enable
        elif read_addr in glob:
            expect = glob[read_addr][2] if glob[read_addr][1] != "wo" else 0
        else:
            expect = None
        cases.append((addr, data, strb, err, read_addr, 0 if expect is not None else 1, expect or 0))
    return cases


# Read timing: the latest cycle, counted from a read's setup phase, in which an
# event, applying strobe or input change is still returned by that read. Status
# bits and the commit change at the end of their cycle, counters one cycle
# later, and the read samples in its wait state, one cycle after the setup.
READ_SEES_UP_TO = {"irq": 0, "err": 0, "commit": 0, "count": -1, "busy": 1, "seq": 1}

# The base-station build's own sources: the UCI interrupt bit, UCIS, and the
# commit as seen through an active UCI descriptor word
READ_SEES_UP_TO_UCI = {"uci_irq": 0, "ucis": -1, "uci_commit": 0}


def read_timing_cases(build):
    """Source, cycle relative to the setup phase (-2 to 2), and whether the read sees it."""
    sources = dict(READ_SEES_UP_TO)
    if build.uci:
        sources.update(READ_SEES_UP_TO_UCI)
    return [(source, offset, int(offset <= last))
            for source, last in sources.items() for offset in range(-2, 3)]


class Packer:
    def __init__(self):
        self.value = 0
        self.width = 0

    def add(self, value, width):
        assert 0 <= value < (1 << width)
        self.value = (self.value << width) | value
        self.width += width


def uci_image(writes):
    """The packed uci_bank_t value of the UCI descriptor words written."""
    packer = Packer()
    for d in reversed(range(NUM_UCI)):
        low = writes[UCI_DESC_LO0 + 8 * d]
        high = writes[UCI_DESC_LO0 + 8 * d + 4]
        packer.add(low & 1, 1)
        packer.add((low >> 16) & 0xFFF, 12)
        packer.add(high & 0x3FFF, 14)
        packer.add((high >> 16) & 0x7FF, 11)
    return packer


def bank_image(rng, build):
    """A legal shadow bank as register writes, its packed bank_t value and, in
    the base-station build, its packed UCI table."""
    writes = {}
    for addr in build.bank_by_addr:
        writes[addr] = random_value(rng, addr, True, build.bank_by_addr) & \
            build.bank_by_addr[addr][2]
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
    packer.add(cfg & 0x7, 3)
    packer.add((cfg >> 4) & 0x3, 2)
    packer.add((cfg >> 8) & 1, 1)
    packer.add(writes[0x044], 16)
    packer.add(writes[0x048], 20)
    packer.add((cfg >> 12) & 1, 1)
    packer.add(writes[SCREEN_THR1] & 0xFF, 8)
    for level in reversed(range(SCREEN_LEVELS_THR0)):
        packer.add((writes[SCREEN_THR0] >> (8 * level)) & 0xFF, 8)
    return writes, packer, uci_image(writes) if build.uci else None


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


# The counters share one reset value in the header, CTRL has none and CAPS
# has one for each build
HEADER_RESETS_OPTIONAL = {f"CMR_{name}_RESET" for name in (
    "CTRL", "CAPS", "SLOTS_OPENED", "SLOTS_DROPPED", "RECORDS", "DCIS", "BEATS_DROPPED", "PAIRS_SKIPPED",
    "DEADLINE_JOBS", "PBCHS")}


def check_header(path):
    """The header must give every address and reset value of the register table."""
    value = read_header(path)
    for addr, name, access, reset, mask in GLOBAL:
        assert value(f"CMR_{name}") == addr, name
        if f"CMR_{name}_RESET" in HEADER_RESETS_OPTIONAL:
            continue
        assert value(f"CMR_{name}_RESET") == reset, name
    assert value("CMR_ID_RESET") == slots.ID_VALUE and value("CMR_VERSION_RESET") == VERSION_VALUE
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
    assert value("CMR_CFG_LIST_MASK") | value("CMR_CFG_MU_MASK") | value("CMR_CFG_ET_EN") | \
        value("CMR_CFG_SCREEN_EN") == BANK_BY_ADDR[0x040][2]
    assert value("CMR_CFG_SCREEN_EN") == CFG_SCREEN_EN
    for level, al in enumerate((1, 2, 4, 8)):
        assert value(f"CMR_SCREEN_THR0_AL{al}_MASK") == 0xFF << (8 * level)
        assert value(f"CMR_SCREEN_THR0_AL{al}_SHIFT") == 8 * level
    assert value("CMR_SCREEN_THR1_AL16_MASK") == BANK_BY_ADDR[SCREEN_THR1][2]
    assert value("CMR_SCREEN_THR1_AL16_SHIFT") == 0
    assert value("CMR_SCREEN_THR0_RESET") == BANK_RESET[SCREEN_THR0]
    assert value("CMR_SCREEN_THR1_RESET") == BANK_RESET[SCREEN_THR1]
    assert value("CMR_PBCH_CFG_NID_MASK") | value("CMR_PBCH_CFG_LMAX_MASK") == PBCH_CFG_MASK
    assert value("CMR_PBCH_CFG_NID_MAX") == NID_MAX
    assert value("CMR_PBCH_DESC_VALID") | value("CMR_PBCH_DESC_CCE_MASK") | \
        value("CMR_PBCH_DESC_V_MASK") == PBCH_DESC_MASK
    assert value("CMR_PBCH_DESC_CCE_MAX") == PBCH_CCE_MAX
    assert {code: value(f"CMR_CFG_LIST_{size}") for code, size in slots.LIST_CODES.items()} == \
        {code: code for code in slots.LIST_CODES}
    assert value("CMR_NUM_PBCH") == NUM_PBCH
    assert value("CMR_IRQ_PBCH") == 1 << 5 and value("CMR_IRQ_ALL") == 0x3F
    assert value("CMR_IRQ_UCI") == 1 << 6 and value("CMR_IRQ_ALL_BASE_STATION") == IRQ_MASK_BASE_STATION
    assert value("CMR_CAPS") == slots.CAPS and value("CMR_UCIS") == UCIS
    assert value("CMR_CAPS_RESET_PHONE") == CAPS_PHONE
    assert value("CMR_CAPS_SCREEN") == CAPS_SCREEN
    assert value("CMR_CAPS_RESET_BASE_STATION") == CAPS_BASE_STATION
    assert value("CMR_CAPS_UCI") | value("CMR_CAPS_NUM_UCI_MASK") >= CAPS_BASE_STATION
    assert (CAPS_BASE_STATION & value("CMR_CAPS_NUM_UCI_MASK")) >> \
        value("CMR_CAPS_NUM_UCI_SHIFT") == NUM_UCI == value("CMR_NUM_UCI")
    for i in range(NUM_UCI):
        assert value("CMR_UCI_DESC_LO", i) == UCI_DESC_LO0 + 8 * i
        assert value("CMR_UCI_DESC_HI", i) == UCI_DESC_LO0 + 8 * i + 4
    assert value("CMR_UCI_DESC_RESET") == 0
    assert value("CMR_UCI_DESC_VALID") | value("CMR_UCI_DESC_START_MASK") == UCI_LO_MASK
    assert value("CMR_UCI_DESC_E_MASK") | value("CMR_UCI_DESC_A_MASK") == UCI_HI_MASK


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--header", default=os.path.join(os.path.dirname(__file__), "..", "..", "..",
                                                         "sw", "cmr_regs.h"))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    model_agrees()
    check_header(args.header)

    # One set of files per build, the base-station build's named with _uci
    for build in (Build(False), Build(True)):
        write_build(args.out, rng, build)


def write_build(folder, rng, build):
    def name(base):
        return os.path.join(folder, f"{base}{build.suffix}.txt")

    with open(name("regmap"), "w") as out:
        for addr, kind, err, reset, mask in register_map(build):
            out.write(f"{addr:03x} {kind} {err} {reset:08x} {mask:08x}\n")

    with open(name("writes"), "w") as out:
        for addr, data, strb, err, read_addr, read_err, expect in write_cases(rng, 3000, build):
            out.write(f"{addr:03x} {data:08x} {strb:x} {err} {read_addr:03x} {read_err} {expect:08x}\n")

    with open(name("read_timing"), "w") as out:
        for source, offset, seen in read_timing_cases(build):
            out.write(f"{source} {offset} {seen}\n")

    with open(name("banks"), "w") as out:
        for _ in range(4):
            writes, packer, uci = bank_image(rng, build)
            out.write(f"B {packer.width} {packer.value:x}\n")
            if uci:
                out.write(f"U {uci.width} {uci.value:x}\n")
            for addr, data in writes.items():
                out.write(f"{addr:03x} {data:08x}\n")
            out.write("E\n")


if __name__ == "__main__":
    main()
