#!/usr/bin/env python3
"""Error-rate run: every realization through the instance, then the verdict against the float baseline."""
import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
# Each part: its suite, the script that judges its records and the points
SUITES = {"dci": ("dv/bler/bler_full", ["dv/model/perf.py", "bler-check"], "al8,al16"),
          "pbch": ("dv/bler/bler_pbch", ["dv/model/perf.py", "bler-check"], "pbch,pbch_known"),
          "dci16": ("dv/bler/bler_l16", ["dv/bler/bler_l16/bler_l16.py", "check"], "al8_l16,al16_l16"),
          "uci": ("dv/bler/bler_uci", ["dv/bler/bler_uci/bler_uci.py", "check"],
                  "uci_a12_e600,uci_a19_e120,uci_a40_e96")}
COUNT = 5000
BATCHES = 10


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", choices=("event", "verilator"), default="event")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=7200)
    parser.add_argument("--only", choices=sorted(SUITES), action="append",
                        help="run the DCI points at L = 8, the PBCH points, the DCI points "
                        "at L = 16 or the UCI points of the base-station build alone")
    parser.add_argument("--check-only", action="store_true",
                        help="judge the records of an earlier run")
    args = parser.parse_args()
    python = os.environ.get("PYTHON", sys.executable)

    failed = 0
    for name in args.only or sorted(SUITES):
        suite, judge, points = SUITES[name]
        simulated = 0
        if not args.check_only:
            simulated = subprocess.call([python, "scripts/run_tests.py", "--sim", args.sim,
                                         "--suite", suite, "--jobs", str(args.jobs),
                                         "--timeout", str(args.timeout)], cwd=ROOT)
        out = os.path.join(ROOT, "build", "tests", os.path.basename(suite))
        judged = subprocess.call([python] + judge + [
            "--out", out, "--count", str(COUNT), "--batches", str(BATCHES),
            "--points", points, "--processes", str(args.jobs)], cwd=ROOT)
        if simulated:
            print(f"error-rate run of {suite} failed: a batch did not pass against the "
                  "fixed-point model")
        failed |= simulated or judged
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
