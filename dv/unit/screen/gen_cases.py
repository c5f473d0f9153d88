#!/usr/bin/env python3
"""Write the SC pre-screen unit-test cases, with P, M and the verdict from the reference model.

Usage: gen_cases.py BUILD_FOLDER
"""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

try:
    from cmrmodel import channel, construct, encode, rate_recovery, screen
except ImportError as error:
    sys.exit(f"gen_cases.py: reference model cmrmodel not importable ({error})")

AL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}
CCE_SOFT_BITS = 108
NMAX = 512
# Es/N0 of noisy and noise-only jobs per aggregation level, near the error-rate
# points at AL 8 and 16 and scaled by 3 dB a level below them
SNR_DB = {1: 0.0, 2: -3.0, 4: -4.5, 8: -7.5, 16: -10.5}
# The screen's budget from its start to its verdict at N = 512
BUDGET_N512 = 450
KINDS = ("clean", "noisy", "noise")
# LLRs a beat of the screen's PEs takes, so a node of 32 positions takes two
PES = 16


def fits(a, al):
    try:
        construct.construct(a, CCE_SOFT_BITS * al)
    except ValueError:
        return False
    return True


def draw_job(gen, a, al, kind, snr_offset=0.0):
    """Channel LLR buffer and code tables of one DCI job."""
    e = CCE_SOFT_BITS * al
    code = construct.construct(a, e)
    c_init = int(gen.integers(0, 1 << 31))
    snr = SNR_DB[al] + snr_offset
    if kind == "noise":
        n0 = 10.0 ** (-snr / 10.0)
        soft = channel.quantize(4.0 * gen.normal(0.0, np.sqrt(n0 / 2.0), e) / (np.sqrt(2.0) * n0))
    else:
        payload = gen.integers(0, 2, a)
        rnti = int(gen.integers(0, 1 << 16))
        bits = encode.job_bits(payload, rnti, e, c_init)
        if kind == "noisy":
            soft = channel.quantize(channel.qpsk_awgn_llr(bits, snr, gen))
        else:
            soft = channel.noiseless(bits, int(gen.integers(1, channel.CH_MAX + 1)))
    llr = rate_recovery.recover(soft, c_init, code["k"], e, code["n"])
    return {"a": a, "al": al, "kind": kind, "code": code, "llr": llr}


def threshold_near(gen, job):
    """A threshold drawn around the job's own ratio 256 P / M, so that verdicts mix."""
    p, m, _ = screen.screen_code(job["llr"], job["code"], 0)
    ratio = (256 * p) // max(m, 1)
    return int(gen.integers(0, min(255, 2 * ratio + 2) + 1))


def finish(job, thr, ctx=0, abort_at=0, budget=0):
    """Case record with the model's P, M and verdict."""
    p, m, reject = screen.screen_code(job["llr"], job["code"], thr)
    return dict(job, thr=thr, ctx=ctx, p=p, m=m, reject=int(reject), abort_at=abort_at,
                budget=budget)


def write_cases(folder, name, cases):
    lines = [f"cases {len(cases)}"]
    for c in cases:
        code = c["code"]
        lines.append(f"case {code['n_log']} {c['a']} {AL_CODE[c['al']]} {c['ctx']} {c['thr']} "
                     f"{c['m']} {c['p']} {c['reject']} {c['abort_at']} {c['budget']} {c['kind']}")
        lines.append("llr " + " ".join(str(int(v)) for v in c["llr"][: code["n"]]))
        lines.append(f"nodes {len(code['nodes'])}")
        for kind, size_log, start, k0 in code["nodes"]:
            lines.append(f"{kind} {size_log} {start} {k0}")
    (folder / f"screen_{name}.txt").write_text("\n".join(lines) + "\n")


def random_cases(gen, count, ctx_random=True):
    cases = []
    for _ in range(count):
        while True:
            a = int(gen.choice([40, 140, int(gen.integers(12, 141))]))
            al = int(gen.choice(list(AL_CODE)))
            if fits(a, al):
                break
        kind = KINDS[int(gen.integers(0, 3))]
        job = draw_job(gen, a, al, kind, float(gen.uniform(-2.0, 2.0)))
        thr = int(gen.integers(0, 256)) if gen.integers(0, 4) == 0 else threshold_near(gen, job)
        cases.append(finish(job, thr, ctx=int(gen.integers(0, 2)) if ctx_random else 0))
    return cases


def every_al_cases(gen):
    cases = []
    for al in AL_CODE:
        for a in (40, 140, int(gen.integers(12, 141))):
            if not fits(a, al):
                continue
            for kind in KINDS:
                job = draw_job(gen, a, al, kind)
                cases.append(finish(job, threshold_near(gen, job), ctx=int(gen.integers(0, 2))))
    return cases


def budget_cases(gen):
    cases = []
    for a in (40, 140):
        for al in (4, 8, 16):
            for kind in KINDS:
                job = draw_job(gen, a, al, kind)
                if job["code"]["n"] != NMAX:
                    sys.exit(f"gen_cases.py: A = {a} at AL {al} is not an N = 512 job")
                cases.append(finish(job, threshold_near(gen, job), budget=BUDGET_N512))
    return cases


def budget_sweep_cases(gen):
    """One job of every payload size that gives N = 512 at AL 4, 8 and 16."""
    cases = []
    for al in (4, 8, 16):
        for a in range(12, 141):
            try:
                job = draw_job(gen, a, al, KINDS[a % 3])
            except ValueError:
                continue
            if job["code"]["n"] == NMAX:
                cases.append(finish(job, int(gen.integers(0, 256)), budget=BUDGET_N512))
    return cases


def fixed_threshold_cases(gen, thr):
    cases = []
    for a, al in ((40, 1), (40, 4), (140, 8), (40, 16), (140, 2)):
        for kind in KINDS:
            cases.append(finish(draw_job(gen, a, al, kind), thr, ctx=int(gen.integers(0, 2))))
    return cases


def boundary_case(gen, a, al, kind):
    """A job whose M is moved until 256 P = T M holds exactly for some T.

    Magnitudes of non-shortened positions are stepped by one towards the M
    that the nearest divisor T of 256 P asks for, and P is taken again from
    the model after every step, so the case is the model's in the end."""
    job = draw_job(gen, a, al, kind)
    llr = job["llr"].copy()
    code = job["code"]
    shortened = set(screen.code_shortened(code).tolist())
    positions = np.array([x for x in range(code["n"]) if x not in shortened])
    for _ in range(400):
        p, m, _ = screen.screen_code(llr, code, 0)
        if p == 0:
            return None
        divisors = [t for t in range(1, 256) if (256 * p) % t == 0]
        thr = min(divisors, key=lambda t: abs(256 * p // t - m))
        target = 256 * p // thr
        if target == m:
            return finish(dict(job, llr=llr), thr)
        step = 1 if target > m else -1
        movable = positions[(np.abs(llr[positions]) > 1) & (np.abs(llr[positions]) < 127)]
        if len(movable) == 0:
            return None
        chosen = gen.choice(movable, size=min(abs(target - m), len(movable)), replace=False)
        llr[chosen] += step * np.sign(llr[chosen])
    return None


def boundary_cases(gen):
    cases = []
    for a, al, kind in ((40, 8, "noise"), (40, 16, "noisy"), (140, 4, "noise"), (40, 1, "noisy"),
                        (140, 16, "noise"), (40, 2, "noise")):
        case = None
        while case is None:
            case = boundary_case(gen, a, al, kind)
        if (256 * case["p"]) != case["thr"] * case["m"] or case["reject"]:
            sys.exit("gen_cases.py: boundary case is not on the boundary")
        cases.append(case)
        # The same job one step of T below the boundary is rejected
        cases.append(finish(dict(case), case["thr"] - 1))
    return cases


def tie_variant(rule):
    """A node decision that breaks one tie of the specification the other way.
    The tie test keeps only jobs whose P changes under such a rule."""
    def decide(kind, alpha):
        alpha = np.asarray(alpha, dtype=np.int64)
        magnitude = np.abs(alpha)
        beta = (alpha < 0).astype(np.int64)
        zeros_cost = int(magnitude[alpha < 0].sum())
        if kind == construct.NODE_REP and rule == "rep_equal_ones":
            ones_cost = int(alpha[alpha > 0].sum())
            if ones_cost <= zeros_cost:
                return np.ones(len(alpha), dtype=np.int64), ones_cost
            return np.zeros(len(alpha), dtype=np.int64), zeros_cost
        two_beats = len(alpha) == 2 * PES
        if (kind == construct.NODE_SPC and beta.sum() % 2
                and (rule == "spc_last" or (rule == "spc_upper_half" and two_beats))):
            if rule == "spc_last":
                parity = len(alpha) - 1 - int(np.argmin(magnitude[::-1]))
            else:
                half = len(alpha) // 2
                low = int(np.argmin(magnitude[:half]))
                high = half + int(np.argmin(magnitude[half:]))
                parity = high if magnitude[high] <= magnitude[low] else low
            beta[parity] ^= 1
            return beta, int(magnitude[parity])
        return model_decision(kind, alpha)
    return decide


model_decision = screen.node_decision


def tie_cases(gen):
    """Jobs with coarse LLRs, many ties, on which each tie rule of the
    specification decides P: a REP node whose two penalties are equal takes the
    zeros, and an SPC node flips the lowest of its smallest positions, also when
    they lie in different beats."""
    cases = []
    for rule, count in (("rep_equal_ones", 4), ("spc_last", 4), ("spc_upper_half", 4)):
        found = 0
        while found < count:
            a, al = [(64, 4), (100, 8), (140, 2), (64, 16), (100, 4)][int(gen.integers(0, 5))]
            job = draw_job(gen, a, al, "noisy", float(gen.uniform(-1.0, 3.0)))
            job["llr"] = np.trunc(job["llr"] / int(gen.integers(2, 9))).astype(np.int64)
            want = screen.screen_metric(job["llr"], job["code"]["nodes"])
            screen.node_decision = tie_variant(rule)
            try:
                other = screen.screen_metric(job["llr"], job["code"]["nodes"])
            finally:
                screen.node_decision = model_decision
            if other != want:
                cases.append(finish(job, threshold_near(gen, job), ctx=int(gen.integers(0, 2))))
                found += 1
    return cases


def clip_cases(gen):
    """Buffers with a share of the entries at the extremes -128, -127 and 127.
    Rate recovery never gives -128, and the screen takes it as -127 as the
    model does for P and M."""
    cases = []
    for a, al, kind in ((40, 16, "clean"), (140, 16, "noisy"), (40, 8, "noisy"), (100, 8, "noisy"),
                        (64, 16, "noise"), (40, 1, "noisy")):
        job = draw_job(gen, a, al, kind)
        n = job["code"]["n"]
        llr = job["llr"].copy()
        chosen = gen.choice(n, size=n // 8, replace=False)
        llr[chosen] = gen.choice([-128, -128, -127, 127], size=len(chosen))
        job["llr"] = llr
        cases.append(finish(job, threshold_near(gen, job), ctx=int(gen.integers(0, 2))))
    return cases


def abort_cases(gen):
    cases = []
    for case in random_cases(gen, 12):
        case["abort_at"] = int(gen.integers(1, 300))
        cases.append(case)
    return cases


def main(argv):
    if len(argv) != 2:
        sys.exit(__doc__)
    folder = Path(argv[1])
    folder.mkdir(parents=True, exist_ok=True)
    write_cases(folder, "smoke", random_cases(channel.rng("screen smoke"), 4, ctx_random=False))
    write_cases(folder, "random", random_cases(channel.rng("screen random"), 60))
    write_cases(folder, "every_al", every_al_cases(channel.rng("screen every al")))
    write_cases(folder, "budget", budget_cases(channel.rng("screen budget")))
    write_cases(folder, "budget_sweep", budget_sweep_cases(channel.rng("screen budget sweep")))
    write_cases(folder, "thr0", fixed_threshold_cases(channel.rng("screen thr0"), 0))
    write_cases(folder, "thr255", fixed_threshold_cases(channel.rng("screen thr255"), 255))
    write_cases(folder, "boundary", boundary_cases(channel.rng("screen boundary")))
    write_cases(folder, "ties", tie_cases(channel.rng("screen ties")))
    write_cases(folder, "clip", clip_cases(channel.rng("screen clip")))
    write_cases(folder, "abort", abort_cases(channel.rng("screen abort")))
    write_cases(folder, "back_to_back", random_cases(channel.rng("screen back to back"), 16))
    write_cases(folder, "reset", random_cases(channel.rng("screen reset"), 4))


if __name__ == "__main__":
    main(sys.argv)
