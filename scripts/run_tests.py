#!/usr/bin/env python3
"""Run the testbench suites of dv/ in one simulator and summarize the results.

A suite is a folder with tb.f and tests.txt (see doc/verification.rst). The
event simulator's command comes from the environment (CMR_SIM_RUN, set by the
tool include), Verilator is called directly.
"""
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_suite(path):
    suite = {"top": None, "dut": None, "gen": [], "tests": []}
    with open(os.path.join(path, "tests.txt")) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            word, _, rest = line.partition(" ")
            if word in ("top", "dut"):
                suite[word] = rest.strip()
            elif word == "gen":
                suite["gen"].append(rest.strip())
            elif word == "test":
                parts = shlex.split(rest)
                suite["tests"].append((parts[0], parts[1:]))
            else:
                sys.exit(f"{path}/tests.txt:{number}: cannot parse '{line}'")
    if not suite["top"] or not suite["tests"]:
        sys.exit(f"{path}/tests.txt: needs a top line and at least one test")
    return suite


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, sim, reason = line.split(None, 2)
                    known[(name, sim)] = reason
    return known


def run(cmd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        try:
            proc = subprocess.run(cmd, shell=True, cwd=ROOT, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write("\nTEST FAILED: wall-clock time-out of the runner\n")
            code = -1
    return code, time.time() - start


def verdict(code, log):
    text = open(log, errors="replace").read()
    if "TEST FAILED" in text:
        return "FAIL"
    if code != 0:
        return "FAIL"
    if "TEST PASSED" not in text:
        return "FAIL"
    return "PASS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=("event", "verilator"), required=True)
    parser.add_argument("--suite", action="append", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default=None, help="run only this test name")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "tests"))
    args = parser.parse_args()

    run_template = os.environ.get("CMR_SIM_RUN")
    if args.sim == "event" and not run_template:
        sys.exit("CMR_SIM_RUN is not set: the event simulator cannot run")
    verilator = os.environ.get("VERILATOR", "verilator")
    known = read_known(args.known)

    jobs = []
    for suite_dir in args.suite:
        suite = read_suite(os.path.join(ROOT, suite_dir))
        name = os.path.basename(suite_dir.rstrip("/"))
        gen_dir = os.path.join(os.path.abspath(args.build_root), name)
        sim_dir = os.path.join(gen_dir, args.sim)
        os.makedirs(sim_dir, exist_ok=True)
        for command in suite["gen"]:
            command = command.replace("{build}", gen_dir)
            code, _ = run(command, os.path.join(sim_dir, "gen.log"), args.timeout)
            if code != 0:
                print(f"FAIL  {name}/gen: '{command}' exited {code}, see {sim_dir}/gen.log")
                return 1
        filelist = os.path.join(suite_dir, "tb.f")
        if args.sim == "verilator":
            obj = os.path.join(sim_dir, "obj")
            cmd = (f"{verilator} --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "
                   f"--x-assign unique --x-initial unique -O2 -j {args.jobs} "
                   f"-f {filelist} --top-module {suite['top']} -Mdir {obj} -o sim")
            code, seconds = run(cmd, os.path.join(sim_dir, "build.log"), args.timeout)
            if code != 0:
                print(f"FAIL  {name}/build ({seconds:.0f} s), see {sim_dir}/build.log")
                return 1
        for test, plusargs in suite["tests"]:
            if args.only and test != args.only:
                continue
            seed = next((p.split("=", 1)[1] for p in plusargs if p.startswith("+seed=")), "1")
            extra = " ".join(shlex.quote(p) for p in plusargs + [f"+build={gen_dir}"])
            if args.sim == "verilator":
                cmd = (f"{os.path.join(sim_dir, 'obj', 'sim')} +verilator+seed+{seed} "
                       f"+verilator+rand+reset+2 {extra}")
            else:
                cmd = run_template.format(filelist=filelist, top=suite["top"],
                                          dut=suite["dut"] or suite["top"], seed=seed,
                                          plusargs=extra)
            jobs.append((f"{name}/{test}", cmd, os.path.join(sim_dir, f"{test}.log")))

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, cmd, log, args.timeout): (label, log)
                   for label, cmd, log in jobs}
        for future in concurrent.futures.as_completed(futures):
            label, log = futures[future]
            code, seconds = future.result()
            result = verdict(code, log)
            reason = known.get((label, args.sim)) or known.get((label, "*"))
            if result == "FAIL" and reason:
                result = "XFAIL"
            elif result == "PASS" and reason:
                result = "XPASS"
            if result == "FAIL":
                failures += 1
            note = f"  known issue: {reason}" if reason else ""
            print(f"{result:5} {label} [{args.sim}] ({seconds:.1f} s) {log}{note}", flush=True)
    print(f"{len(jobs)} tests in {args.sim}, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
