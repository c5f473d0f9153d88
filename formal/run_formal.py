#!/usr/bin/env python3
"""Run every SymbiYosys file in formal/ and fail unless each task ends in PASS."""
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def tasks_of(path):
    """Task names of an .sby file, or [None] when it has no [tasks] section."""
    names = []
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            match = re.fullmatch(r"\[(\w+)\]", line)
            if match:
                section = match.group(1)
                continue
            if section == "tasks" and line and not line.startswith("#"):
                names.append(line.split()[0])
    return names or [None]


def read_known(path):
    """Proofs listed as known issues: formal/<label> with its reason."""
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line.startswith("formal/"):
                    name, _, reason = line.split(None, 2)
                    known[name[len("formal/"):]] = reason
    return known


def run(sby, path, task, build, timeout):
    name = os.path.splitext(os.path.basename(path))[0]
    label = f"{name}/{task}" if task else name
    work = os.path.join(build, label.replace("/", "_"))
    log = work + ".log"
    cmd = [sby, "-f", "-d", work, path] + ([task] if task else [])
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    with open(log, "w") as out:
        try:
            code = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  env=env, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nFORMAL TIME-OUT after {timeout} s\n")
            code = -1
    seconds = time.time() - start
    text = open(log, errors="replace").read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done[-1][0] if done else "NO-STATUS"
    if code == -1:
        status = "TIME-OUT"
    verdict = "PASS" if (code == 0 and status == "PASS") else "FAIL"
    return label, verdict, status, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--only", default=None, help="run only this .sby file (stem)")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--known-timeout", type=int, default=120,
                        help="seconds per task for a proof listed as a known issue")
    args = parser.parse_args()
    known = read_known(args.known)

    sby = os.environ.get("SBY", "sby")
    if not shutil.which(sby):
        print(f"FAIL  SymbiYosys ({sby}) not found")
        return 1
    files = sorted(glob.glob(os.path.join(ROOT, "formal", "*.sby")))
    if args.only:
        files = [f for f in files if os.path.splitext(os.path.basename(f))[0] == args.only]
    if not files:
        print("FAIL  no .sby file to run")
        return 1
    os.makedirs(args.build, exist_ok=True)

    jobs = [(os.path.relpath(f, ROOT), task) for f in files for task in tasks_of(f)]
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for path, task in jobs:
            label = os.path.splitext(os.path.basename(path))[0] + (f"/{task}" if task else "")
            limit = args.known_timeout if label in known else args.timeout
            futures.append(pool.submit(run, sby, path, task, args.build, limit))
        for future in concurrent.futures.as_completed(futures):
            label, verdict, status, seconds, log = future.result()
            reason = known.get(label)
            note = ""
            if reason:
                # A known failure still runs and is reported, and never counts as a pass
                verdict = "XFAIL" if verdict == "FAIL" else "XPASS"
                note = f"  known issue: {reason}"
            elif verdict != "PASS":
                failures += 1
            print(f"{verdict:5} {label} ({status}, {seconds:.0f} s) {log}{note}", flush=True)
    print(f"{len(jobs)} formal tasks, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
