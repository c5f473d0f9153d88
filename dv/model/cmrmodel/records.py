"""Result records of the interface specification, packed and unpacked beat by beat."""

TYPE_JOB = 1
TYPE_SUMMARY = 2
TYPE_PBCH = 3
TYPE_UCI = 4

DCI = 0
NO_DCI = 1
DEADLINE = 2
ABORTED = 3
STATUS_NAMES = {DCI: "DCI", NO_DCI: "NO_DCI", DEADLINE: "DEADLINE", ABORTED: "ABORTED"}
STATUS_CODES = {name: code for code, name in STATUS_NAMES.items()}

# A SCREENED job record has STATUS 4 in bits 59:57, the other job records keep
# their two-bit code in bits 59:58 with bit 57 clear. Read as the two-bit field,
# 4 is the code of DEADLINE, so the beat 0 of the two records is the same and
# only beat 1 (P and M) tells them apart.
SCREENED = 4
SCREENED_LOW = 57

FOUND = 0
NOT_FOUND = 1
PBCH_STATUS_NAMES = {FOUND: "FOUND", NOT_FOUND: "NOT_FOUND", DEADLINE: "DEADLINE",
                     ABORTED: "ABORTED"}
PBCH_A = 32

# UCI record status, three bits wide
RANGE = 4
UCI_STATUS_NAMES = {FOUND: "FOUND", NOT_FOUND: "NOT_FOUND", DEADLINE: "DEADLINE",
                    ABORTED: "ABORTED", RANGE: "RANGE"}
UCI_METRIC_MAX = (1 << 16) - 1

NO_RNTI = 15
METRIC_MAX = (1 << 20) - 1
CYCLES_MAX = (1 << 16) - 1
BEATS_MAX = (1 << 16) - 1

# (name, high bit, low bit) per beat
JOB_BEAT0 = [
    ("TYPE", 63, 60), ("STATUS", 59, 58), ("INCOMPLETE", 56, 56), ("SLOT", 55, 40),
    ("GEN", 39, 24), ("JOB", 23, 18), ("DESC", 17, 12), ("CCE", 11, 5), ("AL", 4, 2),
    ("SIZE", 1, 0),
]
JOB_BEAT1 = [
    ("A", 63, 56), ("RIDX", 55, 52), ("RNTI", 51, 36), ("METRIC", 35, 16), ("CYCLES", 15, 0),
]
SUMMARY_BEAT0 = [
    ("TYPE", 63, 60), ("ABORTED", 58, 58), ("OVERRUN", 57, 57), ("SHORT", 56, 56),
    ("SLOT", 55, 40), ("GEN", 39, 24), ("JOBS", 23, 18), ("DCIS", 17, 12),
    ("DEADLINE", 11, 6), ("ABORTS", 5, 0),
]
SUMMARY_BEAT1 = [
    ("BEATS", 63, 48), ("SKIPPED", 47, 38), ("PBCHS", 34, 32), ("DROPPED", 31, 16),
    ("SCREENED", 11, 6), ("UCIS", 5, 0),
]
PBCH_BEAT0 = [
    ("TYPE", 63, 60), ("STATUS", 59, 58), ("INCOMPLETE", 56, 56), ("SLOT", 55, 40),
    ("GEN", 39, 24), ("JOB", 23, 18), ("PDESC", 13, 12), ("CCE", 11, 5), ("V", 2, 0),
]
PBCH_BEAT1 = [("A", 63, 56), ("LMAX", 53, 52), ("METRIC", 35, 16), ("CYCLES", 15, 0)]
UCI_BEAT0 = [
    ("TYPE", 63, 60), ("STATUS", 59, 57), ("INCOMPLETE", 56, 56), ("SLOT", 55, 40),
    ("GEN", 39, 24), ("JOB", 23, 18), ("UDESC", 16, 12),
]
UCI_BEAT1 = [("A", 63, 53), ("METRIC", 31, 16), ("CYCLES", 15, 0)]

WORD_MASK = (1 << 64) - 1


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def pack_fields(layout, values):
    word = 0
    for name, high, low in layout:
        value = int(values.get(name, 0))
        width = high - low + 1
        if value < 0 or value >= (1 << width):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word |= value << low
    return word


def unpack_fields(layout, word):
    return {name: (word >> low) & ((1 << (high - low + 1)) - 1) for name, high, low in layout}


def payload_beats(payload):
    """Payload bit a_i in beat i / 64 (counted from beat 2), bit 63 - (i mod 64)."""
    count = (len(payload) + 63) // 64
    beats = [0] * count
    for i, bit in enumerate(payload):
        if int(bit):
            beats[i // 64] |= 1 << (63 - i % 64)
    return beats


def payload_bits(beats, a):
    return [(beats[i // 64] >> (63 - i % 64)) & 1 for i in range(a)]


def job_record(slot, gen, job, status, rnti_index=NO_RNTI, rnti=0, metric=0, cycles=0,
               payload=None, incomplete=False):
    """Beats of a job record. job is a slots.Job, status a status code."""
    if status == SCREENED:
        raise ValueError("a SCREENED record is built by screened_record()")
    if status in (DEADLINE, ABORTED):
        incomplete = False
    beat0 = pack_fields(JOB_BEAT0, {
        "TYPE": TYPE_JOB, "STATUS": status, "INCOMPLETE": int(incomplete),
        "SLOT": slot & 0xFFFF, "GEN": gen & 0xFFFF,
        "JOB": job.index, "DESC": job.desc, "CCE": job.cce, "AL": job.al_code,
        "SIZE": job.size_index,
    })
    if status != DCI:
        rnti_index, rnti, metric, payload = NO_RNTI, 0, 0, None
    if status in (DEADLINE, ABORTED):
        cycles = 0
    beat1 = pack_fields(JOB_BEAT1, {
        "A": job.a, "RIDX": rnti_index, "RNTI": rnti, "METRIC": min(metric, METRIC_MAX),
        "CYCLES": min(cycles, CYCLES_MAX),
    })
    beats = [beat0, beat1]
    if status == DCI:
        beats += payload_beats(payload)
    return beats


def screened_record(slot, gen, job, p, m, incomplete=False):
    """Beats of the SCREENED record of a job rejected by the pre-screen: M in
    the RNTI field, P in the METRIC field, RIDX 15, CYCLES 0 and no payload.
    INCOMPLETE is set as for NO_DCI."""
    beat0 = pack_fields(JOB_BEAT0, {
        "TYPE": TYPE_JOB, "STATUS": 0, "INCOMPLETE": int(incomplete),
        "SLOT": slot & 0xFFFF, "GEN": gen & 0xFFFF,
        "JOB": job.index, "DESC": job.desc, "CCE": job.cce, "AL": job.al_code,
        "SIZE": job.size_index,
    }) | SCREENED << SCREENED_LOW
    beat1 = pack_fields(JOB_BEAT1, {
        "A": job.a, "RIDX": NO_RNTI, "RNTI": m, "METRIC": p, "CYCLES": 0,
    })
    return [beat0, beat1]


def reverse32(value):
    """Bit i of value moved to bit 31 - i."""
    return int(f"{value & 0xFFFFFFFF:032b}"[::-1], 2)


def pbch_record(slot, gen, job, pdesc, cce, v, lmax, status, payload=0, mask=0, metric=0,
                cycles=0, incomplete=False):
    """Beats of a PBCH record. payload and mask have bit i = a_i; job is an index
    or a slots.Job. A block decoded from incomplete soft bits is NOT_FOUND
    whatever the decoder found."""
    index = getattr(job, "index", job)
    if status in (DEADLINE, ABORTED):
        mask, cycles, incomplete = 0, 0, False
    elif incomplete:
        status = NOT_FOUND
    if status != FOUND:
        payload, metric = 0, 0
    beat0 = pack_fields(PBCH_BEAT0, {
        "TYPE": TYPE_PBCH, "STATUS": status, "INCOMPLETE": int(incomplete),
        "SLOT": slot & 0xFFFF, "GEN": gen & 0xFFFF,
        "JOB": index, "PDESC": pdesc, "CCE": cce, "V": v,
    })
    beat1 = pack_fields(PBCH_BEAT1, {
        "A": PBCH_A, "LMAX": lmax, "METRIC": min(metric, METRIC_MAX),
        "CYCLES": min(cycles, CYCLES_MAX),
    })
    beat2 = (reverse32(payload) << 32) | reverse32(mask)
    return [beat0, beat1, beat2]


def uci_record(slot, gen, job, udesc, a, status, payload=None, metric=0, cycles=0,
               incomplete=False):
    """Beats of a UCI record. job is an index or a slots.Job. A UCI decoded from
    incomplete soft bits is NOT_FOUND whatever the decoder found, and only a
    NOT_FOUND record carries INCOMPLETE."""
    index = getattr(job, "index", job)
    if status in (DEADLINE, ABORTED, RANGE):
        cycles, incomplete = 0, False
    elif incomplete:
        status = NOT_FOUND
    if status != FOUND:
        payload, metric = None, 0
    beat0 = pack_fields(UCI_BEAT0, {
        "TYPE": TYPE_UCI, "STATUS": status, "INCOMPLETE": int(incomplete),
        "SLOT": slot & 0xFFFF, "GEN": gen & 0xFFFF, "JOB": index, "UDESC": udesc,
    })
    beat1 = pack_fields(UCI_BEAT1, {
        "A": a, "METRIC": min(metric, UCI_METRIC_MAX), "CYCLES": min(cycles, CYCLES_MAX),
    })
    beats = [beat0, beat1]
    if status == FOUND:
        beats += payload_beats(payload)
    return beats


def summary_record(slot, gen, jobs=0, dcis=0, deadline=0, aborts=0, beats=0, skipped=0,
                   short=False, aborted=False, overrun=False, dropped=0, pbchs=0, ucis=0,
                   screened=0):
    beat0 = pack_fields(SUMMARY_BEAT0, {
        "TYPE": TYPE_SUMMARY, "ABORTED": int(aborted), "OVERRUN": int(overrun),
        "SHORT": int(short), "SLOT": slot & 0xFFFF, "GEN": gen & 0xFFFF, "JOBS": jobs,
        "DCIS": dcis, "DEADLINE": deadline, "ABORTS": aborts,
    })
    beat1 = pack_fields(SUMMARY_BEAT1, {
        "BEATS": min(beats, BEATS_MAX), "SKIPPED": skipped, "PBCHS": pbchs,
        "DROPPED": dropped, "SCREENED": screened, "UCIS": ucis,
    })
    return [beat0, beat1]


def layouts(beats):
    """Field layout of every beat of a record, payload beats as None."""
    kind = beats[0] >> 60
    if kind == TYPE_JOB:
        return [JOB_BEAT0, JOB_BEAT1] + [None] * (len(beats) - 2)
    if kind == TYPE_SUMMARY:
        return [SUMMARY_BEAT0, SUMMARY_BEAT1]
    if kind == TYPE_PBCH:
        return [PBCH_BEAT0, PBCH_BEAT1, None]
    if kind == TYPE_UCI:
        return [UCI_BEAT0, UCI_BEAT1] + [None] * (len(beats) - 2)
    return [None] * len(beats)


def unpack(beats):
    """Every field of a record as a dict, the payload as a list of bits."""
    fields = {}
    for beat, layout in zip(beats, layouts(beats)):
        if layout:
            fields.update(unpack_fields(layout, beat))
    if fields.get("TYPE") == TYPE_JOB and fields["STATUS"] == DCI:
        fields["PAYLOAD"] = payload_bits(beats[2:], fields["A"])
    if fields.get("TYPE") == TYPE_PBCH:
        fields["PAYLOAD"] = reverse32(beats[2] >> 32)
        fields["MASK"] = reverse32(beats[2])
    if fields.get("TYPE") == TYPE_UCI and fields["STATUS"] == FOUND:
        fields["PAYLOAD"] = payload_bits(beats[2:], fields["A"])
    return fields


def describe(beats, screened=False):
    """One line of text. A SCREENED job record reads as DEADLINE in beat 0, so the
    caller that built it says so with screened."""
    fields = unpack(beats)
    if fields.get("TYPE") == TYPE_JOB:
        name = "SCREENED" if screened else STATUS_NAMES[fields["STATUS"]]
        text = (f"job slot {fields['SLOT']} gen {fields['GEN']} job {fields['JOB']} "
                f"{name} desc {fields['DESC']} cce {fields['CCE']} "
                f"al {fields['AL']} size {fields['SIZE']} A {fields['A']} ridx {fields['RIDX']} "
                + (f"M {fields['RNTI']} P {fields['METRIC']}" if screened
                   else f"rnti {fields['RNTI']:#06x} metric {fields['METRIC']}")
                + (" incomplete" if fields["INCOMPLETE"] else ""))
    elif fields.get("TYPE") == TYPE_SUMMARY:
        flags = [n.lower() for n in ("ABORTED", "OVERRUN", "SHORT") if fields[n]]
        text = (f"summary slot {fields['SLOT']} gen {fields['GEN']} jobs {fields['JOBS']} "
                f"dcis {fields['DCIS']} deadline {fields['DEADLINE']} aborts {fields['ABORTS']} "
                f"beats {fields['BEATS']} skipped {fields['SKIPPED']} dropped {fields['DROPPED']}"
                + (f" pbchs {fields['PBCHS']}" if fields["PBCHS"] else "")
                + (f" ucis {fields['UCIS']}" if fields["UCIS"] else "")
                + (f" screened {fields['SCREENED']}" if fields["SCREENED"] else "")
                + (" " + ",".join(flags) if flags else ""))
    elif fields.get("TYPE") == TYPE_PBCH:
        text = (f"pbch slot {fields['SLOT']} gen {fields['GEN']} job {fields['JOB']} "
                f"{PBCH_STATUS_NAMES[fields['STATUS']]} pdesc {fields['PDESC']} "
                f"cce {fields['CCE']} v {fields['V']} lmax {fields['LMAX']} "
                f"metric {fields['METRIC']} payload {fields['PAYLOAD']:#010x} "
                f"mask {fields['MASK']:#010x}"
                + (" incomplete" if fields["INCOMPLETE"] else ""))
    elif fields.get("TYPE") == TYPE_UCI:
        text = (f"uci slot {fields['SLOT']} gen {fields['GEN']} job {fields['JOB']} "
                f"{UCI_STATUS_NAMES.get(fields['STATUS'], fields['STATUS'])} "
                f"udesc {fields['UDESC']} A {fields['A']} metric {fields['METRIC']}"
                + (" incomplete" if fields["INCOMPLETE"] else ""))
    else:
        text = f"unknown record type {fields.get('TYPE')}"
    return text
