#!/usr/bin/env python3
"""Default SC pre-screen thresholds and the screen's model-level figures."""

import argparse
import hashlib
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import perf  # noqa: E402
from cmrmodel import bler, channel, construct, decoder, encode, float_scl, rate_recovery  # noqa: E402
from cmrmodel.scramble import prbs  # noqa: E402
from cmrmodel.tables import subblock_indices  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
RESULT = os.path.join(HERE, "screen_thresholds.txt")
CACHE = os.path.join(ROOT, "build", "screen_thresholds")

A = 40
LEVELS = (1, 2, 4, 8, 16)
LIST_SIZE = 8
THR_MAX = 255
RNTIS = [bler.RNTI] + [0] * 7

# Operating points, Es/N0 in dB, where the floating-point L = 8 baseline has
# a block error rate near 1e-2. AL 8 and 16 are the error-rate points of make
# bler. AL 1, 2 and 4 were chosen as those were (0.1 dB steps, the step whose
# rate lies in 0.8e-2 to 1.25e-2 and is nearest 1e-2), from the search action
# on 3,000 realizations of the search seeds.
SNR = {1: 3.1, 2: -0.9, 4: -4.2, 8: perf.BLER_SNR[8], 16: perf.BLER_SNR[16]}

# Rule: at most 1 in 5,000 (0.02%) of the decoded training codewords rejected,
# over at least 50,000 decoded codewords per level
REJECT_NUM = 1
REJECT_DEN = 5000
TRAIN_DECODED = 50000
CHUNK = 500

# Seeds. Every generator here is np.random.default_rng(seed) with a seed in
# SEED_LOW to SEED_HIGH, one per level for the SNR search and one per level
# and chunk of 500 for the training and noise-only sets. The error-rate
# realizations and the noise sets of the other targets take CRC-32 seeds of
# their names (channel.rng), and seeds_disjoint() checks that none of those
# falls in this range.
SEED_LOW = 0x5C310000
SEED_HIGH = 0x5C340000
SEARCH_SEED = 0x5C310000
TRAIN_SEED = 0x5C320000
NOISE_SEED = 0x5C330000
TARGET_NAMES = ["perf/bler/al8", "perf/bler/al16", "perf/bler/pbch", "perf/bler/pbch_known",
                "perf/et_noise", "perf/et_noise_l16", "perf/et_first_crc"]

NOISE_COUNT = 10000

# Thresholds at which the noise-only and error-rate runs also print their figures
CURVE = (16, 32, 48, 56, 60, 64, 68, 72, 76, 80, 96, 128, 255)


def search_seed(al):
    return SEARCH_SEED + al


def train_seed(al, chunk):
    if not 0 <= chunk < 256:
        raise ValueError("training chunk out of its seed range")
    return TRAIN_SEED + (al << 8) + chunk


def noise_seed(al, chunk):
    if not 0 <= chunk < 256:
        raise ValueError("noise chunk out of its seed range")
    return NOISE_SEED + (al << 8) + chunk


def seeds_disjoint():
    """True when no named seed of the targets falls in this script's range."""
    import zlib
    return all(not SEED_LOW <= zlib.crc32(name.encode()) < SEED_HIGH for name in TARGET_NAMES)


def log(text):
    print(text, flush=True)


# Screen metric


def screen_pm(channel_llr, code):
    """P and M of one job from the model's screen"""
    from cmrmodel import screen
    return (screen.screen_metric(channel_llr, code["nodes"]),
            screen.conf_sum(channel_llr, screen.code_shortened(code), code["n"]))


def passes(p, m, threshold):
    from cmrmodel import screen
    return not screen.verdict(p, m, threshold)


def smallest_passing(p, m):
    """Smallest T that passes a job (256 P <= T M), THR_MAX + 1 when none does.
    With M > 0 that is ceil(256 P / M), and with M = 0 it is 0 for P = 0 and
    none otherwise."""
    p = np.asarray(p, dtype=np.int64)
    m = np.asarray(m, dtype=np.int64)
    need = np.where(m > 0, -(-(256 * p) // np.maximum(m, 1)), np.where(p > 0, THR_MAX + 1, 0))
    return np.minimum(need, THR_MAX + 1)


def check_smallest(p, m, t_min):
    """The model's verdict passes each job at t_min and rejects it one below"""
    for p_job, m_job, t_job in zip(p, m, t_min):
        if t_job <= THR_MAX and not passes(p_job, m_job, t_job):
            raise AssertionError(f"P {p_job}, M {m_job} rejected at T {t_job}")
        if t_job > 0 and passes(p_job, m_job, t_job - 1):
            raise AssertionError(f"P {p_job}, M {m_job} passed at T {t_job - 1}")


def rejected_counts(t_min):
    """Rejections at each T from 0 to 255 of jobs whose smallest passing T is t_min"""
    histogram = np.bincount(np.asarray(t_min, dtype=np.int64), minlength=THR_MAX + 2)
    passed = np.cumsum(histogram)[: THR_MAX + 1]
    return len(t_min) - passed


def default_threshold(t_min):
    """The rule's T: the smallest with at most 1 in REJECT_DEN rejected, or None"""
    rejected = rejected_counts(t_min)
    for threshold in range(THR_MAX + 1):
        if rejected[threshold] * REJECT_DEN <= REJECT_NUM * len(t_min):
            return threshold
    return None


# Float baseline at every aggregation level


def float_recovered(llr, code):
    """Descrambled exact LLRs combined into the mother code, punctured positions 0
    and shortened ones certain, as the fixed-point rate recovery places them"""
    e = code["e"]
    descrambled = np.where(prbs(bler.C_INIT, e) == 1, -llr, llr)
    recovered = np.zeros(code["n"])
    if code["mode"] == construct.SHORTENING:
        recovered[subblock_indices(code["n"])[e:]] = bler.SHORTENED_LLR
    np.add.at(recovered, rate_recovery.codeword_positions(code["k"], e, code["n"]), descrambled)
    return recovered


def float_ok(payload, llr, al):
    """The baseline of make bler at AL 8 and 16, and the same decoder on the
    model's positions at AL 1, 2 and 4, which py3gpp does not rate-recover"""
    if 108 * al >= 512:
        return bler.float_frame_ok(payload, llr, al)
    code = construct.construct(len(payload), 108 * al)
    decoded, _ = float_scl.decode_dci(float_recovered(llr, code), code, [bler.RNTI], LIST_SIZE)
    return decoded is not None and np.array_equal(decoded, payload)


def codewords(al, snr_db, count, seed):
    """(payload, exact LLRs) drawn as bler.realizations draws them, from one seed"""
    generator = np.random.default_rng(seed)
    e = 108 * al
    for _ in range(count):
        payload = generator.integers(0, 2, A)
        sent = encode.job_bits(payload, bler.RNTI, e, bler.C_INIT)
        yield payload, channel.qpsk_awgn_llr(sent, snr_db, generator)


def fixed_decode(payload, llr, al):
    """Decoded by the bit-exact L = 8 model, and the job's channel LLR buffer"""
    job = {"a": A, "e": 108 * al, "c_init": bler.C_INIT, "rnti_mask": 0x01,
           "list_size": LIST_SIZE, "et_en": 0}
    result = decoder.decode_job(channel.quantize(llr), job, RNTIS)
    ok = (result["status"] == "DCI" and result["rnti_index"] == 0
          and np.array_equal(result["payload"], payload))
    return ok, result["channel"]


def job_channel(llr, al, code):
    return rate_recovery.recover(channel.quantize(llr), bler.C_INIT, code["k"], 108 * al, code["n"])


# SNR search

FRAMES = []


def float_share(arguments):
    al, share, shares = arguments
    return sum(not float_ok(payload, llr, al) for payload, llr in FRAMES[share::shares])


def search(pairs, count, processes):
    global FRAMES
    for al, snr_db in pairs:
        begin = time.time()
        FRAMES = list(codewords(al, snr_db, count, search_seed(al)))
        shares = processes * 4
        with multiprocessing.get_context("fork").Pool(processes) as pool:
            errors = sum(pool.map(float_share, [(al, share, shares) for share in range(shares)]))
        log(f"AL {al} at Es/N0 {snr_db:+.2f} dB: float L = 8 {errors} of {count} "
            f"({errors / count:.4f}), seed {search_seed(al):#x}, {time.time() - begin:.0f} s")
    return 0


# Training


def source_tag(names):
    digest = hashlib.sha1()
    for name in names:
        with open(os.path.join(HERE, "cmrmodel", name), "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()[:12]


DECODE_SOURCES = ["decoder.py", "construct.py", "rate_recovery.py", "sorter.py", "tracker.py",
                  "crc.py", "tables.py", "encode.py", "channel.py", "scramble.py"]


def chunk_path(kind, al, chunk):
    return os.path.join(CACHE, f"{kind}_al{al}_snr{SNR[al]:+.2f}_chunk{chunk:03d}.npz")


def train_chunk(arguments):
    """One chunk of training codewords: decoded flags and, unless decodes_only,
    P and M. Kept in the cache, so a stopped run resumes."""
    al, chunk, decodes_only = arguments
    path = chunk_path("train", al, chunk)
    decode_tag = source_tag(DECODE_SOURCES)
    stored = dict(np.load(path)) if os.path.exists(path) else {}
    if str(stored.get("decode_tag", "")) != decode_tag:
        stored = {}
    screen_tag = None if decodes_only else source_tag(["screen.py"])
    have_screen = str(stored.get("screen_tag", "")) == screen_tag
    if stored and (decodes_only or have_screen):
        return al, chunk, stored["ok"], stored.get("p"), stored.get("m"), 0.0

    begin = time.time()
    code = construct.construct(A, 108 * al)
    ok = np.zeros(CHUNK, dtype=bool)
    p = np.full(CHUNK, -1, dtype=np.int64)
    m = np.full(CHUNK, -1, dtype=np.int64)
    for index, (payload, llr) in enumerate(codewords(al, SNR[al], CHUNK, train_seed(al, chunk))):
        if stored:
            ok[index] = stored["ok"][index]
            channel_llr = job_channel(llr, al, code)
        else:
            ok[index], channel_llr = fixed_decode(payload, llr, al)
        if not decodes_only:
            p[index], m[index] = screen_pm(channel_llr, code)
    record = {"ok": ok, "decode_tag": decode_tag}
    if not decodes_only:
        check_smallest(p, m, smallest_passing(p, m))
        record.update(p=p, m=m, screen_tag=screen_tag)
    os.makedirs(CACHE, exist_ok=True)
    np.savez(path + ".tmp.npz", **record)
    os.replace(path + ".tmp.npz", path)
    return al, chunk, ok, record.get("p"), record.get("m"), time.time() - begin


def train(levels, processes, decodes_only, cached_only):
    """Runs chunks in order until each level has TRAIN_DECODED decoded codewords.
    Returns per level (drawn, decoded, t_min of the decoded) or None if short."""
    results = {al: {} for al in levels}
    needed = {al: -(-TRAIN_DECODED * 102 // 100) // CHUNK for al in levels}
    begin = time.time()
    while True:
        work = []
        for al in levels:
            for chunk in range(needed[al]):
                if chunk not in results[al]:
                    if cached_only and not os.path.exists(chunk_path("train", al, chunk)):
                        continue
                    work.append((al, chunk, decodes_only))
        if work:
            with multiprocessing.get_context("fork").Pool(processes) as pool:
                for al, chunk, ok, p, m, seconds in pool.imap_unordered(train_chunk, work):
                    results[al][chunk] = (ok, p, m)
                    if seconds:
                        log(f"AL {al} chunk {chunk}: {int(ok.sum())} of {CHUNK} decoded, "
                            f"{seconds:.0f} s ({time.time() - begin:.0f} s so far)")
        short = False
        for al in levels:
            decoded = 0
            for chunk in range(needed[al]):
                if chunk not in results[al]:
                    break
                decoded += int(results[al][chunk][0].sum())
            if decoded < TRAIN_DECODED and not cached_only:
                needed[al] += -(-(TRAIN_DECODED - decoded) * 102 // 100) // CHUNK
                short = True
        if not short:
            break

    outcome = {}
    for al in levels:
        oks, ps, ms = [], [], []
        for chunk in range(needed[al]):
            if chunk not in results[al]:
                break
            ok, p, m = results[al][chunk]
            oks.append(ok)
            ps.append(p)
            ms.append(m)
            if sum(int(o.sum()) for o in oks) >= TRAIN_DECODED:
                break
        ok = np.concatenate(oks) if oks else np.zeros(0, dtype=bool)
        t_min = None
        if not decodes_only and oks:
            p = np.concatenate(ps)[ok]
            m = np.concatenate(ms)[ok]
            t_min = smallest_passing(p, m)
        outcome[al] = (len(ok), int(ok.sum()), len(oks), t_min)
    return outcome


def thresholds(levels, processes, decodes_only, cached_only):
    if any(SNR[al] is None for al in levels):
        log("no operating point yet for AL " + ", ".join(str(al) for al in levels if SNR[al] is None))
        return 1
    begin = time.time()
    outcome = train(levels, processes, decodes_only, cached_only)
    log(f"training run {time.time() - begin:.0f} s with {processes} processes")
    complete = True
    lines = []
    values = {}
    for al in levels:
        drawn, decoded, chunks, t_min = outcome[al]
        text = (f"AL {al:2d} at Es/N0 {SNR[al]:+.2f} dB: {decoded} of {drawn} decoded "
                f"(seeds {train_seed(al, 0):#x} to {train_seed(al, chunks - 1):#x})")
        if decoded < TRAIN_DECODED:
            complete = False
            text += f", PARTIAL: fewer than {TRAIN_DECODED} decoded"
        if t_min is None:
            log(text)
            continue
        threshold = default_threshold(t_min)
        rejected = rejected_counts(t_min)
        values[al] = threshold
        if threshold is None:
            text += f", no threshold keeps rejections to 1 in {REJECT_DEN}"
        else:
            text += f", T {threshold}, {rejected[threshold]} rejected"
            if threshold > 0:
                text += f" ({rejected[threshold - 1]} at T {threshold - 1})"
        log(text)
        lines.append((al, SNR[al], drawn, decoded, chunks, threshold,
                      None if threshold is None else int(rejected[threshold])))
    if decodes_only:
        return 0
    if not complete or cached_only or set(levels) != set(LEVELS):
        log("not the rule's result: thresholds file left unchanged")
        return 1
    if any(values[al] is None for al in LEVELS):
        log("THRESHOLDS FAILED: the rule has no threshold at some level")
        return 1
    write_result(lines)
    log("thresholds " + " ".join(f"T_{al}={values[al]}" for al in LEVELS))
    thr0 = sum(values[al] << (8 * index) for index, al in enumerate(LEVELS[:4]))
    log(f"SCREEN_THR0 {thr0:#010x} SCREEN_THR1 {values[16]:#010x}")
    return 0


def write_result(lines):
    with open(RESULT, "w") as handle:
        handle.write("# Generated by dv/model/screen_thresholds.py thresholds. Do not edit.\n")
        handle.write(f"# Smallest T with at most {REJECT_NUM} in {REJECT_DEN} decoded A = {A} "
                     f"codewords rejected (256 P > T M), at least {TRAIN_DECODED} decoded per "
                     f"level, {CHUNK} codewords per seed.\n")
        handle.write("# al snr_db drawn decoded first_seed last_seed threshold rejected\n")
        for al, snr_db, drawn, decoded, chunks, threshold, rejected in sorted(lines):
            handle.write(f"{al} {snr_db:+.2f} {drawn} {decoded} {train_seed(al, 0):#x} "
                         f"{train_seed(al, chunks - 1):#x} {threshold} {rejected}\n")


def read_result():
    values = {}
    if not os.path.exists(RESULT):
        return values
    with open(RESULT) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            values[int(fields[0])] = int(fields[6])
    return values


def chosen_thresholds(overrides):
    """The defaults of the thresholds file, or the given ones in their place"""
    values = read_result()
    values.update(overrides)
    return values


def cached(path, tags, compute):
    """compute() kept in path under tags, recomputed when a tag changed"""
    if os.path.exists(path):
        stored = dict(np.load(path))
        if all(str(stored.get(key, "")) == value for key, value in tags.items()):
            return stored
    stored = compute()
    os.makedirs(CACHE, exist_ok=True)
    np.savez(path + ".tmp.npz", **stored, **tags)
    os.replace(path + ".tmp.npz", path)
    return stored


def rejection_curve(rejected, total):
    return ", ".join(f"T {t}: {rejected[t] / total:.4f}" for t in CURVE)


# Noise-only rejection


def noise_chunk(arguments):
    al, chunk, count = arguments

    def compute():
        generator = np.random.default_rng(noise_seed(al, chunk))
        code = construct.construct(A, 108 * al)
        p = np.zeros(count, dtype=np.int64)
        m = np.zeros(count, dtype=np.int64)
        for index in range(count):
            soft = perf.noise_soft(generator, 108 * al, SNR[al])
            channel_llr = rate_recovery.recover(soft, bler.C_INIT, code["k"], 108 * al, code["n"])
            p[index], m[index] = screen_pm(channel_llr, code)
        check_smallest(p, m, smallest_passing(p, m))
        return {"p": p, "m": m}

    path = os.path.join(CACHE, f"noise_al{al}_snr{SNR[al]:+.2f}_chunk{chunk:03d}_n{count}.npz")
    stored = cached(path, {"screen_tag": source_tag(["screen.py"])}, compute)
    return al, smallest_passing(stored["p"], stored["m"])


def noise(levels, processes, count, overrides):
    values = chosen_thresholds(overrides)
    chunks = -(-count // CHUNK)
    work = [(al, chunk, min(CHUNK, count - chunk * CHUNK)) for al in levels for chunk in range(chunks)]
    begin = time.time()
    with multiprocessing.get_context("fork").Pool(processes) as pool:
        done = pool.map(noise_chunk, work)
    log(f"noise-only run {time.time() - begin:.0f} s with {processes} processes")
    failed = False
    for al in levels:
        t_min = np.concatenate([t for level, t in done if level == al])
        rejected = rejected_counts(t_min)
        n = construct.construct(A, 108 * al)["n"]
        log(f"AL {al:2d} N {n} at Es/N0 {SNR[al]:+.2f} dB, {len(t_min)} noise-only jobs "
            f"(seeds {noise_seed(al, 0):#x} to {noise_seed(al, chunks - 1):#x}), rejected at "
            + rejection_curve(rejected, len(t_min)))
        if al not in values:
            log(f"AL {al}: no threshold, no verdict")
            failed = True
            continue
        share = rejected[values[al]] / len(t_min)
        source = "given" if al in overrides else "default"
        log(f"FIGURE screen_noise_al{al} {share:.4f} ({rejected[values[al]]} of {len(t_min)} "
            f"at {source} T {values[al]})")
        if al in (8, 16) and share < 0.9:
            log(f"TARGET MISSED screen_noise_al{al}: {share:.4f} rejected, at least 0.90 required")
            failed = True
    return 1 if failed else 0


# Screen-on error rate on the realizations of make bler

BLER_PART = []


def bler_share(arguments):
    al, share, shares = arguments
    code = construct.construct(A, 108 * al)
    frames = BLER_PART[share::shares]
    ok = np.zeros(len(frames), dtype=bool)
    float_good = np.zeros(len(frames), dtype=bool)
    p = np.zeros(len(frames), dtype=np.int64)
    m = np.zeros(len(frames), dtype=np.int64)
    for index, (payload, llr) in enumerate(frames):
        ok[index], channel_llr = fixed_decode(payload, llr, al)
        p[index], m[index] = screen_pm(channel_llr, code)
        float_good[index] = float_ok(payload, llr, al)
    return ok, float_good, p, m


def screen_bler(levels, processes, count, overrides):
    values = chosen_thresholds(overrides)
    failed = False
    for al in levels:
        begin = time.time()

        def compute():
            global BLER_PART
            BLER_PART = perf.bler_frames(al, count)
            shares = processes * 4
            with multiprocessing.get_context("fork").Pool(processes) as pool:
                done = pool.map(bler_share, [(al, share, shares) for share in range(shares)])
            merged = {}
            for position, key in enumerate(("ok", "float_ok", "p", "m")):
                column = np.zeros(count, dtype=done[0][position].dtype)
                for share in range(shares):
                    column[share::shares] = done[share][position]
                merged[key] = column
            check_smallest(merged["p"], merged["m"], smallest_passing(merged["p"], merged["m"]))
            return merged

        path = os.path.join(CACHE, f"bler_al{al}_snr{SNR[al]:+.2f}_n{count}.npz")
        stored = cached(path, {"decode_tag": source_tag(DECODE_SOURCES),
                               "float_tag": source_tag(["float_scl.py", "bler.py"]),
                               "screen_tag": source_tag(["screen.py"])}, compute)
        ok = stored["ok"].astype(bool)
        t_min = smallest_passing(stored["p"], stored["m"])
        off = int((~ok).sum())
        floating = int((~stored["float_ok"].astype(bool)).sum())
        lost = rejected_counts(t_min[ok])
        curve = ", ".join(f"T {t}: {off + lost[t]}" for t in CURVE)
        log(f"AL {al} at Es/N0 {SNR[al]:+.2f} dB, {count} realizations of make bler: model L = 8 "
            f"screen off {off}, float {floating}, screen on at {curve} ({time.time() - begin:.0f} s)")
        if al not in values:
            log(f"AL {al}: no threshold, no verdict")
            failed = True
            continue
        on = off + int(lost[values[al]])
        ratio_off = f"{off / floating:.2f}" if floating else "undefined"
        ratio_on = f"{on / floating:.2f}" if floating else "undefined"
        source = "given" if al in overrides else "default"
        log(f"AL {al} at {source} T {values[al]}: screen on {on} ({int(lost[values[al]])} decoded "
            f"but rejected), ratio {ratio_on} against the float baseline, screen off {ratio_off}")
        log(f"FIGURE screen_bler_al{al}_model {on / count:.5f}")
        if on > perf.BLER_FACTOR * floating:
            log(f"TARGET MISSED screen_bler_al{al}: {on} block errors against "
                f"{perf.BLER_FACTOR} x {floating}")
            failed = True
    return 1 if failed else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", choices=("thresholds", "noise", "bler", "snr"))
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--levels", default=",".join(str(al) for al in LEVELS),
                        help="aggregation levels, comma-separated")
    parser.add_argument("--count", type=int,
                        help="noise-only jobs per level (noise), realizations per point "
                        "(bler, snr)")
    parser.add_argument("--point", action="append", default=[], metavar="AL:DB",
                        help="with snr: a level and the Es/N0 to measure the baseline at")
    parser.add_argument("--threshold", action="append", default=[], metavar="AL:T",
                        help="with noise and bler: this threshold in place of the default")
    parser.add_argument("--decodes-only", action="store_true",
                        help="with thresholds: the L = 8 decodes alone, kept in the cache")
    parser.add_argument("--cached-only", action="store_true",
                        help="with thresholds: the chunks in the cache alone (a partial "
                        "figure, never the rule's result)")
    args = parser.parse_args(argv)
    if not seeds_disjoint():
        parser.error("a seed of the targets falls in this script's range")
    levels = [int(text) for text in args.levels.split(",")]
    if any(al not in LEVELS for al in levels):
        parser.error("--levels: choose from 1, 2, 4, 8 and 16")
    if args.action == "snr":
        pairs = [(int(text.split(":")[0]), float(text.split(":")[1])) for text in args.point]
        if not pairs or any(al not in LEVELS for al, _ in pairs):
            parser.error("--point: give AL:DB")
        return search(pairs, args.count or 3000, args.processes)
    if args.action == "thresholds":
        return thresholds(levels, args.processes, args.decodes_only, args.cached_only)
    overrides = {int(text.split(":")[0]): int(text.split(":")[1]) for text in args.threshold}
    if any(al not in LEVELS or not 0 <= t <= THR_MAX for al, t in overrides.items()):
        parser.error("--threshold: give AL:T with T from 0 to 255")
    if args.action == "noise":
        return noise(levels, args.processes, args.count or NOISE_COUNT, overrides)
    if args.action == "bler":
        return screen_bler([al for al in levels if al in perf.DCI_POINTS.values()],
                           args.processes, args.count or perf.BLER_COUNT, overrides)
    return 1


if __name__ == "__main__":
    sys.exit(main())
