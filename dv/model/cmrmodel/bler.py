"""Error-rate runs of the float baseline and the fixed-point model on shared realizations."""

import numpy as np
import py3gpp

from . import channel, construct, decoder, encode, float_scl
from .scramble import prbs

RNTI = 0x4601
C_INIT = 0
A_BLER = 40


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
    parser.add_argument("--al", type=int, required=True, choices=(1, 2, 4, 8, 16))
    parser.add_argument("--snr", type=float, required=True, help="Es/N0 in dB")
    parser.add_argument("--count", type=int, default=5000)
    parser.add_argument("--no-fixed", action="store_true")
    parser.add_argument("--no-float", action="store_true")
    options = parser.parse_args()
    fixed, floating = run(options.al, options.snr, options.count, not options.no_fixed, not options.no_float)
    if not options.no_fixed:
        print(f"fixed AL {options.al} Es/N0 {options.snr:+.2f} dB: {fixed} of {options.count}")
    if not options.no_float:
        print(f"float AL {options.al} Es/N0 {options.snr:+.2f} dB: {floating} of {options.count}")


if __name__ == "__main__":
    main()
