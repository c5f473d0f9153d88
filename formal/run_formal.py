#!/usr/bin/env python3
"""Run every SymbiYosys file in formal/ and fail unless each task ends in PASS."""
import argparse
import concurrent.futures
import glob
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
from run_tests import KnownError, list_lines, read_known, wait_usage  # noqa: E402

# Final status of a task -> kind of failure; anything else is an error
KIND_OF_STATUS = {"FAIL": "counterexample", "UNKNOWN": "undecided", "TIMEOUT": "undecided"}

# Log line of an engine, so not of the front end, starting to solve
ENGINE_START = re.compile(r"\] engine_\d+(\.\w+)?: starting process")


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


def label_of(path, task):
    name = os.path.splitext(os.path.basename(path))[0]
    return f"{name}/{task}" if task else name


def read_release_only():
    """{task label: reason} of formal/release_only.txt."""
    path = os.path.join(ROOT, "formal", "release_only.txt")
    listed = {}
    if not os.path.exists(path):
        return listed
    for number, line in list_lines(path):
        fields = line.split(None, 1)
        if len(fields) < 2:
            raise KnownError(f"formal/release_only.txt:{number}: no reason given")
        if fields[0] in listed:
            raise KnownError(f"formal/release_only.txt:{number}: {fields[0]} is listed twice")
        listed[fields[0]] = fields[1]
    return listed


def run(sby, path, task, build, timeout, budget):
    """Runs one task. With a budget, a task whose engines have solved that long
    without a result is stopped and counts as undecided. The wall-clock limit
    covers the whole task, front end included."""
    label = label_of(path, task)
    work = os.path.join(build, label.replace("/", "_"))
    log = work + ".log"
    cmd = [sby, "-f", "-d", work, path] + ([task] if task else [])
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    solving = stopped = None
    text = ""
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        with open(log, errors="replace") as reader:
            while True:
                # The CPU time counts the task with its engines
                try:
                    code, cpu = wait_usage(proc, 1)
                    break
                except subprocess.TimeoutExpired:
                    pass
                now = time.time()
                if solving is None:
                    text += reader.read()
                    solving = now if ENGINE_START.search(text) else None
                if budget and solving is not None and now - solving > budget:
                    stopped = f"UNDECIDED: no result after {budget} s of solving"
                elif now - start > timeout:
                    stopped = f"FORMAL TIME-OUT after {timeout} s"
                if stopped:
                    os.killpg(proc.pid, signal.SIGKILL)
                    _, cpu = wait_usage(proc, None)
                    out.write(f"\n{stopped}, stopped by the runner\n")
                    code = None
                    break
    seconds = time.time() - start
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", open(log, errors="replace").read())
    status = done[-1][0] if done else "NO-STATUS"
    if stopped:
        undecided = stopped.startswith("UNDECIDED")
        status, kind = ("UNDECIDED", "undecided") if undecided else ("TIME-OUT", "timeout")
    elif code == 0 and status == "PASS":
        kind = None
    elif code > 0 and status in KIND_OF_STATUS and int(done[-1][1]) == code:
        kind = KIND_OF_STATUS[status]
    else:
        kind = "error"
    return label, "FAIL" if kind else "PASS", kind, status, seconds, cpu, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=2400, help="seconds per task")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--only", default=None, help="run only this .sby file (stem)")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--known-timeout", type=int, default=120,
                        help="seconds of solving for a proof listed as undecided")
    parser.add_argument("--skip-release-only", action="store_true",
                        help="leave out the tasks listed in formal/release_only.txt")
    args = parser.parse_args()
    try:
        known = {name[len("formal/"):]: entry for (name, _), entry in read_known(args.known).items()
                 if name.startswith("formal/")}
    except KnownError as error:
        print(f"FAIL  {error}")
        return 1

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
    labels = {label_of(p, t) for p, t in jobs}
    failures = 0
    if not args.only:
        for label in sorted(set(known) - labels):
            print(f"FAIL  formal/{label} is listed in {os.path.relpath(args.known, ROOT)} "
                  f"but is no proof task")
            failures += 1
    try:
        release_only = read_release_only()
    except KnownError as error:
        print(f"FAIL  {error}")
        return 1
    for label in sorted(set(release_only) - labels):
        if not args.only:
            print(f"FAIL  formal/{label} is listed in formal/release_only.txt but is no proof task")
            failures += 1
    if args.skip_release_only:
        for path, task in jobs:
            if label_of(path, task) in release_only:
                print(f"NOT RUN {label_of(path, task)}  release only: "
                      f"{release_only[label_of(path, task)]}", flush=True)
        jobs = [(p, t) for p, t in jobs if label_of(p, t) not in release_only]

    # Longest first by the last run's times, so that the last task to start is a short one
    times_path = os.path.join(args.build, "times.json")
    try:
        times = json.load(open(times_path))
    except (OSError, ValueError):
        times = {}
    jobs.sort(key=lambda job: -times.get(label_of(*job), 0))
    total_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for path, task in jobs:
            label = label_of(path, task)
            # A proof listed as undecided gets a short solving budget
            budget = args.known_timeout if known.get(label, ("",))[0] == "undecided" else None
            futures.append(pool.submit(run, sby, path, task, args.build, args.timeout, budget))
        for future in concurrent.futures.as_completed(futures):
            label, verdict, kind, status, seconds, cpu, log = future.result()
            total_cpu += cpu
            entry = known.get(label)
            note = f"  ({kind})" if kind else ""
            if entry and verdict == "PASS":
                verdict = "XPASS"
                note = "  listed as a known issue but passed: take it off the list"
            elif entry and kind == entry[0]:
                verdict = "XFAIL"
                note = f"  known issue: {entry[1]}"
            elif entry:
                note = f"  ({kind}, but the known issue is {entry[0]})"
            if verdict in ("FAIL", "XPASS"):
                failures += 1
            times[label] = round(seconds)
            print(f"{verdict:5} {label} ({status}, {seconds:.0f} s, {cpu:.0f} s CPU) {log}{note}",
                  flush=True)
    with open(times_path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)
    left = f", {len(labels) - len(jobs)} left to the release run" if len(labels) > len(jobs) else ""
    print(f"{len(jobs)} formal tasks, {failures} failed{left}, {total_cpu:.0f} CPU seconds")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
