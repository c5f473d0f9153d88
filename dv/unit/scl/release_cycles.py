#!/usr/bin/env python3
"""Measure the core cycle count of every job of release 1.1's SCL unit tests.

Usage: release_cycles.py [--commit COMMIT] [--sim event|verilator ...] [--jobs N] [--out FILE]

The script exports the commit into a scratch folder, runs that commit's own
dv/unit/scl suite there in each simulator given, and writes one row per job
of every test with the cycle count of the core's report. Both simulators must
give the same count. Each row carries a digest of the job's inputs (the case
lines up to the expected report), so that a later suite can tell that it runs
the same job.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SUITE = "dv/unit/scl"
COMMIT = "fdce4f8"
OUT = ROOT / SUITE / "release_1_1_cycles.txt"
CYCLES_LINE = re.compile(
    r"^CYCLES test=(\S+) case=(\d+) N=(\d+) K=(\d+) L=(\d+) et=(\d+) pbch=(\d+) "
    r"early=(\d+) aborted=(\d+) cycles=(\d+)$")


def job_digests(path):
    """Digest of each case's inputs, in file order."""
    digests = []
    lines = None
    for line in path.read_text().splitlines():
        if line.startswith("case "):
            lines = [line]
        elif line.startswith("exp "):
            if lines is None:
                sys.exit(f"release_cycles.py: {path}: 'exp' outside a case")
            digests.append(job_digest(lines))
            lines = None
        elif lines is not None:
            lines.append(line)
    return digests


def job_digest(lines):
    return hashlib.sha1("\n".join(lines).encode()).hexdigest()[:16]


def suite_tests(folder):
    """(test name, case file name) in the order of tests.txt."""
    tests = []
    for line in (folder / SUITE / "tests.txt").read_text().splitlines():
        words = line.split()
        if words and words[0] == "test":
            case = [w.split("=", 1)[1] for w in words[2:] if w.startswith("+test=")]
            if len(case) != 1:
                sys.exit(f"release_cycles.py: no +test in '{line}'")
            tests.append((words[1], case[0]))
    return tests


def run_suite(folder, sim, jobs):
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    command = ["make", "--no-print-directory", f"test-{sim}", f"SUITES={SUITE}", f"JOBS={jobs}",
               f"PYTHON={sys.executable}"]
    result = subprocess.run(command, cwd=folder, env=env, capture_output=True, text=True)
    sys.stdout.write(result.stdout[-2000:])
    if result.returncode != 0:
        sys.stderr.write(result.stderr[-4000:])
        sys.exit(f"release_cycles.py: the {sim} run of {SUITE} failed at the release")


def measure(folder, sim, tests):
    """{(test, case index): fields of its CYCLES line}."""
    rows = {}
    for test, case_file in tests:
        log = folder / "build" / "tests" / "scl" / sim / f"{test}.log"
        if not log.is_file():
            sys.exit(f"release_cycles.py: no log {log}")
        text = log.read_text()
        if "TEST PASSED" not in text:
            sys.exit(f"release_cycles.py: {log} did not pass")
        for line in text.splitlines():
            match = CYCLES_LINE.match(line.strip())
            if not match:
                continue
            if match.group(1) != case_file:
                sys.exit(f"release_cycles.py: {log}: cases of {match.group(1)}")
            rows[(test, int(match.group(2)))] = match.groups()[2:]
    return rows


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("--commit", default=COMMIT)
    parser.add_argument("--sim", action="append", choices=["event", "verilator"])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", type=Path, default=OUT)
    args = parser.parse_args(argv)
    sims = args.sim or ["event", "verilator"]

    with tempfile.TemporaryDirectory(prefix="release-cycles-") as scratch:
        folder = Path(scratch)
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", args.commit],
                                 check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(folder)], input=archive, check=True)
        tests = suite_tests(folder)
        measured = {}
        for sim in sims:
            run_suite(folder, sim, args.jobs)
            measured[sim] = measure(folder, sim, tests)
        digests = {}
        for _, case_file in tests:
            path = folder / "build" / "tests" / "scl" / f"scl_{case_file}.txt"
            digests[case_file] = job_digests(path)

    first = measured[sims[0]]
    for sim in sims[1:]:
        if measured[sim] != first:
            diff = sorted(k for k in set(first) | set(measured[sim])
                          if first.get(k) != measured[sim].get(k))
            sys.exit(f"release_cycles.py: {sims[0]} and {sim} differ at {diff[:5]}")

    lines = [
        "# Core cycle count of every job of release 1.1's SCL core unit tests "
        f"(commit {args.commit}),",
        f"# measured by {SUITE}/release_cycles.py in the simulators: {', '.join(sims)}.",
        "# Generated file: run that script to make it again, never edit it by hand.",
        "# The jobs that the abort_tail test runs again, aborted near their end, print no count",
        "# at the release and are not listed.",
        "# test case_file case N K L et pbch early aborted cycles job_digest",
    ]
    for test, case_file in tests:
        indices = sorted(index for (name, index) in first if name == test)
        if indices != list(range(len(digests[case_file]))):
            sys.exit(f"release_cycles.py: {test}: counts of cases {indices}, "
                     f"{len(digests[case_file])} cases in the file")
        for index in indices:
            n, k, list_size, et_en, pbch, early, aborted, cycles = first[(test, index)]
            lines.append(f"{test} {case_file} {index} {n} {k} {list_size} {et_en} {pbch} {early} "
                         f"{aborted} {cycles} {digests[case_file][index]}")
    args.out.write_text("\n".join(lines) + "\n")
    print(f"release_cycles.py: {len(lines) - 6} jobs written to {args.out}")


if __name__ == "__main__":
    main(sys.argv[1:])
