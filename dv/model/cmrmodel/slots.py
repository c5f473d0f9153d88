"""Slots, configuration banks, expansion and the record stream of the instance."""

from dataclasses import dataclass, field

import numpy as np

from . import records

NUM_DESC = 48
NUM_RNTI = 8
NUM_SIZE = 4
MAX_JOBS = 40
MAX_CCE = 96
SB_PER_CCE = 108
SB_PER_BEAT = 8
MAX_BEATS = 1296
EXPANSION_CYCLES = 96
DEADLINE_REACH = 1 << 17
A_MIN = 12
A_MAX = 140
CRC_LEN = 24

# Broadcast channel
NUM_PBCH = 4
NID_MAX = 1007
PBCH_A = 32
PBCH_AL_CODE = 3
PBCH_CCE_MAX = 88
LMAX_CODES = {0: 4, 1: 8, 2: 64}

# Uplink control, base-station build only
NUM_UCI = 32
UCI_GROUP = 4
SB_PER_BANK = MAX_BEATS * SB_PER_BEAT
SB_PER_START = 4

# Register map
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
SLOT_SEQ = 0x018
ERR_STATUS = 0x01C
SLOTS_OPENED = 0x020
SLOTS_DROPPED = 0x024
RECORDS = 0x028
DCIS = 0x02C
BEATS_DROPPED = 0x030
PAIRS_SKIPPED = 0x034
DEADLINE_JOBS = 0x038
PBCHS = 0x03C
CAPS = 0x3F0
CFG = 0x040
DEADLINE_GUARD = 0x044
CYCLES_PER_MS = 0x048
CINIT0 = 0x050
CINIT1 = 0x054
SCREEN_THR0 = 0x058
SCREEN_THR1 = 0x05C
DCI_SIZE0 = 0x060
RNTI0 = 0x080
DESC0 = 0x100
PBCH_CFG = 0x1C0
PBCH_KMASK = 0x1C4
PBCH_KVAL = 0x1C8
PBCH_DESC0 = 0x1D0
UCI_DESC0 = 0x200
UCIS = 0x3F4
ACTIVE_OFFSET = 0x400

CTRL_COMMIT = 1
CTRL_CANCEL = 2
CTRL_ABORT = 4

IRQ_SUMMARY = 1 << 0
IRQ_DCI = 1 << 1
IRQ_COMMIT = 1 << 2
IRQ_ABORT_DONE = 1 << 3
IRQ_ERROR = 1 << 4
IRQ_PBCH = 1 << 5
IRQ_UCI = 1 << 6
IRQ_MASK = 0x3F
IRQ_MASK_BS = 0x7F

# ERR_STATUS bits: BEATS_DROPPED, PAIRS_SKIPPED, SLOT_DROPPED, DEADLINE
ERR_MASK = 0xF

# CFG.LIST codes, log2 of the list size. 0 and 5 to 7 are refused.
LIST_CODES = {1: 2, 2: 4, 3: 8, 4: 16}

ID_VALUE = 0x434D5253
VERSION_VALUE = 0x00010004
# CAPS of the phone build, which the model is, and of the base-station build
CAPS_VALUE = 0x00000002
CAPS_VALUE_BS = 0x00002003

# Writable bits of every shadow register
BANK_FIELDS = {CFG: 0x1137, DEADLINE_GUARD: 0xFFFF, CYCLES_PER_MS: 0xFFFFF,
               CINIT0: 0x7FFFFFFF, CINIT1: 0x7FFFFFFF}
BANK_FIELDS.update({SCREEN_THR0: 0xFFFFFFFF, SCREEN_THR1: 0xFF})
BANK_FIELDS.update({DCI_SIZE0 + 4 * i: 0xFF for i in range(NUM_SIZE)})
BANK_FIELDS.update({RNTI0 + 4 * i: 0xFFFF for i in range(NUM_RNTI)})
BANK_FIELDS.update({DESC0 + 4 * i: 0xFF0F77F7 for i in range(NUM_DESC)})
BANK_FIELDS.update({PBCH_CFG: 0x303FF, PBCH_KMASK: 0xFFFFFFFF, PBCH_KVAL: 0xFFFFFFFF})
BANK_FIELDS.update({PBCH_DESC0 + 4 * i: 0x77F1 for i in range(NUM_PBCH)})

BANK_RESET = {address: 0 for address in BANK_FIELDS}
BANK_RESET.update({CFG: 0x3, DEADLINE_GUARD: 0x800, CYCLES_PER_MS: 0x61A80})
# Default screen thresholds, 255 at every aggregation level
BANK_RESET.update({SCREEN_THR0: 0xFFFFFFFF, SCREEN_THR1: 0xFF})

# UCI descriptors: LO holds VALID and START, HI holds E and A
UCI_FIELDS = {}
for _index in range(NUM_UCI):
    UCI_FIELDS[UCI_DESC0 + 8 * _index] = 0x0FFF0001
    UCI_FIELDS[UCI_DESC0 + 8 * _index + 4] = 0x07FF3FFF
BANK_FIELDS_BS = {**BANK_FIELDS, **UCI_FIELDS}

# Reset values of the registers outside the banks
STATUS_REGS = {
    ID: ID_VALUE, VERSION: VERSION_VALUE, STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0,
    SLOT_SEQ: 0, ERR_STATUS: 0, SLOTS_OPENED: 0, SLOTS_DROPPED: 0, RECORDS: 0, DCIS: 0,
    BEATS_DROPPED: 0, PAIRS_SKIPPED: 0, DEADLINE_JOBS: 0, PBCHS: 0, CAPS: CAPS_VALUE,
}
READ_ONLY = {ID, VERSION, STATUS, SLOT_SEQ, SLOTS_OPENED, SLOTS_DROPPED, RECORDS, DCIS,
             BEATS_DROPPED, PAIRS_SKIPPED, DEADLINE_JOBS, PBCHS, CAPS}


def bank_fields(uci_en=False):
    return BANK_FIELDS_BS if uci_en else BANK_FIELDS


def is_bank(address, uci_en=False):
    return address in bank_fields(uci_en)


def is_active(address, uci_en=False):
    return address - ACTIVE_OFFSET in bank_fields(uci_en)


def status_regs(uci_en=False):
    """Reset values of the registers outside the banks in one build."""
    if not uci_en:
        return dict(STATUS_REGS)
    return {**STATUS_REGS, CAPS: CAPS_VALUE_BS, UCIS: 0}


def read_only(uci_en=False):
    return READ_ONLY | ({UCIS} if uci_en else set())


def legal_value(address, value):
    """False for the field values that a shadow write refuses."""
    if address == CFG:
        return value & 0x7 in LIST_CODES
    if DCI_SIZE0 <= address < DCI_SIZE0 + 4 * NUM_SIZE:
        size = value & 0xFF
        return size == 0 or A_MIN <= size <= A_MAX
    if DESC0 <= address < DESC0 + 4 * NUM_DESC:
        return (value >> 12) & 0x7 <= 4 and (value >> 4) & 0x7F <= 95
    if address == PBCH_CFG:
        return value & 0x3FF <= NID_MAX and (value >> 16) & 0x3 != 3
    if PBCH_DESC0 <= address < PBCH_DESC0 + 4 * NUM_PBCH:
        return (value >> 4) & 0x7F <= PBCH_CCE_MAX
    return True


def desc_word(valid=1, css=0, seed=0, cce=0, al_code=0, size_mask=1, rnti_mask=1):
    return (int(valid) | int(css) << 1 | int(seed) << 2 | cce << 4 | al_code << 12
            | size_mask << 16 | rnti_mask << 24)


def pbch_cfg_word(n_id=0, lmax=0):
    """PBCH_CFG value, lmax as the register code (0 = 4, 1 = 8, 2 = 64)."""
    return (n_id & 0x3FF) | (lmax & 0x3) << 16


def pbch_desc_word(valid=1, cce=0, v=0):
    return int(valid) | (cce & 0x7F) << 4 | (v & 0x7) << 12


def uci_desc_words(valid=1, start=0, e=0, a=0):
    """UCI_DESC_LO and UCI_DESC_HI values."""
    return (int(valid) | (start & 0xFFF) << 16, (e & 0x3FFF) | (a & 0x7FF) << 16)


def uci_desc_fields(low, high):
    return {"valid": low & 1, "start": (low >> 16) & 0xFFF, "e": high & 0x3FFF,
            "a": (high >> 16) & 0x7FF}


def uci_range(a, e, start):
    """Why a UCI descriptor is out of range for the decoder, or None."""
    from . import construct
    reason = construct.uci_out_of_range(a, e)
    if reason is None and SB_PER_START * start + e > SB_PER_BANK:
        reason = "soft bits past the bank"
    return reason


def pbch_desc_fields(word):
    return {"valid": word & 1, "cce": (word >> 4) & 0x7F, "v": (word >> 12) & 0x7}


def desc_fields(word):
    return {
        "valid": word & 1, "css": (word >> 1) & 1, "seed": (word >> 2) & 1,
        "cce": (word >> 4) & 0x7F, "al_code": (word >> 12) & 0x7,
        "size_mask": (word >> 16) & 0xF, "rnti_mask": (word >> 24) & 0xFF,
    }


class Bank:
    """One register bank as its register image (byte address to value)."""

    def __init__(self, image=None, uci_en=False):
        self.uci_en = uci_en
        if image is None:
            image = dict(BANK_RESET)
            if uci_en:
                image.update({address: 0 for address in UCI_FIELDS})
        self.image = dict(image)

    def copy(self):
        return Bank(self.image, self.uci_en)

    def write(self, address, value):
        self.image[address] = value & bank_fields(self.uci_en)[address]

    def uci_desc(self, index):
        if not self.uci_en:
            return {"valid": 0, "start": 0, "e": 0, "a": 0}
        return uci_desc_fields(self.image[UCI_DESC0 + 8 * index],
                               self.image[UCI_DESC0 + 8 * index + 4])

    def uci_groups(self):
        """G, the number of groups of four UCI descriptors that hold a VALID one."""
        return sum(any(self.uci_desc(UCI_GROUP * group + i)["valid"] for i in range(UCI_GROUP))
                   for group in range(NUM_UCI // UCI_GROUP))

    def expansion_cycles(self):
        return EXPANSION_CYCLES + self.uci_groups()

    @property
    def list_size(self):
        return LIST_CODES[self.image[CFG] & 0x7]

    @property
    def mu(self):
        return (self.image[CFG] >> 4) & 0x3

    @property
    def et_en(self):
        return (self.image[CFG] >> 8) & 1

    @property
    def guard(self):
        return self.image[DEADLINE_GUARD]

    @property
    def cycles_per_ms(self):
        return self.image[CYCLES_PER_MS]

    def deadline(self, guard=None):
        """Deadline counter value loaded at the strobe that closes a slot.

        The slot time comes from this bank, the active one after that strobe's
        commit, and the guard from the closing slot's own snapshot.
        """
        return (self.cycles_per_ms >> self.mu) - (self.guard if guard is None else guard)

    @property
    def rntis(self):
        return [self.image[RNTI0 + 4 * i] for i in range(NUM_RNTI)]

    @property
    def sizes(self):
        return [self.image[DCI_SIZE0 + 4 * i] for i in range(NUM_SIZE)]

    @property
    def cinits(self):
        return [self.image[CINIT0], self.image[CINIT1]]

    def desc(self, index):
        return desc_fields(self.image[DESC0 + 4 * index])

    @property
    def n_id(self):
        return self.image[PBCH_CFG] & 0x3FF

    @property
    def lmax(self):
        """L_max as its register code: 0 = 4, 1 = 8, 2 = 64."""
        return (self.image[PBCH_CFG] >> 16) & 0x3

    @property
    def known_mask(self):
        return self.image[PBCH_KMASK]

    @property
    def known_val(self):
        return self.image[PBCH_KVAL]

    def pbch_desc(self, index):
        return pbch_desc_fields(self.image[PBCH_DESC0 + 4 * index])

    def pbch_count(self):
        """P, the number of PBCH descriptors with VALID set."""
        return sum(self.pbch_desc(i)["valid"] for i in range(NUM_PBCH))

    def pbch_snapshot(self):
        """The PBCH fields a slot takes into its context when it opens."""
        return {"n_id": self.n_id, "lmax": self.lmax, "mask": self.known_mask,
                "kval": self.known_val}


@dataclass
class Job:
    index: int
    desc: int
    css: int
    cce: int
    al_code: int
    size_index: int
    a: int
    c_init: int
    rnti_mask: int
    read_cycle: int = 0
    pbch: bool = False
    v: int = 0
    uci: bool = False
    start: int = 0
    uci_e: int = 0
    out_of_range: str = None

    @property
    def al(self):
        return 1 << self.al_code

    @property
    def e(self):
        return self.uci_e if self.uci else SB_PER_CCE * self.al

    @property
    def first_soft_bit(self):
        return SB_PER_START * self.start if self.uci else SB_PER_CCE * self.cce

    @property
    def k(self):
        return self.a + CRC_LEN

    def key(self):
        return (self.cce, self.al_code, self.a, self.c_init)


def pbch_job(bank, index, pdesc):
    """Job of PBCH descriptor pdesc, token fields as for the pipeline.

    V bit 2 is cleared at L_max 4. A PBCH job's list position is known only
    when the second pass has ended, so its read_cycle is the last expansion
    cycle.
    """
    desc = bank.pbch_desc(pdesc)
    v = desc["v"] & (0x3 if bank.lmax == 0 else 0x7)
    return Job(index, pdesc, 0, desc["cce"], PBCH_AL_CODE, 0, PBCH_A, bank.n_id, 0x01,
               EXPANSION_CYCLES, pbch=True, v=v)


def uci_jobs(bank):
    """UCI jobs of the UCI pass, one per VALID descriptor in descriptor order.

    A group of four descriptors with a VALID one takes an expansion cycle, so
    a job's read_cycle is the number of such groups up to its own.
    """
    jobs = []
    cycle = 0
    for group in range(NUM_UCI // UCI_GROUP):
        members = [UCI_GROUP * group + i for i in range(UCI_GROUP)]
        valid = [index for index in members if bank.uci_desc(index)["valid"]]
        if not valid:
            continue
        cycle += 1
        for index in valid:
            desc = bank.uci_desc(index)
            jobs.append(Job(len(jobs), index, 0, 0, 0, 0, desc["a"], 0, 0, cycle, uci=True,
                            start=desc["start"], uci_e=desc["e"],
                            out_of_range=uci_range(desc["a"], desc["e"], desc["start"])))
    return jobs


def expand(bank):
    """Job list and skipped-pair count of one slot.

    Each job keeps read_cycle, the expansion cycle (1 to 96 + G after the
    strobe) in which the descriptor that created it was read. UCI jobs come
    first and PBCH jobs last, in descriptor order. The PBCH list entries are
    held back from the start, so PDCCH pairs are skipped once the list, UCI
    jobs included, has 40 - P jobs.
    """
    jobs = uci_jobs(bank)
    groups = bank.uci_groups()
    skipped = 0
    pdcch_max = MAX_JOBS - bank.pbch_count()
    for pass_index, css in enumerate((1, 0)):
        for index in range(NUM_DESC):
            desc = bank.desc(index)
            if not desc["valid"] or desc["css"] != css:
                continue
            al = 1 << desc["al_code"]
            for size_index in range(NUM_SIZE):
                if not (desc["size_mask"] >> size_index) & 1:
                    continue
                a = bank.sizes[size_index]
                if (desc["al_code"] > 4 or desc["cce"] + al > MAX_CCE or a == 0
                        or desc["rnti_mask"] == 0 or a + CRC_LEN > SB_PER_CCE * al):
                    skipped += 1
                    continue
                c_init = bank.cinits[desc["seed"]]
                pair = (desc["cce"], desc["al_code"], a, c_init)
                hit = next((job for job in jobs if job.key() == pair), None)
                if hit is not None:
                    hit.rnti_mask |= desc["rnti_mask"]
                elif len(jobs) >= pdcch_max:
                    skipped += 1
                else:
                    jobs.append(Job(len(jobs), index, css, desc["cce"], desc["al_code"],
                                    size_index, a, c_init, desc["rnti_mask"],
                                    groups + 1 + pass_index * NUM_DESC + index))
    for pdesc in range(NUM_PBCH):
        if bank.pbch_desc(pdesc)["valid"]:
            jobs.append(pbch_job(bank, len(jobs), pdesc))
            jobs[-1].read_cycle += groups
    return jobs, skipped


# Soft-bit packets


def pack_beats(soft):
    """64-bit beats of a soft-bit sequence, soft bit i in beat i / 8, lane i mod 8."""
    soft = np.asarray(soft, dtype=np.int64)
    padded = np.zeros(-(-len(soft) // SB_PER_BEAT) * SB_PER_BEAT, dtype=np.int64)
    padded[: len(soft)] = soft
    beats = []
    for start in range(0, len(padded), SB_PER_BEAT):
        word = 0
        for lane, value in enumerate(padded[start:start + SB_PER_BEAT]):
            word |= (int(value) & 0x3F) << (8 * lane)
        beats.append(word)
    return beats


def unpack_beat(word):
    values = []
    for lane in range(SB_PER_BEAT):
        value = (word >> (8 * lane)) & 0x3F
        values.append(value - 64 if value & 0x20 else value)
    return values


@dataclass
class Beat:
    data: int
    first: bool = False
    tag: int = 0
    last: bool = False

    @property
    def tuser(self):
        return int(self.first) | (self.tag & 0xF) << 1


# Slot state kept by the model


@dataclass
class Slot:
    seq: int
    ctx: int
    gen: int
    bank: Bank
    jobs: list
    skipped: int
    soft: list = field(default_factory=list)
    had_packet: bool = False
    frozen: bool = False
    short: bool = False
    beats: int = 0
    aborted: bool = False
    abort_all: bool = False
    deadline_all: bool = False
    deadline_jobs: set = None
    starts: list = None
    start_anchor: int = -1
    flexible: str = ""
    deadline_strobe: int = -1
    deadline_offset: int = 0
    overrun: dict = None
    group: int = -1
    lost: bool = False
    epoch: int = 0
    posted_before_abort: int = -1
    expansion: int = EXPANSION_CYCLES
    range_flexible: bool = False

    @property
    def pbch(self):
        """The slot's snapshot of N_ID, L_max and the known mask and values."""
        return self.bank.pbch_snapshot()


class Instance:
    """Slot-level model of the instance, driven by events in the order they happen.

    Time inside a slot is tracked only where a rule depends on it: the strobe
    cycle (expansion running) and the cycle of commits and aborts relative to
    the latest strobe. Everything that depends on decode speed is left to the
    caller, which states whether a context is still busy where that matters.
    """

    def __init__(self, decode, pbch_decode=None, uci_en=False, uci_decode=None):
        self.decode = decode
        self.pbch_decode = pbch_decode
        self.pbch_results = {}
        self.uci_en = uci_en
        self.uci_decode = uci_decode
        self.uci_results = {}
        self.queues = []
        self.epoch = 0
        self.next_group = 0
        self.contexts = [None, None]
        self.clear()

    def reset(self):
        """Reset: slots still busy lose whatever they had not posted."""
        for slot in self.contexts:
            if slot is not None:
                slot.lost = True
        self.epoch += 1
        self.clear()

    def clear(self):
        self.shadow = Bank(uci_en=self.uci_en)
        self.active = Bank(uci_en=self.uci_en)
        self.generation = 0
        self.pending = False
        self.applied = False
        self.seq = -1
        self.slots = {}
        self.contexts = [None, None]
        self.next_ctx = 0
        self.last_open = None
        self.last_strobe_dropped = False
        self.open_cycle = None
        self.open_expansion = EXPANSION_CYCLES
        self.mode = "idle"
        self.waiting = None
        self.carry_beats = 0
        self.carry_group = -1

    # Configuration

    def apb_write(self, cycle, address, value, strb=0xF):
        """One write whose access phase is cycle cycles after the latest control event.

        The refusal is decided in the setup phase, one cycle before the access
        phase, from COMMIT_PENDING as it stands there. A strobe that applies a
        commit clears COMMIT_PENDING only at the end of its own cycle, so a shadow
        write set up in that cycle or earlier (access phase up to one cycle
        after it) is still refused. Returns the PSLVERR bit.
        """
        if address & 3 or strb != 0xF:
            return 1
        at_apply = self.applied and cycle == 0
        if address == CTRL:
            commit, cancel, abort = (value & CTRL_COMMIT, value & CTRL_CANCEL, value & CTRL_ABORT)
            if commit and cancel:
                return 1
            if abort:
                self.abort(cycle)
            if commit:
                self.pending = True
            if cancel and not at_apply:
                self.pending = False
            return 0
        if address in (IRQ_STATUS, ERR_STATUS, IRQ_ENABLE):
            return 0
        if is_bank(address, self.uci_en):
            if self.pending_at_setup(cycle) or not legal_value(address, value):
                return 1
            self.shadow.write(address, value)
            return 0
        return 1

    def pending_at_setup(self, cycle):
        """COMMIT_PENDING in the setup cycle of an access phase cycle cycles after
        the latest control event."""
        return self.pending or (self.applied and cycle - 1 <= 0)

    # Slots

    def release(self, done):
        """Caller's statement: the slots in done have posted all their records."""
        for ctx in (0, 1):
            if self.contexts[ctx] is not None and any(self.contexts[ctx] is s for s in done):
                self.contexts[ctx] = None

    def strobe(self, cycle, busy=None, starts=None):
        """One slot strobe in absolute cycle. busy: caller's statement on the needed context.

        starts: the cycles, counted from this strobe, in which the jobs of the slot
        it opens begin to read their soft bits. The specification leaves them to
        the design, so they come from the caller. With them the slot's deadline
        gives an exact set of DEADLINE records.

        Returns (opened, applied), applied when a pending commit took effect.
        """
        self.close_packet_at_strobe()
        closing = self.last_open if self.last_open and self.last_open.seq == self.seq else None
        since_open = None if self.open_cycle is None else cycle - self.open_cycle
        self.seq += 1
        expanding = since_open is not None and since_open <= self.open_expansion
        needed = self.next_ctx
        if busy is None:
            busy = self.contexts[needed] is not None
        opened = not expanding and not busy
        applied = False
        if opened and self.pending:
            self.active = self.shadow.copy()
            self.generation = (self.generation + 1) & 0xFFFF
            self.pending = False
            applied = True
        self.applied = applied
        if closing is not None:
            self.load_deadline(closing, since_open)
        if opened:
            jobs, skipped = expand(self.active)
            slot = Slot(self.seq, needed, self.generation, self.active.copy(), jobs, skipped,
                        soft=[], epoch=self.epoch, beats=self.carry_beats,
                        group=self.carry_group, expansion=self.active.expansion_cycles())
            if starts is not None:
                if len(starts) != len(jobs):
                    raise ValueError(f"slot {self.seq}: {len(starts)} start cycles for "
                                     f"{len(jobs)} jobs")
                slot.starts = list(starts)
            self.carry_beats = 0
            self.carry_group = -1
            self.slots[self.seq] = slot
            self.contexts[needed] = slot
            self.next_ctx = 1 - needed
            self.last_open = slot
            self.open_cycle = cycle
            self.open_expansion = slot.expansion
            self.last_strobe_dropped = False
            self.queues.append(slot)
        else:
            owner = self.last_open
            if owner.overrun is None:
                owner.overrun = {"first": self.seq, "count": 0, "beats": 0}
            owner.overrun["count"] += 1
            self.last_strobe_dropped = True
        return opened, applied

    def load_deadline(self, slot, since_open):
        """Deadline of slot loaded at the next strobe, since_open cycles after its own.

        An expiry at once is exact only when every job of the slot is appended
        after it, which the read cycle of each job's descriptor shows. A later
        expiry within DEADLINE_REACH cycles races the decoder, so those slots
        accept DEADLINE for any suffix of their jobs.
        """
        value = self.active.deadline(slot.bank.guard)
        slot.deadline_strobe = self.seq
        slot.deadline_offset = 2 + max(value, 0)
        if slot.starts is not None:
            # past the deadline from expiry on, so a job starting there is retired
            expiry = since_open + slot.deadline_offset
            slot.deadline_jobs = {job.index for job, start in zip(slot.jobs, slot.starts)
                                  if start >= expiry}
            return
        # An out-of-range UCI job is never retired by the deadline
        retirable = [job for job in slot.jobs if not job.out_of_range]
        if value < 1:
            if retirable and min(job.read_cycle for job in retirable) > since_open + 4:
                slot.deadline_all = True
            elif retirable:
                slot.flexible = slot.flexible or "deadline"
        elif value < DEADLINE_REACH and retirable:
            slot.flexible = slot.flexible or "deadline"

    def abort(self, offset):
        """ABORT write offset cycles after the latest strobe.

        During expansion of the latest slot no job of it can have posted a
        record, so the whole slot is ABORTED. Any other busy slot may already
        have posted some records. In a strobe cycle (offset 0) the slot opened
        by that strobe is left alone. A slot whose deadline, loaded at the latest
        strobe, expired before the ABORT cycle may hold DEADLINE records ahead of
        the ABORTED ones. In the expiry cycle itself ABORT wins.
        """
        for slot in (self.contexts[0], self.contexts[1]):
            if slot is None:
                continue
            latest = slot is self.last_open and slot.seq == self.seq
            if latest and offset == 0:
                continue
            slot.aborted = True
            if latest and offset <= slot.expansion:
                # A UCI job is final when appended, so the RANGE records at the
                # head of the list can enter the FIFO from the second expansion
                # cycle on, ahead of the ABORT.
                if offset >= 2 and slot.jobs and slot.jobs[0].out_of_range:
                    slot.range_flexible = True
                slot.abort_all = True
            elif slot.abort_all:
                continue
            elif slot.deadline_strobe == self.seq and offset > slot.deadline_offset:
                slot.flexible = "deadline_abort"
            else:
                slot.flexible = "abort"

    def settle_abort(self, posted):
        """The caller states that exactly the first `posted` job records of the
        slot aborted last entered the result FIFO before the ABORT write took
        effect, so every later record of it is ABORTED.

        One more than the slot's job count states that its summary entered too,
        at the latest in the cycle of the ABORT write. A record entering at the
        same edge as the write is posted normally, so the summary then carries
        no ABORTED flag, and the slot's context was released by it.
        """
        slots = [s for s in self.contexts if s is not None and s.flexible == "abort"]
        if len(slots) != 1:
            raise ValueError("settle_abort needs exactly one slot aborted in mid-decode")
        slot = slots[0]
        if not 0 <= posted <= len(slot.jobs) + 1:
            raise ValueError(f"slot {slot.seq} has {len(slot.jobs)} jobs, not {posted} posted")
        slot.flexible = ""
        slot.posted_before_abort = posted
        if posted > len(slot.jobs):
            slot.aborted = False

    # Soft-bit stream

    def count_discard(self, count=1):
        """A discarded beat goes to the overrun entry after a dropped strobe, else to
        the next summary issued. That summary is the oldest busy slot's, unless it
        has been issued already, so such counts are checked as a sum over the slots
        in between. While the caller states that a slot's summary waits for room in
        the result FIFO, that summary is skipped, and with no later slot busy the
        beats go to the next slot opened."""
        if self.seq < 0:
            raise ValueError("beat before the first strobe is never accepted")
        if self.last_strobe_dropped:
            self.last_open.overrun["beats"] += count
            return
        busy = sorted((s for s in self.contexts if s is not None and s is not self.waiting),
                      key=lambda s: s.seq)
        if self.waiting is not None and not busy:
            self.carry_beats += count
            return
        target = busy[0] if busy else self.last_open
        target.beats += count
        if target is not self.last_open:
            group = target.group if target.group >= 0 else self.last_open.group
            if group < 0:
                group = self.next_group
                self.next_group += 1
            for slot in busy:
                slot.group = group
            self.last_open.group = group

    def close_packet_at_strobe(self):
        slot = self.last_open
        if slot is None:
            return
        if self.mode == "write":
            slot.frozen = True
            slot.short = True
            self.mode = "discard"
        if slot.seq == self.seq and not slot.frozen:
            slot.frozen = True
            slot.short = True

    def beat(self, beat):
        """One beat taken from the stream. Returns False when the beat is held back."""
        if self.seq < 0:
            return False
        if beat.first and self.mode in ("write", "discard"):
            if self.mode == "write":
                self.last_open.frozen = True
                self.last_open.short = True
            self.mode = "idle"
        if self.mode == "write":
            slot = self.last_open
            if len(slot.soft) < MAX_BEATS * SB_PER_BEAT:
                slot.soft.extend(unpack_beat(beat.data))
            else:
                self.count_discard()
            if beat.last:
                slot.frozen = True
                self.mode = "idle"
            return True
        if self.mode == "discard":
            self.count_discard()
            if beat.last:
                self.mode = "idle"
            return True
        if not beat.first:
            self.count_discard()
            return True
        distance = (beat.tag - self.seq) % 16
        if 1 <= distance <= 7:
            return False
        slot = self.last_open
        if distance == 0 and not self.last_strobe_dropped and slot.seq == self.seq \
                and not slot.had_packet:
            slot.had_packet = True
            slot.soft.extend(unpack_beat(beat.data))
            if beat.last:
                slot.frozen = True
            else:
                self.mode = "write"
            return True
        self.count_discard()
        self.mode = "idle" if beat.last else "discard"
        return True

    # Records

    def job_soft_bits(self, slot, job):
        start = SB_PER_CCE * job.cce
        soft = np.zeros(job.e, dtype=np.int64)
        written = np.asarray(slot.soft[start:start + job.e], dtype=np.int64)
        soft[: len(written)] = written
        return soft

    @staticmethod
    def written_beats(slot):
        """Written length of a slot's packet in beats, final once the slot is frozen."""
        return len(slot.soft) // SB_PER_BEAT

    def job_complete(self, slot, job):
        """True when the beat holding the job's last soft bit was written."""
        last = job.first_soft_bit + job.e - 1
        return last // SB_PER_BEAT < self.written_beats(slot)

    def job_outcome(self, slot, job):
        bank = slot.bank
        result = self.decode(self.job_soft_bits(slot, job), {
            "a": job.a, "e": job.e, "c_init": job.c_init, "rnti_mask": job.rnti_mask,
            "list_size": bank.list_size, "et_en": bank.et_en}, bank.rntis)
        return result

    def pbch_outcome(self, slot, job):
        """Model decode of a PBCH job under its slot's snapshot, cached per soft bits."""
        soft = self.job_soft_bits(slot, job)
        config = slot.pbch
        key = (soft.tobytes(), config["n_id"], config["lmax"], job.v, config["mask"],
               config["kval"], slot.bank.list_size, slot.bank.et_en)
        if key not in self.pbch_results:
            decode = self.pbch_decode
            if decode is None:
                from . import pbch
                decode = pbch.decode
            self.pbch_results[key] = decode(soft, config["n_id"], config["lmax"], job.v,
                                            config["mask"], config["kval"],
                                            list_size=slot.bank.list_size,
                                            et_en=slot.bank.et_en)
        return self.pbch_results[key]

    def pbch_records(self, slot, job, counts):
        """Primary record and retired alternatives of a PBCH job, and its status."""
        lmax = slot.pbch["lmax"]

        def record(status, payload=0, mask=0, metric=0, cycles=0, incomplete=False):
            return records.pbch_record(slot.seq, slot.gen, job.index, job.desc, job.cce, job.v,
                                       lmax, status, payload=payload, mask=mask,
                                       metric=metric, cycles=cycles, incomplete=incomplete)

        alt = alt2 = None
        if slot.abort_all or 0 <= slot.posted_before_abort <= job.index:
            status = records.ABORTED
            primary = record(status)
        elif slot.deadline_all or (slot.deadline_jobs and job.index in slot.deadline_jobs):
            status = records.DEADLINE
            primary = record(status)
        else:
            result = self.pbch_outcome(slot, job)
            incomplete = not self.job_complete(slot, job)
            status = records.FOUND if result.found and not incomplete else records.NOT_FOUND
            primary = record(status, result.payload if result.found else 0,
                             result.applied_mask, result.metric if result.found else 0, 1,
                             incomplete)
            if slot.flexible == "abort":
                alt = record(records.ABORTED)
            elif slot.flexible in ("deadline", "deadline_abort"):
                alt = record(records.DEADLINE)
            if slot.flexible == "deadline_abort":
                alt2 = record(records.ABORTED)
        counts[status] += 1
        if status == records.FOUND:
            counts["pbch"] += 1
        masks = [records.WORD_MASK] * len(primary)
        if status in (records.FOUND, records.NOT_FOUND):
            masks[1] &= ~records.field_mask(15, 0)
        return ExpectedRecord(primary, masks, alt=alt, alt2=alt2, job=True,
                              text=records.describe(primary))

    def uci_soft_bits(self, slot, job):
        start = job.first_soft_bit
        soft = np.zeros(job.e, dtype=np.int64)
        written = np.asarray(slot.soft[start:start + job.e], dtype=np.int64)
        soft[: len(written)] = written
        return soft

    def uci_outcome(self, slot, job):
        """Model decode of an in-range UCI job, cached per soft bits and settings."""
        soft = self.uci_soft_bits(slot, job)
        key = (soft.tobytes(), job.a, job.e, slot.bank.list_size, slot.bank.et_en)
        if key not in self.uci_results:
            decode = self.uci_decode
            if decode is None:
                from . import uci
                decode = uci.decode_job
            self.uci_results[key] = decode(soft, job.a, job.e, list_size=slot.bank.list_size,
                                           et_en=slot.bank.et_en)
        return self.uci_results[key]

    def uci_records(self, slot, job, counts):
        """Primary record and retired alternatives of a UCI job, and its status.

        A RANGE record is never retired by the deadline, but an ABORT before it
        enters the FIFO makes it ABORTED.
        """
        def record(status, payload=None, metric=0, cycles=0, incomplete=False):
            return records.uci_record(slot.seq, slot.gen, job.index, job.desc, job.a, status,
                                      payload=payload, metric=metric, cycles=cycles,
                                      incomplete=incomplete)

        alt = alt2 = None
        aborted = slot.abort_all or 0 <= slot.posted_before_abort <= job.index
        head = all(other.out_of_range for other in slot.jobs[: job.index + 1])
        if job.out_of_range and slot.range_flexible and head:
            status = records.RANGE
            primary = record(status)
            alt2 = record(records.ABORTED)
        elif aborted:
            status = records.ABORTED
            primary = record(status)
        elif job.out_of_range:
            status = records.RANGE
            primary = record(status)
            if slot.flexible in ("abort", "deadline_abort"):
                alt2 = record(records.ABORTED)
        elif slot.deadline_all or (slot.deadline_jobs and job.index in slot.deadline_jobs):
            status = records.DEADLINE
            primary = record(status)
        else:
            incomplete = not self.job_complete(slot, job)
            if incomplete:
                status = records.NOT_FOUND
                primary = record(status, cycles=1, incomplete=True)
            else:
                result = self.uci_outcome(slot, job)
                status = records.FOUND if result["found"] else records.NOT_FOUND
                primary = record(status, result["payload"], result["metric"], 1)
            if slot.flexible == "abort":
                alt = record(records.ABORTED)
            elif slot.flexible in ("deadline", "deadline_abort"):
                alt = record(records.DEADLINE)
            if slot.flexible == "deadline_abort":
                alt2 = record(records.ABORTED)
        counts[status] = counts.get(status, 0) + 1
        if status == records.FOUND:
            counts["uci"] += 1
        masks = [records.WORD_MASK] * len(primary)
        if status in (records.FOUND, records.NOT_FOUND):
            masks[1] &= ~records.field_mask(15, 0)
        return ExpectedRecord(primary, masks, alt=alt, alt2=alt2, job=True,
                              text=records.describe(primary))

    def slot_records(self, slot):
        """Expected records of an opened slot, each as a dict (see ExpectedRecord)."""
        out = []
        counts = {records.DCI: 0, records.NO_DCI: 0, records.DEADLINE: 0, records.ABORTED: 0,
                  records.RANGE: 0, "pbch": 0, "dci": 0, "uci": 0}
        for job in slot.jobs:
            if job.uci:
                out.append(self.uci_records(slot, job, counts))
                continue
            if job.pbch:
                out.append(self.pbch_records(slot, job, counts))
                continue
            alt2 = None
            if slot.abort_all:
                status = records.ABORTED
                primary = records.job_record(slot.seq, slot.gen, job, status)
                alt = None
            elif slot.deadline_all or (slot.deadline_jobs and job.index in slot.deadline_jobs):
                status = records.DEADLINE
                primary = records.job_record(slot.seq, slot.gen, job, status)
                alt = None
            elif 0 <= slot.posted_before_abort <= job.index:
                status = records.ABORTED
                primary = records.job_record(slot.seq, slot.gen, job, status)
                alt = None
            else:
                result = self.job_outcome(slot, job)
                status = records.STATUS_CODES[result["status"]]
                primary = records.job_record(
                    slot.seq, slot.gen, job, status, result["rnti_index"], result["rnti"],
                    result["metric"], 1, result["payload"],
                    incomplete=not self.job_complete(slot, job))
                alt = None
                if slot.flexible == "abort":
                    alt = records.job_record(slot.seq, slot.gen, job, records.ABORTED)
                elif slot.flexible in ("deadline", "deadline_abort"):
                    alt = records.job_record(slot.seq, slot.gen, job, records.DEADLINE)
                if slot.flexible == "deadline_abort":
                    alt2 = records.job_record(slot.seq, slot.gen, job, records.ABORTED)
            counts[status] += 1
            if status == records.DCI:
                counts["dci"] += 1
            out.append(ExpectedRecord(primary, job_masks(primary, status), alt=alt, alt2=alt2,
                                      job=True, text=records.describe(primary)))
        summary = records.summary_record(
            slot.seq, slot.gen, jobs=len(slot.jobs), dcis=counts["dci"],
            deadline=counts[records.DEADLINE], aborts=counts[records.ABORTED],
            beats=slot.beats, skipped=slot.skipped, short=slot.short, aborted=slot.aborted,
            pbchs=counts["pbch"], ucis=counts["uci"])
        masks = [records.WORD_MASK, records.WORD_MASK]
        if slot.flexible:
            masks[0] &= ~records.field_mask(17, 0)
            masks[1] &= ~records.field_mask(34, 32)
            if any(job.uci for job in slot.jobs):
                masks[1] &= ~records.field_mask(5, 0)
        if slot.range_flexible:
            masks[0] &= ~records.field_mask(5, 0)
        if slot.flexible in ("abort", "deadline_abort"):
            masks[0] &= ~records.field_mask(58, 58)
        if slot.group >= 0:
            masks[1] &= ~records.field_mask(63, 48)
        out.append(ExpectedRecord(summary, masks, summary=True, group=slot.group,
                                  text=records.describe(summary)))
        if slot.overrun:
            entry = slot.overrun
            overrun = records.summary_record(entry["first"], slot.gen, beats=entry["beats"],
                                             overrun=True, dropped=entry["count"])
            masks = [records.WORD_MASK] * 2
            if slot.aborted:
                masks[0] &= ~records.field_mask(58, 58)
            group = entry.get("group", -1)
            if group >= 0:
                masks[1] &= ~records.field_mask(63, 48)
            out.append(ExpectedRecord(overrun, masks, group=group,
                                      text=records.describe(overrun)))
        for record in out:
            record.optional = slot.lost
        return out


@dataclass
class ExpectedRecord:
    beats: list
    masks: list
    alt: list = None
    alt2: list = None
    job: bool = False
    summary: bool = False
    optional: bool = False
    group: int = -1
    text: str = ""


def job_masks(beats, status):
    """Compare masks of a job record. CYCLES depends on the design's speed."""
    masks = [records.WORD_MASK] * len(beats)
    if status in (records.DCI, records.NO_DCI):
        masks[1] = records.WORD_MASK & ~records.field_mask(15, 0)
    return masks
