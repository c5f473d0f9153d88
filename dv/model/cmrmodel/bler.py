"""Error-rate runs of the float baseline and the fixed-point model on shared realizations."""

import numpy as np
import py3gpp

from . import channel, construct, decoder, encode, float_scl, pbch, rate_recovery, uci
from .scramble import prbs
from .tables import subblock_indices

RNTI = 0x4601
C_INIT = 0
A_BLER = 40

# PBCH realizations: L_max 8, four blocks per group sharing N_ID and the known values
PBCH_K = 56
PBCH_E = 864
PBCH_N = 512
PBCH_LMAX = 1
PBCH_GROUP = 4
NID_COUNT = 1008


def realizations(al, snr_db, count, a=A_BLER, name=None):
    """Yield (payload, exact LLRs of the sent scrambled bits) for one AL and SNR.

    The payloads and the noise come from one generator named after the AL,
    the SNR and the count unless a name is given, so every run sees the same
    realizations.
    """
    e = 108 * al
    generator = channel.rng(name or f"bler_al{al}_snr{snr_db:+.2f}_n{count}")
    for _ in range(count):
        payload = generator.integers(0, 2, a)
        sent = encode.job_bits(payload, RNTI, e, C_INIT)
        yield payload, channel.qpsk_awgn_llr(sent, snr_db, generator)


def float_frame_ok(payload, llr, al, list_size=float_scl.LIST_SIZE):
    """Float CA-SCL on unquantized LLRs: descramble, combine repetitions, decode."""
    e = 108 * al
    code = construct.construct(len(payload), e)
    descrambled = np.where(prbs(C_INIT, e) == 1, -llr, llr)
    recovered = py3gpp.nrRateRecoverPolar(descrambled, code["k"], code["n"], discardRepetition=False)
    decoded, _ = float_scl.decode_dci(recovered, code, [RNTI], list_size)
    return decoded is not None and np.array_equal(decoded, payload)


def fixed_frame_ok(payload, llr, al, list_size=8, scale=channel.SOFT_SCALE):
    """Fixed-point model on 6-bit soft bits of the same LLRs."""
    job = {"a": len(payload), "e": 108 * al, "c_init": C_INIT, "rnti_mask": 0x01,
           "list_size": list_size, "et_en": 0}
    result = decoder.decode_job(channel.quantize(llr, scale), job, [RNTI] + [0] * 7)
    return result["status"] == "DCI" and np.array_equal(result["payload"], payload) \
        and result["rnti_index"] == 0


class PbchFrame:
    """One PBCH realization: payload (bit i = a_i), N_ID, V, the known values of
    its group and the exact LLRs of its 864 sent bits."""

    def __init__(self, payload, n_id, v, kval, llr):
        self.payload = payload
        self.n_id = n_id
        self.v = v
        self.kval = kval
        self.llr = llr


def pbch_realizations(snr_db, count, mask, name):
    """PBCH realizations at L_max 8 from one generator named `name`.

    Each group of four blocks, as in one slot, shares a random N_ID and random
    known values, and every payload carries those values under mask. V is drawn
    per block. The noise is scaled from the same draws at every SNR.
    """
    generator = channel.rng(name)
    frames = []
    for index in range(count):
        if index % PBCH_GROUP == 0:
            n_id = int(generator.integers(0, NID_COUNT))
            kval = int(generator.integers(0, 1 << 32))
        payload = int(generator.integers(0, 1 << 32))
        payload = (payload & ~mask | kval & mask) & 0xFFFFFFFF
        v = int(generator.integers(0, 8))
        bits = pbch.encode(payload, n_id, PBCH_LMAX, v)
        frames.append(PbchFrame(payload, n_id, v, kval,
                                channel.qpsk_awgn_llr(bits, snr_db, generator)))
    return frames


def pbch_float_ok(frame, mask, list_size=float_scl.LIST_SIZE):
    """Float CA-SCL with known-bit aiding on unquantized LLRs: second descrambling,
    repetition combining, decode."""
    chips = np.asarray(pbch.second_chips(frame.n_id, frame.v), dtype=int)
    descrambled = np.where(chips == 1, -frame.llr, frame.llr)
    recovered = py3gpp.nrRateRecoverPolar(descrambled, PBCH_K, PBCH_N, discardRepetition=False)
    found, payload = pbch.float_decode(np.asarray(recovered, dtype=float), frame.n_id,
                                       PBCH_LMAX, mask, frame.kval, list_size)
    return bool(found) and int(payload) == frame.payload


def pbch_fixed_ok(frame, mask, list_size=8, scale=channel.SOFT_SCALE):
    """Fixed-point model on 6-bit soft bits of the same LLRs."""
    result = pbch.decode(channel.quantize(frame.llr, scale), frame.n_id, PBCH_LMAX, frame.v,
                         mask, frame.kval, list_size=list_size, et_en=0)
    return bool(result.found) and int(result.payload) == frame.payload


# UCI error-rate points (A, E): repetition with n_PC^wm = 1, puncturing with PC
# bits, shortening with CRC11
UCI_POINTS = ((12, 600), (19, 120), (40, 96))
SHORTENED_LLR = 1e6


def uci_realizations(a, e, snr_db, count, name=None):
    """Yield (payload, exact LLRs of the sent bits f) for one UCI point and SNR.

    With a name, the generator is named after it alone, so the same payloads
    and noise draws, scaled to the SNR, are seen at every SNR.
    """
    generator = channel.rng(name or f"bler_uci_a{a}_e{e}_snr{snr_db:+.2f}_n{count}")
    for _ in range(count):
        payload = generator.integers(0, 2, a)
        yield payload, channel.qpsk_awgn_llr(uci.encode_uci(payload, e)["f"], snr_db, generator)


def uci_float_ok(payload, llr, e, list_size=float_scl.LIST_SIZE):
    """Float CA-SCL with PC bits on unquantized LLRs: channel deinterleaving,
    repetition combining, decode."""
    code = construct.construct_uci(len(payload), e)
    ordered = np.zeros(e)
    ordered[uci.triangle_order(e)] = llr
    # py3gpp recovers repetition only, so positions are taken from the model's table
    recovered = np.zeros(code["n"])
    if code["mode"] == construct.SHORTENING:
        recovered[subblock_indices(code["n"])[e:]] = SHORTENED_LLR
    np.add.at(recovered, rate_recovery.codeword_positions(code["k"], e, code["n"]), ordered)
    decoded = float_scl.decode_uci(recovered, code, list_size)
    return decoded is not None and np.array_equal(decoded, payload)


def uci_fixed_ok(payload, llr, e, list_size=8, scale=channel.SOFT_SCALE):
    """Fixed-point model on 6-bit soft bits of the same LLRs."""
    result = uci.decode_job(channel.quantize(llr, scale), len(payload), e, list_size)
    return result["found"] and np.array_equal(result["payload"], payload)


def run_uci(a, e, snr_db, count, fixed=True, floating=True, scale=channel.SOFT_SCALE):
    """Block error counts (fixed, float) of one UCI point over shared realizations."""
    fixed_errors = 0
    float_errors = 0
    for payload, llr in uci_realizations(a, e, snr_db, count):
        if fixed:
            fixed_errors += not uci_fixed_ok(payload, llr, e, scale=scale)
        if floating:
            float_errors += not uci_float_ok(payload, llr, e)
    return fixed_errors, float_errors


def run(al, snr_db, count, fixed=True, floating=True):
    """Block error counts (fixed, float) over `count` shared realizations."""
    fixed_errors = 0
    float_errors = 0
    for payload, llr in realizations(al, snr_db, count):
        if fixed:
            fixed_errors += not fixed_frame_ok(payload, llr, al)
        if floating:
            float_errors += not float_frame_ok(payload, llr, al)
    return fixed_errors, float_errors


def main():
    import argparse

    parser = argparse.ArgumentParser(description="Block errors of the float baseline and the fixed-point model")
    parser.add_argument("--al", type=int, choices=(1, 2, 4, 8, 16))
    parser.add_argument("--pbch-mask", type=lambda text: int(text, 0), metavar="MASK",
                        help="PBCH blocks instead of DCIs, with this known mask (0 for none)")
    parser.add_argument("--uci", type=lambda text: tuple(int(v) for v in text.split(":")),
                        metavar="A:E", help="UCI blocks of A payload bits in E bits instead of DCIs")
    parser.add_argument("--snr", type=float, required=True, help="Es/N0 in dB")
    parser.add_argument("--scale", type=float, default=channel.SOFT_SCALE,
                        help="soft-bit steps per unit of LLR, UCI blocks only")
    parser.add_argument("--count", type=int, default=5000)
    parser.add_argument("--no-fixed", action="store_true")
    parser.add_argument("--no-float", action="store_true")
    options = parser.parse_args()
    if options.pbch_mask is not None:
        frames = pbch_realizations(options.snr, options.count, options.pbch_mask,
                                   f"bler_pbch_snr{options.snr:+.2f}_n{options.count}")
        for kind, check, skip in (("fixed", pbch_fixed_ok, options.no_fixed),
                                  ("float", pbch_float_ok, options.no_float)):
            if not skip:
                errors = sum(not check(frame, options.pbch_mask) for frame in frames)
                print(f"{kind} PBCH mask {options.pbch_mask:#010x} Es/N0 {options.snr:+.2f} dB: "
                      f"{errors} of {options.count}")
        return
    if options.uci is not None:
        a, e = options.uci
        fixed, floating = run_uci(a, e, options.snr, options.count, not options.no_fixed,
                                  not options.no_float, options.scale)
        for kind, errors, skip in (("fixed", fixed, options.no_fixed),
                                   ("float", floating, options.no_float)):
            if not skip:
                print(f"{kind} UCI A {a} E {e} Es/N0 {options.snr:+.2f} dB: {errors} of {options.count}"
                      + (f" (scale {options.scale:g})" if kind == "fixed" else ""))
        return
    if options.al is None:
        parser.error("--al, --pbch-mask or --uci is needed")
    fixed, floating = run(options.al, options.snr, options.count, not options.no_fixed, not options.no_float)
    if not options.no_fixed:
        print(f"fixed AL {options.al} Es/N0 {options.snr:+.2f} dB: {fixed} of {options.count}")
    if not options.no_float:
        print(f"float AL {options.al} Es/N0 {options.snr:+.2f} dB: {floating} of {options.count}")


if __name__ == "__main__":
    main()
