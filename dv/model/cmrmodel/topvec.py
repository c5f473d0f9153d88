"""Writes the stimulus and expected records of the instance tests from scenario files.

Strobes and resets are control events. Every other event of a scenario comes
"at" a number of cycles after the latest control event, or as soon as its
testbench thread is free when "at" is missing.
"""

import argparse
import hashlib
import json
import os
import sys

import numpy as np

from . import channel, construct, decoder, encode, records, scramble, slots, uci

ASAP = -2
WAIT_CYCLES = 1 << 30
FREE_GAP = 4000


class DecodeCache:
    def __init__(self):
        self.results = {}

    def __call__(self, soft, job, rntis):
        key = hashlib.sha1(np.asarray(soft, dtype=np.int64).tobytes()
                           + repr((sorted(job.items()), list(rntis))).encode()).hexdigest()
        if key not in self.results:
            self.results[key] = decoder.decode_job(soft, job, rntis)
        return self.results[key]


DECODE = DecodeCache()



# Configuration writes


LIST_CODE = {2: 1, 4: 2, 8: 3, 16: 4}


AL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}


def screen_thresholds(value):
    """Five thresholds, index = AL code, from a list [T_1, T_2, T_4, T_8, T_16],
    one number for every level, or an object keyed by aggregation level ("8": 40)
    whose missing levels keep the reset value."""
    if isinstance(value, (int, str)):
        return [number(value)] * slots.NUM_AL
    if isinstance(value, dict):
        thresholds = list(slots.SCREEN_THR_RESET)
        for al, threshold in value.items():
            thresholds[AL_CODE[int(al)]] = number(threshold)
        return thresholds
    if len(value) != slots.NUM_AL:
        raise ValueError(f"screen_thr needs five thresholds, not {value}")
    return [number(t) for t in value]


def config_writes(config):
    """Shadow register writes of a scenario configuration, in address order.

    "cfg" sets CFG ("list", "mu", "et" and "screen" for SCREEN_EN) and
    "screen_thr" the thresholds (see screen_thresholds())."""
    writes = []
    if "cfg" in config:
        cfg = config["cfg"]
        code = LIST_CODE[cfg.get("list", 8)]
        writes.append((slots.CFG, code | cfg.get("mu", 0) << 4 | cfg.get("et", 0) << 8
                       | int(cfg.get("screen", 0)) << 12))
    if "guard" in config:
        writes.append((slots.DEADLINE_GUARD, config["guard"]))
    if "cycles_per_ms" in config:
        writes.append((slots.CYCLES_PER_MS, config["cycles_per_ms"]))
    for i, value in enumerate(config.get("cinit", [])):
        writes.append((slots.CINIT0 + 4 * i, value))
    if "screen_thr" in config:
        low, high = slots.threshold_words(screen_thresholds(config["screen_thr"]))
        writes += [(slots.SCREEN_THR0, low), (slots.SCREEN_THR1, high)]
    for i, value in enumerate(config.get("sizes", [])):
        writes.append((slots.DCI_SIZE0 + 4 * i, value))
    for i, value in enumerate(config.get("rntis", [])):
        writes.append((slots.RNTI0 + 4 * i, value))
    for desc in config.get("desc", []):
        if "word" in desc:
            word = desc["word"]
        else:
            al_code = AL_CODE[desc.get("al", 1)]
            size_mask = sum(1 << s for s in desc.get("sizes", [0]))
            rnti_mask = sum(1 << r for r in desc.get("rntis", [0]))
            word = slots.desc_word(desc.get("valid", 1), desc.get("css", 0), desc.get("seed", 0),
                                   desc.get("cce", 0), al_code, size_mask, rnti_mask)
        writes.append((slots.DESC0 + 4 * desc["index"], word))
    writes += pbch_writes(config.get("pbch", {}))
    writes += uci_writes(config.get("uci", []))
    return writes


def uci_writes(descriptors):
    """UCI_DESC_LO and UCI_DESC_HI writes. Each descriptor has "index", "start",
    "e", "a" and "valid" (default 1), or raw "lo" and "hi" words."""
    writes = []
    for desc in descriptors:
        low, high = slots.uci_desc_words(desc.get("valid", 1), desc.get("start", 0),
                                         desc.get("e", 0), desc.get("a", 0))
        address = slots.UCI_DESC0 + 8 * desc["index"]
        writes += [(address, number(desc.get("lo", low))),
                   (address + 4, number(desc.get("hi", high)))]
    return writes


LMAX_CODE = {4: 0, 8: 1, 64: 2}


def number(value):
    """A JSON integer, or a string in any base Python reads (\"0x...\")."""
    return int(value, 0) if isinstance(value, str) else int(value)


def pbch_writes(pbch):
    """PBCH_CFG, PBCH_KMASK, PBCH_KVAL and PBCH descriptor writes of a "pbch" block.

    "lmax" is L_max (4, 8 or 64), "cfg" a raw PBCH_CFG word instead, and each
    descriptor has "index", "cce", "v" and "valid" (default 1), or a raw "word".
    """
    writes = []
    if "cfg" in pbch:
        writes.append((slots.PBCH_CFG, number(pbch["cfg"])))
    elif "n_id" in pbch or "lmax" in pbch:
        writes.append((slots.PBCH_CFG, slots.pbch_cfg_word(pbch.get("n_id", 0),
                                                           LMAX_CODE[pbch.get("lmax", 4)])))
    if "known" in pbch:
        mask, kval = known_bits(pbch["known"])
        writes += [(slots.PBCH_KMASK, mask), (slots.PBCH_KVAL, kval)]
    if "mask" in pbch:
        writes.append((slots.PBCH_KMASK, number(pbch["mask"])))
    if "kval" in pbch:
        writes.append((slots.PBCH_KVAL, number(pbch["kval"])))
    for desc in pbch.get("desc", []):
        if "word" in desc:
            word = number(desc["word"])
        else:
            word = slots.pbch_desc_word(desc.get("valid", 1), desc.get("cce", 0), desc.get("v", 0))
        writes.append((slots.PBCH_DESC0 + 4 * desc["index"], word))
    return writes


# Soft-bit content


def payload_bits(a, generator):
    return generator.integers(0, 2, a)


def check_crc_against_py3gpp(payload, rnti, c):
    """The model's scrambled CRC must equal py3gpp's CRC24C over the leading
    ones and the payload with the RNTI as its mask."""
    import py3gpp

    block = np.concatenate([np.ones(slots.CRC_LEN, dtype=int), np.asarray(payload, dtype=int)])
    reference = np.asarray(py3gpp.nrCRCEncode(block, "24C", mask=int(rnti))).reshape(-1)
    if not np.array_equal(reference[len(block):], np.asarray(c)[len(payload):]):
        raise ValueError(f"model CRC differs from py3gpp under RNTI {rnti:#06x}")


def py3gpp_crc(payload, rnti):
    """Scrambled CRC bits p_0 to p_23 of a DCI payload, from py3gpp's CRC24C."""
    import py3gpp

    block = np.concatenate([np.ones(slots.CRC_LEN, dtype=int), np.asarray(payload, dtype=int)])
    coded = np.asarray(py3gpp.nrCRCEncode(block, "24C", mask=int(rnti))).reshape(-1)
    return [int(bit) for bit in coded[len(block):]]


def dci_lines(sent):
    """dci.txt: one line per DCI sent, for the testbench's own CRC check.

    Each line holds the epoch, the slot sequence number, A, the RNTI value,
    the 24 scrambled CRC bits (p_0 in bit 23) and the payload in three words
    packed as in a record.
    """
    lines = []
    for epoch, seq, payload, rnti in sent:
        crc_word = sum(bit << (slots.CRC_LEN - 1 - j) for j, bit in enumerate(py3gpp_crc(payload, rnti)))
        words = (records.payload_beats(payload) + [0, 0, 0])[:3]
        lines.append(f"D {epoch} {seq} {len(payload)} {rnti:04x} {crc_word:06x} "
                     + " ".join(f"{word:016x}" for word in words))
    return lines


def inverted_bits(encoded, positions, e):
    """Rate-matched bits with the mother-code bits at the given natural-order
    positions inverted before rate matching, so every repetition is inverted."""
    x = np.array(encoded["x"], dtype=int, copy=True)
    x[np.asarray(positions, dtype=int)] ^= 1
    return encode.bit_select(encode.subblock_interleave(x), encoded["code"]["k"], e)


def dci_soft_bits(bank, spec, name):
    """Scrambled channel soft bits of one DCI, with its payload.

    Optional keys: "invert" lists mother-code positions sent inverted,
    "tie_rnti" erases the soft bits where the codeword differs from that of the
    same payload under that RNTI index, "crc_check" compares the CRC with
    py3gpp's, and "winner" picks the noise by the path slot of the model's DCI
    (see winner_noise).
    """
    a = bank.sizes[spec.get("size", 0)]
    al = spec.get("al", 1)
    e = slots.SB_PER_CCE * al
    generator = channel.rng(f"{name}/payload")
    payload = payload_bits(a, generator)
    rnti = bank.rntis[spec.get("rnti", 0)]
    encoded = encode.encode_dci(payload, rnti, e)
    bits = encoded["e_bits"]
    if spec.get("crc_check"):
        check_crc_against_py3gpp(payload, rnti, encoded["c"])
    if "invert" in spec:
        bits = inverted_bits(encoded, spec["invert"], e)
    if spec.get("crc_flip"):
        bits = crc_flipped_bits(encoded, e)
        if "first_crc_list" in spec:
            check_first_crc_kills(bank, spec, name, a, e, bits)
    plain = bits
    bits = scramble.scramble_bits(bits, bank.cinits[spec.get("seed", 0)])
    tie = None
    if "tie_rnti" in spec:
        tie = plain == encode.encode_dci(payload, bank.rntis[spec["tie_rnti"]], e)["e_bits"]
    if "winner" in spec:
        return winner_noise(bank, spec, name, a, e, bits, tie), payload
    if "pick" in spec:
        soft = picked_noise(bank, spec, name, a, e, bits)
    elif "snr" in spec:
        llr = channel.qpsk_awgn_llr(bits, spec["snr"], channel.rng(f"{name}/noise"))
        soft = channel.quantize(llr)
    else:
        soft = channel.noiseless(bits, spec.get("amplitude", channel.CH_MAX))
    if tie is not None:
        soft = np.where(tie, soft, 0)
    return soft, payload


def crc_flipped_bits(encoded, e):
    """Rate-matched bits of the DCI with its first CRC bit (row 0) inverted."""
    code = encoded["code"]
    c = np.array(encoded["c"], dtype=int, copy=True)
    c[code["a"]] ^= 1
    x = encode.polar_transform(encode.place(encode.interleave(c), code))
    return encode.bit_select(encode.subblock_interleave(x), code["k"], e)


def first_crc_node(code):
    """Index of the first node of the walk that decides a CRC bit."""
    for index, (kind, size_log, start, k0) in enumerate(code["nodes"]):
        count = construct.node_bits(kind, size_log)
        if any(code["pi"][k] >= code["a"] for k in range(k0, k0 + count)):
            return index
    raise ValueError("no CRC bit in the node list")


def check_first_crc_kills(bank, spec, name, a, e, bits):
    """The model must kill every path at the node of the first CRC bit, at the
    list size "first_crc_list" with early termination on."""
    seed = spec.get("seed", 0)
    soft = channel.noiseless(scramble.scramble_bits(bits, bank.cinits[seed]),
                             spec.get("amplitude", channel.CH_MAX))
    job = {"a": a, "e": e, "c_init": bank.cinits[seed], "rnti_mask": 1 << spec.get("rnti", 0),
           "list_size": spec["first_crc_list"], "et_en": 1}
    trace = []
    result = decoder.decode_job(soft, job, bank.rntis, trace)
    alive = [entry["any_alive"] for entry in trace]
    if 0 not in alive or alive.index(0) != first_crc_node(result["code"]):
        raise ValueError(f"{name}: the paths do not all die at the first CRC bit")


PICK_TRIES = 200


def model_record(result):
    payload = result["payload"]
    return (result["status"], result["rnti_index"], result["metric"],
            None if payload is None else tuple(int(bit) for bit in payload))


def picked_noise(bank, spec, name, a, e, bits):
    """Soft bits of the first noise realization at "snr" whose model record at list
    size "pick" differs from the record at each list size of "differs_from", so
    that a job decoded under another slot's list size shows in its record."""
    rnti = spec.get("rnti", 0)
    job = {"a": a, "e": e, "c_init": bank.cinits[spec.get("seed", 0)], "rnti_mask": 1 << rnti,
           "et_en": 0}
    for attempt in range(PICK_TRIES):
        llr = channel.qpsk_awgn_llr(bits, spec["snr"], channel.rng(f"{name}/noise{attempt}"))
        soft = channel.quantize(llr)
        wanted = model_record(DECODE(soft, dict(job, list_size=spec["pick"]), bank.rntis))
        if all(model_record(DECODE(soft, dict(job, list_size=other), bank.rntis)) != wanted
               for other in spec["differs_from"]):
            return soft
    raise ValueError(f"{name}: no realization in {PICK_TRIES} decodes differently at list "
                     f"size {spec['pick']} than at {spec['differs_from']}")


WINNER_TRIES = 400


def winner_noise(bank, spec, name, a, e, bits, tie=None):
    """Soft bits of the first noise realization at "snr" whose model record, under the
    active bank's list size and the RNTI indices "job_rntis", is a DCI taken from a
    path slot within "winner" (lowest, highest). With "two_rntis" the live paths must
    also hold two different hypothesis masks, so two RNTIs pass on different paths."""
    rnti_mask = sum(1 << r for r in spec.get("job_rntis", [spec.get("rnti", 0)]))
    job = {"a": a, "e": e, "c_init": bank.cinits[spec.get("seed", 0)], "rnti_mask": rnti_mask,
           "list_size": bank.list_size, "et_en": 0}
    low, high = spec["winner"]
    for attempt in range(WINNER_TRIES):
        llr = channel.qpsk_awgn_llr(bits, spec["snr"], channel.rng(f"{name}/noise{attempt}"))
        soft = channel.quantize(llr)
        if tie is not None:
            soft = np.where(tie, soft, 0)
        result = DECODE(soft, job, bank.rntis)
        if result["slot"] is None or not low <= result["slot"] <= high:
            continue
        report = result["report"]
        live = [s for s in range(len(report["alive"]))
                if report["occupied"][s] and report["alive"][s]]
        if spec.get("two_rntis") and len({report["mask"][s] for s in live}) < 2:
            continue
        return soft
    raise ValueError(f"{name}: no realization in {WINNER_TRIES} has its winner in slots "
                     f"{low} to {high}")


def uci_soft_bits(spec, name):
    """Descrambled soft bits f_0 to f_(E-1) of one UCI in the order of its
    rate-matching output, with its payload (None for noise only).

    "content" is "codeword" (the default: a random payload of A bits, encoded
    by the model's uplink chain), "noise" (no UCI sent, AWGN only, as for a
    DTX), "zeros" or "constant" with "value". A codeword is noiseless at
    "amplitude" unless "snr" (Es/N0 in dB) is given. With "pick" and
    "differs_from" as well, the noise is the first realization whose model
    record at list size "pick" differs from its record at each list size of
    "differs_from", so that a UCI decoded under another slot's list size shows
    in its record.
    """
    e = spec["e"]
    content = spec.get("content", "codeword")
    if construct.uci_out_of_range(spec.get("a", 0), e) is not None and content == "codeword":
        content = "zeros"
    if content == "zeros":
        return np.zeros(e, dtype=np.int64), None
    if content == "constant":
        return np.full(e, spec.get("value", 0), dtype=np.int64), None
    if content == "noise":
        return uci_noise(spec, name), None
    payload = payload_bits(spec["a"], channel.rng(f"{name}/payload"))
    bits = uci.encode_uci(payload, e)["f"]
    if "snr" in spec and "pick" in spec:
        soft = uci_picked_noise(spec, name, bits)
    elif "snr" in spec:
        soft = channel.quantize(channel.qpsk_awgn_llr(bits, spec["snr"],
                                                      channel.rng(f"{name}/noise")))
    else:
        soft = channel.noiseless(bits, spec.get("amplitude", channel.CH_MAX))
    return soft, payload


def uci_record(result):
    payload = result["payload"]
    return (result["status"], result["metric"],
            None if payload is None else tuple(int(bit) for bit in payload))


def uci_picked_noise(spec, name, bits):
    a, e = spec["a"], spec["e"]
    for attempt in range(PICK_TRIES):
        llr = channel.qpsk_awgn_llr(bits, spec["snr"], channel.rng(f"{name}/noise{attempt}"))
        soft = channel.quantize(llr)
        wanted = uci_record(uci.decode_job(soft, a, e, list_size=spec["pick"]))
        if all(uci_record(uci.decode_job(soft, a, e, list_size=other)) != wanted
               for other in spec["differs_from"]):
            return soft
    raise ValueError(f"{name}: no realization in {PICK_TRIES} decodes differently at list "
                     f"size {spec['pick']} than at {spec['differs_from']}")


def uci_noise(spec, name):
    """Noise-only soft bits of a UCI. With "found" the first named realization whose
    model decode (list size "list", early termination off) is FOUND, or NOT_FOUND,
    as asked is taken, so that a noise-only UCI that passes its CRC is certain.
    With "pick" and "differs_from" it is the first whose record at list size
    "pick" differs from its record at each list size of "differs_from"."""
    e = spec["e"]
    picked = "found" in spec or "pick" in spec
    tries = [""] if not picked else [str(t) for t in range(PICK_TRIES)]
    for suffix in tries:
        llr = channel.rng(f"{name}/noise{suffix}").normal(0.0, spec.get("sigma", 1.0), e)
        soft = channel.quantize(llr)
        if not picked:
            return soft
        if "pick" in spec:
            wanted = uci_record(uci.decode_job(soft, spec["a"], e, list_size=spec["pick"]))
            if all(uci_record(uci.decode_job(soft, spec["a"], e, list_size=other)) != wanted
                   for other in spec["differs_from"]):
                return soft
            continue
        result = uci.decode_job(soft, spec["a"], e, list_size=spec.get("list", 8))
        if bool(result["found"]) == bool(spec["found"]):
            return soft
    if "pick" in spec:
        raise ValueError(f"{name}: no noise realization in {PICK_TRIES} decodes differently "
                         f"at list size {spec['pick']} than at {spec['differs_from']}")
    raise ValueError(f"{name}: no noise realization in {PICK_TRIES} decodes as found = "
                     f"{spec['found']}")


def packet_soft_bits(bank, spec, name, sent=None, blocks=None):
    """Beats of a packet. Every DCI placed in it is appended to sent as (payload, RNTI),
    every PBCH block to blocks as (N_ID, L_max code, payload). A UCI goes from
    soft bit 4 x START on."""
    cces = spec.get("cces", 1)
    count = spec.get("beats", -(-cces * slots.SB_PER_CCE // slots.SB_PER_BEAT))
    soft = np.zeros(count * slots.SB_PER_BEAT, dtype=np.int64)
    content = spec.get("content", "zeros")
    if content == "random":
        soft[:] = channel.rng(f"{name}/random").integers(-32, 32, len(soft))
    elif content == "constant":
        soft[:] = spec.get("value", 0)
    for index, dci in enumerate(spec.get("dcis", [])):
        values, payload = dci_soft_bits(bank, dci, f"{name}/dci{index}")
        if sent is not None:
            sent.append((payload, bank.rntis[dci.get("rnti", 0)]))
            if "tie_rnti" in dci:
                sent.append((payload, bank.rntis[dci["tie_rnti"]]))
        start = slots.SB_PER_CCE * dci.get("cce", 0)
        soft[start:start + len(values)] = values[: max(0, len(soft) - start)]
    for index, block in enumerate(spec.get("pbch", [])):
        values, payload, n_id, lmax = pbch_soft_bits(bank, block, f"{name}/pbch{index}")
        if blocks is not None:
            blocks.append((n_id, lmax, payload))
        start = slots.SB_PER_CCE * block.get("cce", 0)
        soft[start:start + len(values)] = values[: max(0, len(soft) - start)]
    for index, item in enumerate(spec.get("ucis", [])):
        values, _ = uci_soft_bits(item, f"{name}/uci{index}")
        start = slots.SB_PER_START * item.get("start", 0)
        soft[start:start + len(values)] = values[: max(0, len(soft) - start)]
    return slots.pack_beats(soft)


# PBCH blocks


SFN_BITS = [1, 2, 3, 4, 5, 6, 24, 25, 26, 27]


def known_bits(spec):
    """PBCH_KMASK and PBCH_KVAL asserting the fields of a block as pbch_payload
    builds them: "sfn" marks the ten SFN bits, "hrf" a_28 and "extra" a_29 to
    a_31. "bits" keeps only the listed payload bits of those, and "flip" inverts
    the asserted value of the listed bits (a contradicting assertion).
    """
    fields = {key: spec[key] for key in ("sfn", "hrf", "extra") if key in spec}
    value = pbch_payload(dict(fields, payload_mib=0), "")
    mask = 0
    if "sfn" in spec:
        mask |= sum(1 << i for i in SFN_BITS)
    if "hrf" in spec:
        mask |= 1 << 28
    if "extra" in spec:
        mask |= 0x7 << 29
    if "bits" in spec:
        mask &= sum(1 << i for i in spec["bits"])
    kval = value & mask
    for i in spec.get("flip", []):
        kval ^= 1 << i
    return mask, kval


def pbch_payload(spec, name):
    """Payload of a PBCH block as an integer, bit i = a_i.

    "payload" gives it whole. Otherwise the MIB bits are random on the block's
    name, "sfn" (10 bits) sets a_1 to a_6 (the six MSBs carried in the MIB) and
    a_24 to a_27 (the 4th LSB to the LSB), "hrf" sets a_28 and "extra" a_29 to
    a_31 (a_29 in bit 0).
    """
    if "payload" in spec:
        return number(spec["payload"]) & 0xFFFFFFFF
    if "payload_mib" in spec:
        bits = [(number(spec["payload_mib"]) >> i) & 1 for i in range(24)]
    else:
        bits = [int(b) for b in channel.rng(f"{name}/mib").integers(0, 2, 24)]
    bits[0] = 0
    if "sfn" in spec:
        sfn = number(spec["sfn"])
        for i in range(6):
            bits[1 + i] = (sfn >> (9 - i)) & 1
    bits += [0] * 8
    sfn = number(spec.get("sfn", 0))
    for i in range(4):
        bits[24 + i] = (sfn >> (3 - i)) & 1
    bits[28] = int(spec.get("hrf", 0)) & 1
    extra = number(spec.get("extra", 0))
    for i in range(3):
        bits[29 + i] = (extra >> i) & 1
    return sum(bit << i for i, bit in enumerate(bits))


def payload_list(payload):
    return [(payload >> i) & 1 for i in range(32)]


def py3gpp_bch(payload, n_id, lmax, v):
    """The 864 channel bits from py3gpp's nrBCH and the PBCH sequence, or None
    where py3gpp does not carry the payload (a_29 to a_31 not zero)."""
    import py3gpp

    if payload >> 29:
        return None
    bits = payload_list(payload)
    sfn = bits[24] << 3 | bits[25] << 2 | bits[26] << 1 | bits[27]
    coded = np.asarray(py3gpp.nrBCH(np.array(bits[:24]), sfn, bits[28],
                                    slots.LMAX_CODES[lmax], 0, n_id), dtype=int).reshape(-1)
    chips = np.asarray(py3gpp.nrPRBS(n_id, 864 * (v + 1)), dtype=int).reshape(-1)[864 * v:]
    return coded ^ chips


def py3gpp_bch_decode(payload, n_id, lmax, v):
    """Payload that py3gpp's nrBCHDecode reads from the noiseless block, a_29 to
    a_31 left 0. Its descrambling assumes L_max 8, so it holds at L_max 4 and 8."""
    import py3gpp

    if lmax not in (0, 1):
        raise ValueError("py3gpp's BCH decoder assumes L_max 8, so only L_max 4 and 8 are checked")
    bits = py3gpp_bch(payload, n_id, lmax, v)
    chips = np.asarray(py3gpp.nrPRBS(n_id, 864 * (v + 1)), dtype=int).reshape(-1)[864 * v:]
    soft = 1.0 - 2.0 * (bits ^ chips)
    _, crc, mib, sfn_lsb, hrf, _ = py3gpp.nrBCHDecode(soft, 8, slots.LMAX_CODES[lmax], n_id)
    if int(np.asarray(crc).reshape(-1)[0]) != 0:
        raise ValueError("py3gpp's BCH decoder fails the CRC of a noiseless block")
    bits = [int(b) for b in mib] + [int(b) for b in sfn_lsb] + [int(hrf)]
    return sum(bit << i for i, bit in enumerate(bits))


def pbch_soft_bits(bank, spec, name):
    """Channel soft bits of one PBCH block from the model's encoder, its payload and
    the N_ID and L_max it was sent with.

    "n_id" and "lmax" default to the active bank's, "v" to 0. py3gpp's encoder
    must give the same bits wherever it carries the payload.
    """
    from . import pbch

    payload = pbch_payload(spec, name)
    n_id = spec.get("n_id", bank.n_id)
    lmax = LMAX_CODE[spec["lmax"]] if "lmax" in spec else bank.lmax
    v = spec.get("v", 0) & (0x3 if lmax == 0 else 0x7)
    bits = np.asarray(pbch.encode(payload, n_id, lmax, v), dtype=int)
    reference = py3gpp_bch(payload, n_id, lmax, v)
    if reference is not None and not np.array_equal(bits, reference):
        raise ValueError(f"{name}: the model's PBCH encoder differs from py3gpp's")
    if "snr" in spec:
        llr = channel.qpsk_awgn_llr(bits, spec["snr"], channel.rng(f"{name}/noise"))
        soft = channel.quantize(llr)
    else:
        soft = channel.noiseless(bits, spec.get("amplitude", channel.CH_MAX))
    return soft, payload, n_id, lmax


def pbch_crc(payload, n_id, lmax):
    """CRC24C (no leading ones) of the block's CRC input, p_0 in bit 23, from
    py3gpp over the model's interleaved and scrambled payload."""
    import py3gpp
    from . import pbch

    c = np.asarray(pbch.crc_input(payload, n_id, lmax), dtype=int)
    coded = np.asarray(py3gpp.nrCRCEncode(c, "24C"), dtype=int).reshape(-1)
    return sum(int(bit) << (slots.CRC_LEN - 1 - j) for j, bit in enumerate(coded[32:]))


def pbch_lines(sent, n_ids=()):
    """pbch.txt: the G table, the first chips of every N_ID used, and one line per
    PBCH block sent, for the testbench's own CRC check.

    "G i position" gives G(i). "C n_id word word word word" gives c(0) to
    c(127) of c_init = N_ID from py3gpp, c(n) in bit n mod 32 of word n / 32.
    "P epoch slot n_id lmax payload crc" gives a block sent, the payload with
    a_i in bit 31 - i as in a record, the CRC with p_0 in bit 23.
    """
    if not sent and not n_ids:
        return []
    import py3gpp
    from . import pbch

    lines = [f"G {i} {position}" for i, position in enumerate(pbch.G_PERM)]
    for n_id in sorted({entry[2] for entry in sent} | set(n_ids)):
        chips = np.asarray(py3gpp.nrPRBS(n_id, 128), dtype=int).reshape(-1)
        words = [sum(int(chips[32 * w + b]) << b for b in range(32)) for w in range(4)]
        lines.append(f"C {n_id} " + " ".join(f"{word:08x}" for word in words))
    for epoch, seq, n_id, lmax, payload in sent:
        lines.append(f"P {epoch} {seq} {n_id} {lmax} {records.reverse32(payload):08x} "
                     f"{pbch_crc(payload, n_id, lmax):06x}")
    return lines


def legalize(address, value):
    """A register value with its fields moved into their legal ranges."""
    if address == slots.CFG and not slots.legal_value(address, value):
        value = (value & ~0x7) | 0x1
    elif slots.DCI_SIZE0 <= address < slots.DCI_SIZE0 + 4 * slots.NUM_SIZE:
        size = value & 0xFF
        if size and not slots.A_MIN <= size <= slots.A_MAX:
            value = (value & ~0xFF) | (slots.A_MIN + size % (slots.A_MAX - slots.A_MIN + 1))
    elif slots.DESC0 <= address < slots.DESC0 + 4 * slots.NUM_DESC:
        fields = slots.desc_fields(value)
        value &= ~((0x7 << 12) | (0x7F << 4))
        value |= min(fields["al_code"], 4) << 12 | (fields["cce"] % 96) << 4
    elif address == slots.PBCH_CFG:
        n_id = value & 0x3FF
        lmax = (value >> 16) & 0x3
        value &= ~(0x3FF | 0x3 << 16)
        value |= (n_id % (slots.NID_MAX + 1)) | (lmax % 3) << 16
    elif slots.PBCH_DESC0 <= address < slots.PBCH_DESC0 + 4 * slots.NUM_PBCH:
        cce = (value >> 4) & 0x7F
        value = (value & ~(0x7F << 4)) | (cce % (slots.PBCH_CCE_MAX + 1)) << 4
    return value & 0xFFFFFFFF


# Random slots


AL_CHOICES = (1, 2, 4, 8, 16)
LMAX_CHOICES = (4, 8, 64)


def random_known(generator, lmax):
    """A "known" block of pbch_writes: none, the SFN and half-frame bits, part of
    them, or at L_max 64 also a_29 to a_31."""
    kind = int(generator.integers(0, 4))
    if kind == 0:
        return None
    known = {"sfn": int(generator.integers(0, 1024)), "hrf": int(generator.integers(0, 2))}
    if kind == 2:
        bits = SFN_BITS + [28]
        keep = generator.permutation(len(bits))[: int(generator.integers(1, len(bits)))]
        known["bits"] = sorted(int(bits[i]) for i in keep)
    if kind == 3 and lmax == 64:
        known["extra"] = int(generator.integers(0, 8))
    return known


def random_slot_events(name, spec):
    """Events of "count" slots drawn from the generator of name, each with its own
    configuration committed while the slot before decodes.

    A slot holds two to six PDCCH descriptors on consecutive CCE ranges, one of
    them sometimes repeated with another RNTI mask so that the pair merges, and
    up to four PBCH descriptors. The soft bits are random, with a DCI placed on
    most candidates and a block on every PBCH range, half of them through noise
    at an SNR near each one's decoding threshold. "list", "et" and "guard" set
    CFG and DEADLINE_GUARD, and the strobe of every slot waits for the slots
    before to end. With "uci" (base-station build only) each slot also draws one
    to "uci" UCI descriptors placed after the CORESET and the PBCH blocks, of
    random A and E, sent noiseless, through noise or as noise only, and now and
    then out of range.
    """
    events = []
    for index in range(spec.get("count", 1)):
        generator = channel.rng(f"{name}/slot{index}")
        sizes = sorted(int(a) for a in generator.choice(np.arange(slots.A_MIN, slots.A_MAX + 1),
                                                         int(generator.integers(1, 4)),
                                                         replace=False))
        sizes += [0] * (slots.NUM_SIZE - len(sizes))
        used = [i for i, a in enumerate(sizes) if a]
        rntis = [int(r) for r in generator.integers(1, 1 << 16, slots.NUM_RNTI)]
        cinits = [int(c) for c in generator.integers(0, 1 << 31, 2)]
        lmax = LMAX_CHOICES[int(generator.integers(0, 3))]
        v_mask = 0x3 if lmax == 4 else 0x7
        known = random_known(generator, lmax)
        cce = 0
        pbch_desc, pbch_blocks = [], []
        for pdesc in range(int(generator.integers(0, slots.NUM_PBCH + 1))):
            v = int(generator.integers(0, 8)) & v_mask
            pbch_desc.append({"index": pdesc, "cce": cce, "v": v})
            block = {"cce": cce, "v": v, "sfn": int(generator.integers(0, 1024)),
                     "hrf": int(generator.integers(0, 2))}
            if lmax == 64:
                block["extra"] = int(generator.integers(0, 8))
            if known is not None and generator.random() < 0.75:
                block.update({key: known[key] for key in ("sfn", "hrf", "extra") if key in known})
            if generator.random() < 0.5:
                block["snr"] = round(float(generator.uniform(-7.0, -1.0)), 1)
            pbch_blocks.append(block)
            cce += 8
        pbch_desc += [{"index": pdesc, "valid": 0}
                      for pdesc in range(len(pbch_desc), slots.NUM_PBCH)]
        desc, dcis = [], []
        for _ in range(int(generator.integers(2, 7))):
            al = AL_CHOICES[int(generator.integers(0, len(AL_CHOICES)))]
            if cce + al > slots.MAX_CCE:
                break
            size_count = int(generator.integers(1, 3))
            size_pick = [used[i] for i in generator.permutation(len(used))[:size_count]]
            rnti_count = int(generator.integers(1, 4))
            rnti_pick = [int(r) for r in generator.permutation(slots.NUM_RNTI)[:rnti_count]]
            entry = {"index": len(desc), "css": int(generator.random() < 0.3),
                     "seed": int(generator.integers(0, 2)), "cce": cce, "al": al,
                     "sizes": sorted(size_pick), "rntis": sorted(rnti_pick)}
            desc.append(entry)
            if generator.random() < 0.25:
                other = [int(r) for r in generator.permutation(slots.NUM_RNTI)[:1]]
                desc.append(dict(entry, index=len(desc), css=1 - entry["css"], rntis=other))
            size = size_pick[0]
            if sizes[size] + slots.CRC_LEN <= slots.SB_PER_CCE * al and generator.random() < 0.8:
                dci = {"cce": cce, "al": al, "size": size, "rnti": rnti_pick[0],
                       "seed": entry["seed"]}
                if generator.random() < 0.5:
                    threshold = 4.0 - 3.0 * np.log2(al)
                    dci["snr"] = round(float(threshold + generator.uniform(-2.0, 2.0)), 1)
                dcis.append(dci)
            cce += al
        desc += [{"index": i, "valid": 0} for i in range(len(desc), slots.NUM_DESC)]
        uci_desc, uci_sent, soft_end = random_ucis(generator, spec.get("uci", 0),
                                                   slots.SB_PER_CCE * cce)
        config = {"cfg": {"list": spec.get("list", 16), "et": spec.get("et", 1)},
                  "guard": spec.get("guard", 3072), "cinit": cinits, "sizes": sizes,
                  "rntis": rntis, "desc": desc,
                  "pbch": {"n_id": int(generator.integers(0, slots.NID_MAX + 1)), "lmax": lmax,
                           "mask": 0, "kval": 0, "desc": pbch_desc}}
        if "screen" in spec:
            config["cfg"]["screen"] = spec["screen"]
        if "screen_thr" in spec:
            config["screen_thr"] = spec["screen_thr"]
        if known is not None:
            config["pbch"]["known"] = known
            del config["pbch"]["mask"], config["pbch"]["kval"]
        if spec.get("uci"):
            config["uci"] = uci_desc
        packet = {"cces": max(cce, 1), "content": "random", "dcis": dcis, "pbch": pbch_blocks}
        if uci_sent:
            packet["beats"] = max(-(-soft_end // slots.SB_PER_BEAT),
                                  -(-max(cce, 1) * slots.SB_PER_CCE // slots.SB_PER_BEAT))
            packet["ucis"] = uci_sent
        events.append({"apb": "config", "config": config})
        events.append({"strobe": {"gap": 300, "wait": "all", "delay": 10}})
        events.append({"packet": packet, "at": 2})
    return events


UCI_RANDOM_E_MAX = 700


def random_ucis(generator, most, soft_start):
    """Up to "most" UCI descriptors on random indices, laid out one after the other
    from the first multiple of 4 at or after soft_start, and what the packet
    sends for each. Returns the descriptor list (every index, VALID or not), the
    packet entries and the first soft bit after the last UCI."""
    if not most:
        return [], [], soft_start
    count = int(generator.integers(1, most + 1))
    indices = sorted(int(i) for i in generator.choice(slots.NUM_UCI, count, replace=False))
    start = -(-soft_start // slots.SB_PER_START)
    desc, sent = [], []
    for index in indices:
        a = int(generator.choice([12, 16, 19, 20, 40, 64, 100, 153]))
        k = a + (6 if a < 20 else 11) + (3 if a < 20 else 0)
        e = int(generator.integers(k, UCI_RANDOM_E_MAX + 1))
        if generator.random() < 0.1:
            e = int(generator.integers(1, k))
        if slots.SB_PER_START * start + e > slots.SB_PER_BANK:
            break
        desc.append({"index": index, "start": start, "e": e, "a": a})
        item = {"start": start, "e": e, "a": a}
        draw = generator.random()
        if draw < 0.2:
            item.update(content="noise", sigma=round(float(generator.uniform(0.5, 2.0)), 1))
        elif draw < 0.7:
            item["snr"] = round(float(generator.uniform(-4.0, 2.0)), 1)
        sent.append(item)
        start += -(-e // slots.SB_PER_START)
    used = {entry["index"] for entry in desc}
    desc += [{"index": i, "valid": 0} for i in range(slots.NUM_UCI) if i not in used]
    return desc, sent, slots.SB_PER_START * start


# Scenario expansion


def windows_of(slot):
    return getattr(slot, "windows", None)


class Writer:
    def __init__(self, name, scenario, uci_en=False):
        self.name = name
        self.scenario = scenario
        self.uci_en = uci_en
        # A case shared with the phone build keeps its accesses in the
        # base-station build, so that both builds see the same stimulus. Only a
        # case of the base-station build alone reads and sweeps the UCI words.
        self.uci_regs = uci_en and case_builds(scenario) == ["bs"]
        self.model = slots.Instance(DECODE, uci_en=uci_en)
        self.ctrl = []
        self.apb = []
        self.stream = []
        self.sink = []
        self.control_index = -1
        self.control_cycle = 0
        self.held = []
        self.on_hold = False
        self.continuations = []
        self.packets = 0
        self.untimed_accesses = 0
        self.sent = []
        self.blocks = []
        self.checked = []
        self.expiries = []
        self.disagreements = []

    # control events

    def wait_count(self, wait):
        count = len(self.model.queues)
        if wait in (None, False, "none"):
            return -1
        if wait == "older":
            count -= 1
        if count <= 0:
            return -1
        # An incomplete job waits for the strobe that freezes its slot's length, and
        # the deadline is only loaded at that strobe, so that strobe cannot wait for it
        latest = self.model.last_open
        waited = self.model.queues[:count]
        if latest is not None and any(slot is latest for slot in waited) \
                and not latest.frozen and not latest.aborted:
            blocked = [job for job in latest.jobs
                       if not job.out_of_range and not self.model.job_complete(latest, job)]
            if blocked:
                raise ValueError(f"slot {latest.seq}: the strobe waits for its queue, but job "
                                 f"{blocked[0].index} is incomplete and waits for that strobe")
            # The summary's SHORT flag is known only at TLAST or at the next strobe
            raise ValueError(f"slot {latest.seq}: the strobe waits for its queue, but the "
                             "packet has not ended and the summary waits for that strobe")
        self.model.release(waited)
        return count

    def control(self, kind, spec):
        """A strobe or reset. It waits for the queues named by "wait" and for every
        untimed register access listed before it."""
        gap = spec.get("gap", 0)
        waitq = self.wait_count(spec.get("wait"))
        delay = spec.get("delay", 0)
        length = spec.get("length", 0)
        apb_wait = -1
        if self.untimed_accesses:
            apb_wait = self.untimed_accesses
            delay = max(delay, 4)
        self.untimed_accesses = 0
        self.ctrl.append(f"{kind} {gap} {waitq} {delay} {length} {apb_wait}")
        self.control_index += 1
        # A wait lasts an unknown time, so model time jumps past any expansion.
        waits = waitq >= 0 or apb_wait >= 0
        self.control_cycle += gap + (WAIT_CYCLES if waits else 0) + delay
        if kind == "X":
            self.control_cycle += length
        return self.control_cycle

    def strobe(self, spec):
        # A long plain gap lets older slots finish, and the latest one too when
        # its packet had ended, which frees their contexts.
        free = spec.get("free", "busy" not in spec and spec.get("wait") is None
                        and spec.get("gap", 0) >= FREE_GAP)
        latest = self.model.last_open
        if free and self.model.queues:
            self.model.release(self.model.queues[:-1])
            if latest is not None and latest.frozen:
                self.model.release([latest])
        # A slot with start cycles needs the strobe that loads its deadline timed from
        # its own strobe, or the expiry would not be known to the cycle.
        closing = latest if latest is not None and latest.seq == self.model.seq else None
        timed = closing is not None and (closing.starts is not None or windows_of(closing))
        opened_at = self.model.open_cycle
        cycle = self.control("S", spec)
        if timed and cycle - opened_at >= WAIT_CYCLES:
            raise ValueError(f"slot {closing.seq}: the next strobe waits, so its expiry is unknown")
        opened, _ = self.model.strobe(cycle, spec.get("busy"), spec.get("starts"))
        if opened and "starts" in spec:
            self.model.last_open.start_anchor = self.control_index
        if opened and "start_windows" in spec:
            self.open_windows(self.model.last_open, spec["start_windows"])
        if opened and "retire_count" in spec:
            self.model.last_open.retire_bounds = tuple(spec["retire_count"])
        if closing is not None and closing.starts is not None:
            self.expiries.append((self.control_index, closing.deadline_offset))
        if closing is not None and windows_of(closing):
            self.settle_windows(closing, cycle - opened_at)
        if "retired" in spec:
            retired = sorted(closing.deadline_jobs or []) if closing is not None else []
            if retired != sorted(spec["retired"]):
                # The test fails in the testbench, the other cases still run
                self.disagreements.append(
                    f"strobe {self.model.seq}: the model retires jobs {retired} of the slot "
                    f"before, the scenario states {sorted(spec['retired'])}")
                print(f"{self.name}: {self.disagreements[-1]}")
        if "expect" in spec and spec["expect"] != ("open" if opened else "drop"):
            raise ValueError(f"strobe {self.model.seq} would be "
                             f"{'opened' if opened else 'dropped'}")
        self.release_held()
        self.flush_continuations()

    def open_windows(self, slot, windows):
        """Cycles after its strobe within which each job of the slot begins to read
        its soft bits. They are bounds that the scenario derives, with a margin,
        from the cycle counts of the decoding specification, and the testbench
        checks every read start of the slot against them."""
        if len(windows) != len(slot.jobs):
            raise ValueError(f"slot {slot.seq}: {len(windows)} start windows for "
                             f"{len(slot.jobs)} jobs")
        slot.windows = [tuple(window) for window in windows]
        slot.window_anchor = self.control_index

    def settle_windows(self, slot, since_open):
        """With start windows, the deadline loaded for the slot retires an exact set of
        jobs: those whose window lies at or past the expiry. A window across the
        expiry leaves the outcome to the design's speed, which the scenario must
        avoid."""
        expiry = since_open + slot.deadline_offset
        retired = set()
        for job, (low, high) in zip(slot.jobs, slot.windows):
            if low >= expiry:
                retired.add(job.index)
            elif high >= expiry:
                raise ValueError(f"slot {slot.seq}: job {job.index} starts {low} to {high} "
                                 f"cycles after its strobe, across the expiry at {expiry}")
            elif retired:
                raise ValueError(f"slot {slot.seq}: job {job.index} starts before the expiry "
                                 "but after a retired job")
        slot.deadline_jobs = retired
        slot.deadline_all = False
        if slot.flexible == "deadline":
            slot.flexible = ""

    def reset(self, spec):
        self.control("X", spec)
        self.model.reset()
        if self.on_hold:
            self.held.pop(0)
            self.on_hold = False
        self.flush_continuations()

    # APB

    def at(self, event):
        return event.get("at", ASAP)

    def anchor(self, at):
        """Control event an access follows: -1 is the end of the first reset."""
        return self.control_index

    def apb_write(self, event, address, value, strb=0xF, expect=None):
        at = self.at(event)
        error = self.model.apb_write(at if at >= 0 else WAIT_CYCLES, address, value, strb)
        if expect is not None and expect != error:
            raise ValueError(f"write {address:#x}: scenario expects PSLVERR {expect}, "
                             f"model gives {error}")
        self.apb.append(f"W {self.anchor(at)} {at} "
                        f"{address:03x} {value & 0xFFFFFFFF:08x} {strb:x} {error}")
        self.mark_untimed(at)

    def apb_read(self, event, address, expect, mask=0xFFFFFFFF, error=0):
        at = self.at(event)
        self.apb.append(f"R {self.anchor(at)} {at} "
                        f"{address:03x} {expect & 0xFFFFFFFF:08x} {mask & 0xFFFFFFFF:08x} {error}")
        self.mark_untimed(at)

    def mark_untimed(self, at):
        """Untimed accesses must be done before the next control event: it waits
        for the access count up to the last of them."""
        if at < 0:
            self.untimed_accesses = len(self.apb)

    def apb_event(self, event):
        op = event["apb"]
        if op == "config":
            writes = config_writes(event["config"])
            if event.get("commit", True):
                writes.append((slots.CTRL, slots.CTRL_COMMIT))
            at = self.at(event)
            for index, (address, value) in enumerate(writes):
                # A timed configuration is written back to back from its cycle on
                timed = {"at": at + 2 * index} if at >= 0 else event
                self.apb_write(timed, address, value, expect=0)
        elif op in ("commit", "cancel", "abort"):
            value = {"commit": slots.CTRL_COMMIT, "cancel": slots.CTRL_CANCEL,
                     "abort": slots.CTRL_ABORT}[op]
            self.apb_write(event, slots.CTRL, event.get("data", value), expect=event.get("error"))
            if op == "abort" and "posted" in event:
                self.model.settle_abort(event["posted"])
        elif op == "write":
            self.apb_write(event, event["addr"], event["data"], event.get("strb", 0xF),
                           event.get("error"))
        elif op == "read":
            self.apb_read(event, event["addr"], event.get("expect", 0),
                          event.get("mask", 0xFFFFFFFF), event.get("error", 0))
        elif op == "read_bank":
            self.read_bank(event)
        elif op == "check":
            self.check_registers(event)
        elif op == "register_sweep":
            self.register_sweep()
        elif op == "counters":
            self.read_counters(event)
        elif op == "sync":
            self.apb.append(f"Y {self.wait_count('all')}")
            self.mark_untimed(ASAP)
        elif op == "poll":
            self.apb.append(f"P {event['addr']:03x} {event['expect']:08x} "
                            f"{event.get('mask', 0xFFFFFFFF):08x} {event.get('tries', 1000)}")
            self.mark_untimed(ASAP)
        elif op == "irq":
            self.apb.append(f"Q {int(event['expect'])}")
            self.mark_untimed(ASAP)
        elif op == "idle":
            self.apb.append(f"I {event['cycles']}")
            self.mark_untimed(ASAP)
        else:
            raise ValueError(f"unknown APB operation {op}")

    def read_bank(self, event):
        """Read back the whole shadow and active bank and the generation.

        Only the first read is timed by the event, the rest follow it.
        """
        expect = (self.model.generation << 16) | int(self.model.pending)
        self.apb_read(event, slots.STATUS, expect, 0xFFFF0001)
        for address in sorted(slots.bank_fields(self.uci_regs)):
            self.apb_read({}, address, self.model.shadow.image[address])
            self.apb_read({}, address + slots.ACTIVE_OFFSET, self.model.active.image[address])

    def check_registers(self, event):
        """STATUS, then the shadow and active copy of each listed register, in
        back-to-back reads from "at" on, all expected from the model."""
        at = self.at(event)
        expect = (self.model.generation << 16) | int(self.model.pending)
        self.apb_read(event, slots.STATUS, expect, 0xFFFF0001)
        for index, address in enumerate(event["addrs"]):
            for half, value in enumerate((self.model.shadow.image[address],
                                          self.model.active.image[address])):
                # A read takes three cycles with its wait state
                timed = {"at": at + 6 * index + 3 * half + 3} if at >= 0 else {}
                self.apb_read(timed, address + half * slots.ACTIVE_OFFSET, value)

    def read_counters(self, event):
        """RECORDS, DCIS, PBCHS and PAIRS_SKIPPED against every slot since reset.

        Every slot must have ended and its records must be exact. Counts since
        the last reset follow a sync, so the scenario puts one before this.
        """
        totals = {slots.RECORDS: 0, slots.DCIS: 0, slots.PBCHS: 0, slots.PAIRS_SKIPPED: 0}
        if self.uci_regs:
            totals[slots.UCIS] = 0
        for slot in self.model.queues:
            if slot.epoch != self.model.epoch:
                continue
            if slot.flexible or slot.lost:
                raise ValueError(f"slot {slot.seq}: counters asked for, but its records "
                                 "are not exact")
            totals[slots.PAIRS_SKIPPED] += slot.skipped
            for record in self.model.slot_records(slot):
                if not record.job:
                    continue
                fields = records.unpack(record.beats)
                totals[slots.RECORDS] += 1
                if fields["TYPE"] == records.TYPE_JOB and fields["STATUS"] == records.DCI:
                    totals[slots.DCIS] += 1
                if fields["TYPE"] == records.TYPE_PBCH and fields["STATUS"] == records.FOUND:
                    totals[slots.PBCHS] += 1
                if (self.uci_regs and fields["TYPE"] == records.TYPE_UCI
                        and fields["STATUS"] == records.FOUND):
                    totals[slots.UCIS] += 1
        for index, (address, value) in enumerate(sorted(totals.items())):
            self.apb_read(event if index == 0 else {}, address, value)

    def register_sweep(self):
        """Reset values, field widths, reserved bits and every refused access."""
        model = self.model
        asap = {}
        fields = slots.bank_fields(self.uci_regs)
        status = slots.status_regs(self.uci_regs)
        if self.uci_en:
            status[slots.CAPS] = slots.CAPS_VALUE_BS
        for address, value in sorted(status.items()):
            self.apb_read(asap, address, value)
        self.read_bank(asap)

        # writable bits and reserved bits of the shadow bank
        for address in sorted(fields):
            for value in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5, 0):
                value = legalize(address, value)
                self.apb_write(asap, address, value, expect=0)
                self.apb_read(asap, address, value & fields[address])
        self.read_bank(asap)

        # illegal field values leave the register as it was
        illegal = [(slots.CFG, 0x130), (slots.CFG, 0)]
        list_edges = [(slots.CFG, value) for value in (0x134, 0x135, 0x136, 0x137)]
        illegal += [(address, value) for address, value in list_edges
                    if not slots.legal_value(address, value)]
        illegal += [(slots.DCI_SIZE0 + 4 * i, size) for i, size in
                    enumerate((1, 11, 141, 255))]
        illegal += [(slots.DESC0 + 4 * i, slots.desc_word(al_code=code)) for i, code in
                    zip((0, 17, 47), (5, 6, 7))]
        illegal += [(slots.DESC0 + 4 * i, slots.desc_word(cce=cce)) for i, cce in
                    zip((1, 30), (96, 127))]
        illegal += [(slots.PBCH_CFG, slots.pbch_cfg_word(n_id, lmax)) for n_id, lmax in
                    ((1008, 0), (1023, 1), (5, 3), (0, 3))]
        illegal += [(slots.PBCH_DESC0 + 4 * i, slots.pbch_desc_word(valid, cce, 0))
                    for i, valid, cce in ((0, 1, 89), (2, 0, 127), (3, 1, 96))]
        for address, value in illegal:
            self.apb_write(asap, address, value, expect=1)
            self.apb_read(asap, address, model.shadow.image[address])

        # legal edge values
        legal_lists = [(address, value) for address, value in list_edges
                       if slots.legal_value(address, value)
                       and value & slots.BANK_FIELDS[address] == value]
        edges = ([(slots.DCI_SIZE0, 12), (slots.DCI_SIZE0 + 4, 140),
                  (slots.DESC0 + 4 * 5, slots.desc_word(cce=95, al_code=4))]
                 + legal_lists + [(slots.CFG, 0x131), (slots.CFG, 0x3),
                                  (slots.PBCH_CFG, slots.pbch_cfg_word(1007, 2)),
                                  (slots.PBCH_DESC0 + 4, slots.pbch_desc_word(0, 88, 7))])
        for address, value in edges:
            self.apb_write(asap, address, value, expect=0)
            self.apb_read(asap, address, value)

        # byte strobes, alignment, unmapped and read-only addresses
        for strb in (0x0, 0x1, 0x7, 0xE):
            self.apb_write(asap, slots.RNTI0, 0x1234, strb, expect=1)
        self.apb_read(asap, slots.RNTI0, model.shadow.image[slots.RNTI0])
        for address in (0x001, 0x002, 0x043, 0x081, 0x102):
            self.apb_read(asap, address, 0, error=1)
            self.apb_write(asap, address, 0x1, expect=1)
        unmapped = [0x04C, 0x070, 0x07C, 0x0A0, 0x0FC, 0x1CC, 0x1E0, 0x3FC,
                    0x400, 0x43C, 0x44C, 0x5CC, 0x5E0, 0x800, 0xFFC]
        if self.uci_regs:
            unmapped += [0x300, 0x3EC, 0x3F8, 0x700, 0x7F0, 0x7F4]
        for address in unmapped:
            self.apb_read(asap, address, 0, error=1)
            self.apb_write(asap, address, 0xFFFFFFFF, expect=1)
        for address in sorted(slots.read_only(self.uci_regs)):
            self.apb_write(asap, address, 0xFFFFFFFF, expect=1)
            self.apb_read(asap, address, status[address])
        active_checks = [slots.CFG, slots.RNTI0, slots.DESC0 + 4 * 47, slots.PBCH_CFG,
                         slots.PBCH_KVAL, slots.PBCH_DESC0 + 12]
        if self.uci_regs:
            active_checks += [slots.UCI_DESC0, slots.UCI_DESC0 + 4, slots.UCI_DESC0 + 8 * 31,
                              slots.UCI_DESC0 + 8 * 31 + 4]
        for address in active_checks:
            self.apb_write(asap, address + slots.ACTIVE_OFFSET, 0, expect=1)
            self.apb_read(asap, address + slots.ACTIVE_OFFSET, model.active.image[address])

        # W1C status with nothing set, and the enable register
        for address in (slots.IRQ_STATUS, slots.ERR_STATUS):
            self.apb_write(asap, address, 0xFFFFFFFF, expect=0)
            self.apb_read(asap, address, 0)
        for value in (0xFFFFFFFF, 0x15, 0x2A, 0):
            self.apb_write(asap, slots.IRQ_ENABLE, value, expect=0)
            self.apb_read(asap, slots.IRQ_ENABLE,
                          value & (slots.IRQ_MASK_BS if self.uci_en else slots.IRQ_MASK))

        # commit and cancel
        self.apb_write(asap, slots.CTRL, slots.CTRL_COMMIT | slots.CTRL_CANCEL, expect=1)
        self.apb_read(asap, slots.STATUS, 0, 0x1)
        self.apb_write(asap, slots.CTRL, slots.CTRL_COMMIT, expect=0)
        self.apb_read(asap, slots.STATUS, 1, 0x1)
        self.apb_write(asap, slots.RNTI0 + 4, 0x4601, expect=1)
        self.apb_write(asap, slots.DESC0, slots.desc_word(), expect=1)
        self.apb_read(asap, slots.RNTI0 + 4, model.shadow.image[slots.RNTI0 + 4])
        self.apb_write(asap, slots.CTRL, slots.CTRL_CANCEL, expect=0)
        self.apb_read(asap, slots.STATUS, 0, 0x1)
        self.apb_write(asap, slots.RNTI0 + 4, 0x4601, expect=0)
        self.apb_read(asap, slots.RNTI0 + 4, 0x4601)
        self.read_bank(asap)

    # soft-bit stream

    def packet(self, event):
        spec = event["packet"]
        # A packet may repeat the noise and content of an earlier one
        name = f"{self.name}/packet{spec.get('noise_of', self.packets)}"
        self.packets += 1
        bank = self.model.active
        placed = []
        blocks = []
        beats = packet_soft_bits(bank, spec, name, placed, blocks)
        seq = self.model.seq + spec.get("tag_offset", 0)
        tag = seq & 0xF
        self.sent += [(self.model.epoch, seq, payload, rnti) for payload, rnti in placed]
        self.blocks += [(self.model.epoch, seq, n_id, lmax, payload)
                        for n_id, lmax, payload in blocks]
        for block, (n_id, lmax, payload) in zip(spec.get("pbch", []), blocks):
            if block.get("py3gpp_check"):
                v = block.get("v", 0) & (0x3 if lmax == 0 else 0x7)
                self.checked.append((seq, block.get("cce", 0),
                                     py3gpp_bch_decode(payload, n_id, lmax, v)))
        framed = []
        for index, data in enumerate(beats):
            first = index == 0 and spec.get("first", True)
            last = (index == len(beats) - 1 and not spec.get("no_last", False)) \
                or index in spec.get("last_at", []) or index in spec.get("extra_last", [])
            if index in spec.get("first_at", []):
                first = True
            framed.append(slots.Beat(data, first, tag, last))
        gaps = spec.get("gaps")
        at = self.at(event)
        self.stream.append(f"N {-1 if gaps is None else gaps}")
        self.stream.append(f"T {self.control_index} {at}")
        split = spec.get("split")
        head = framed if split is None else framed[: split["beat"]]
        self.emit_beats(head)
        self.model.waiting = self.waiting_summary(spec)
        for beat in head:
            self.feed(beat)
        self.model.waiting = None
        if spec.get("release_inside"):
            self.share_overrun()
        if split is not None:
            self.continuations.append((split.get("at", 0), framed[split["beat"]:]))

    def waiting_summary(self, spec):
        """The scenario states that the oldest busy slot's summary waits for room in
        the result FIFO while this packet is discarded."""
        if not spec.get("summary_waits"):
            return None
        busy = sorted((s for s in self.model.contexts if s is not None), key=lambda s: s.seq)
        if not busy:
            raise ValueError("summary_waits with no busy slot")
        return busy[0]

    def share_overrun(self):
        """The scenario states that the context holding the overrun entry is released
        while this packet is discarded. Beats from the release cycle on go to the
        next slot opened, so the entry and that slot are checked as one sum, and
        each of them must report part of it."""
        entry = self.model.last_open.overrun
        if entry is None or not self.model.last_strobe_dropped:
            raise ValueError("release_inside needs a packet for a dropped slot")
        group = self.model.next_group
        self.model.next_group += 1
        entry["group"] = group
        self.model.carry_group = group

    def emit_beats(self, beats):
        for beat in beats:
            self.stream.append(f"B {beat.data:016x} {beat.tuser:02x} {int(beat.last)}")

    def feed(self, beat):
        """Beats queue behind a beat that the model holds back. Before the first
        strobe a beat is not taken at all, afterwards it is taken and on hold."""
        if self.held:
            self.held.append(beat)
        elif not self.model.beat(beat):
            self.held.append(beat)
            self.on_hold = self.model.seq >= 0

    def release_held(self):
        while self.held:
            if not self.model.beat(self.held[0]):
                self.on_hold = self.model.seq >= 0
                return
            self.held.pop(0)
            self.on_hold = False

    def flush_continuations(self):
        for at, beats in self.continuations:
            self.stream.append(f"T {self.control_index} {at}")
            self.emit_beats(beats)
            for beat in beats:
                self.feed(beat)
        self.continuations = []

    # sink

    def stall(self, event):
        """Sink held off from this point until "until" cycles after a later control event.

        The end is given as the number of control events ahead (0 = the latest).
        """
        ahead, offset = event["stall"]["until"]
        self.sink.append(f"{self.control_index} {max(self.at(event), 0)} "
                         f"{self.control_index + ahead} {offset}")

    # whole scenario

    def run(self):
        scenario = self.scenario
        if "config" in scenario:
            self.apb_event({"apb": "config", "config": scenario["config"]})
        events = []
        for index, event in enumerate(scenario["events"]):
            if "random_slots" in event:
                events += random_slot_events(f"{self.name}/random{index}", event["random_slots"])
            else:
                events.append(event)
        for event in events:
            if "strobe" in event:
                self.strobe(event["strobe"])
            elif "reset" in event:
                self.reset(event["reset"])
            elif "apb" in event:
                self.apb_event(event)
            elif "packet" in event:
                self.packet(event)
            elif "stall" in event:
                self.stall(event)
            elif "note" in event:
                continue
            else:
                raise ValueError(f"unknown event {event}")
        if self.held:
            raise ValueError(f"{len(self.held)} beats are never taken")
        if self.continuations:
            raise ValueError("a split packet has no later control event")
        for slot in self.model.queues:
            if not slot.frozen and not slot.lost:
                raise ValueError(f"slot {slot.seq} never ends: no TLAST and no later strobe")
        self.check_with_py3gpp()

    def check_with_py3gpp(self):
        """Blocks marked "py3gpp_check" must be expected FOUND with the payload
        that py3gpp's decoder reads from them."""
        for seq, cce, payload in self.checked:
            slot = self.model.slots.get(seq)
            found = []
            if slot is not None and slot in self.model.queues:
                for record in self.model.slot_records(slot):
                    fields = records.unpack(record.beats)
                    if (fields["TYPE"] == records.TYPE_PBCH and fields["CCE"] == cce
                            and fields["STATUS"] == records.FOUND):
                        found.append(fields["PAYLOAD"])
            if found != [payload]:
                raise ValueError(f"slot {seq} CCE {cce}: the model expects {found}, "
                                 f"py3gpp decodes {payload:#010x}")

    def expected(self):
        lines = []
        groups = {}
        split = set()
        for qid, slot in enumerate(self.model.queues):
            out = self.model.slot_records(slot)
            lines.append(f"Q {qid} {slot.epoch} {len(out)}")
            bounds = getattr(slot, "retire_bounds", None)
            for record in out:
                flags = (int(record.optional) | int(record.job) << 1 | int(record.summary) << 2)
                alt = record.alt or []
                alt2 = record.alt2 or []
                lines.append(f"R {flags} {record.group} {len(record.beats)} {len(alt)} "
                             f"{len(alt2)} # {record.text}")
                for beat, mask in zip(record.beats, record.masks):
                    lines.append(f"{beat:016x} {mask:016x}")
                for beat in alt + alt2:
                    mask = records.WORD_MASK
                    lines.append(f"{beat:016x} {mask:016x}")
            if bounds is not None:
                lines.append(f"C {qid} {records.DEADLINE} {bounds[0]} {bounds[1]}")
            if slot.group >= 0:
                groups[slot.group] = groups.get(slot.group, 0) + slot.beats
            entry = slot.overrun or {}
            if entry.get("group", -1) >= 0:
                groups[entry["group"]] = groups.get(entry["group"], 0) + entry["beats"]
                split.add(entry["group"])
        for group, total in sorted(groups.items()):
            lines.append(f"G {group} {total}" + (" 1" if group in split else ""))
        return lines

    def pbch_n_ids(self):
        return {slot.pbch["n_id"] for slot in self.model.queues
                if any(job.pbch for job in slot.jobs)}

    def start_lines(self):
        """starts.txt: every soft-bit read start of the run, in order ("S"), for
        slots whose start cycles the scenario gives. "D" lines give the start
        cycle of every job of those slots, retired or not, and "X" lines the
        cycles in which their deadlines expire, for the cover points."""
        lines = []
        for slot in self.model.queues:
            if slot.starts is None:
                continue
            if slot.flexible or slot.aborted or slot.lost or slot.deadline_all:
                raise ValueError(f"slot {slot.seq}: start cycles are given, but its records "
                                 "are not exact")
            retired = slot.deadline_jobs or set()
            for job, start in zip(slot.jobs, slot.starts):
                if job.index not in retired:
                    lines.append(f"S {slot.start_anchor} {start}")
            lines += [f"D {slot.start_anchor} {start}" for start in slot.starts]
        lines += [f"X {anchor} {offset}" for anchor, offset in self.expiries]
        for slot in self.model.queues:
            if not windows_of(slot):
                continue
            if slot.flexible or slot.aborted or slot.lost or slot.deadline_all:
                raise ValueError(f"slot {slot.seq}: start windows are given, but its records "
                                 "are not exact")
            retired = slot.deadline_jobs or set()
            lines += [f"W {slot.window_anchor} {low} {high}"
                      for job, (low, high) in zip(slot.jobs, slot.windows)
                      if job.index not in retired]
        return lines

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        scenario = self.scenario
        params = [
            f"seed {scenario.get('seed', 1)}",
            f"backpressure {scenario.get('backpressure', 0)}",
            f"gaps {scenario.get('gaps', 0)}",
            f"watchdog {scenario.get('watchdog', 400000)}",
            f"drain {scenario.get('drain', 3000)}",
        ]
        if "covers" in scenario:
            params.append(f"covers {scenario['covers']}")
        if self.disagreements:
            params.append(f"disagreements {len(self.disagreements)}")
        files = {"params.txt": params, "ctrl.txt": self.ctrl, "apb.txt": self.apb,
                 "sb.txt": self.stream, "sink.txt": self.sink, "expect.txt": self.expected(),
                 "dci.txt": dci_lines(self.sent), "starts.txt": self.start_lines(),
                 "pbch.txt": pbch_lines(self.blocks, self.pbch_n_ids())}
        header = f"# written by cmrmodel.topvec from {self.name}.json, do not edit"
        for filename, lines in files.items():
            with open(os.path.join(folder, filename), "w") as handle:
                handle.write(header + "\n")
                for line in lines:
                    handle.write(line + "\n")
                handle.write("end\n")


BUILDS = ("phone", "bs")


def case_builds(scenario):
    """Builds a scenario runs in: every case without UCI descriptors runs in both,
    so that the base-station build is checked against the phone build's records."""
    builds = scenario.get("builds", list(BUILDS))
    if any(build not in BUILDS for build in builds):
        raise ValueError(f"unknown build in {builds}")
    return builds


def build_case(path, out, build="phone"):
    name = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        scenario = json.load(handle)
    writer = Writer(name, scenario, uci_en=build == "bs")
    writer.run()
    writer.write(os.path.join(out, name))
    return writer


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", action="append")
    parser.add_argument("--list", action="store_true", help="print the expected records")
    parser.add_argument("--build", choices=BUILDS, default="phone",
                        help="phone build (UCI_EN 0) or base-station build (UCI_EN 1)")
    args = parser.parse_args(argv)
    names = sorted(f for f in os.listdir(args.cases) if f.endswith(".json"))
    for filename in names:
        name = filename[:-5]
        if args.only and name not in args.only:
            continue
        with open(os.path.join(args.cases, filename)) as handle:
            if args.build not in case_builds(json.load(handle)):
                continue
        writer = build_case(os.path.join(args.cases, filename), args.out, args.build)
        count = sum(len(writer.model.slot_records(s)) for s in writer.model.queues)
        print(f"{name}: {len(writer.model.queues)} slots, {count} records")
        if args.list:
            for slot in writer.model.queues:
                for record in writer.model.slot_records(slot):
                    print("   ", record.text, "(optional)" if record.optional else "")
    return 0


if __name__ == "__main__":
    sys.exit(main())
