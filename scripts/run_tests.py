#!/usr/bin/env python3
"""Run the testbench suites of dv/ in the event simulator, in Verilator, or in both."""
import argparse
import fnmatch
import hashlib
import heapq
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN = os.path.join(ROOT, "dv", "known_issues.txt")
RELEASE_ONLY = os.path.join(ROOT, "dv", "release_only.txt")

# Folders whose files feed the generators of every suite
GEN_INPUTS = ("dv/model", "dv/tests", "dv/tb")

# Verilator always builds with line, branch and user coverage, so that make
# coverage reads the data of the run that make test made. The model code is
# compiled at -O1, not Verilator's default -Os, which took three times as long
# to compile and ran the tests no faster.
VERILATOR_FLAGS = ("--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "
                   "--x-assign unique --x-initial unique -O2 "
                   "--coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1")


class SuiteError(Exception):
    pass


def read_suite(path):
    suite = {"top": None, "dut": None, "gen": [], "tests": [], "test_dut": {}}
    tests_file = os.path.join(ROOT, path, "tests.txt")
    if not os.path.exists(tests_file):
        raise SuiteError(f"{path}: no tests.txt")
    with open(tests_file) as handle:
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
                # dut=MODULE after the name: this test's own random-start module
                if len(parts) > 1 and parts[1].startswith("dut="):
                    suite["test_dut"][parts[0]] = parts.pop(1)[len("dut="):]
                    if not suite["test_dut"][parts[0]]:
                        raise SuiteError(f"{path}/tests.txt:{number}: dut= names no module")
                suite["tests"].append((parts[0], parts[1:]))
            else:
                raise SuiteError(f"{path}/tests.txt:{number}: cannot parse '{line}'")
    if not suite["top"] or not suite["tests"]:
        raise SuiteError(f"{path}/tests.txt: needs a top line and at least one test")
    names = [name for name, _ in suite["tests"]]
    if len(set(names)) != len(names):
        raise SuiteError(f"{path}/tests.txt: a test name is used twice")
    return suite


# Kinds of failure that dv/known_issues.txt may name, and what each applies to
KINDS = {"check": "test", "undecided": "proof", "counterexample": "proof"}
DEFAULT_KIND = {"test": "check", "proof": "undecided"}


class KnownError(Exception):
    pass


def list_lines(path):
    """(line number, text) of the lines of a list file that are neither blank
    nor comments."""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if line and not line.startswith("#"):
                yield number, line


def read_known(path):
    """Listed tests and proofs as {(name, simulator or *): (kind, reason)}.
    A line without a kind takes the default kind of its target."""
    known = {}
    if not os.path.exists(path):
        return known
    where = os.path.relpath(path, ROOT)
    for number, line in list_lines(path):
        fields = line.split(None, 3)
        if len(fields) < 3:
            raise KnownError(f"{where}:{number}: expected a name, a simulator or *, "
                             f"a kind and a reason")
        name, sim = fields[0], fields[1]
        target = "proof" if name.startswith("formal/") else "test"
        if fields[2] in KINDS:
            if len(fields) < 4:
                raise KnownError(f"{where}:{number}: no reason given")
            kind, reason = fields[2], fields[3]
        else:
            kind, reason = DEFAULT_KIND[target], line.split(None, 2)[2]
        if KINDS[kind] != target:
            raise KnownError(f"{where}:{number}: kind '{kind}' is for a {KINDS[kind]}, "
                             f"not a {target}")
        if sim not in (("event", "verilator", "*") if target == "test" else ("*",)):
            raise KnownError(f"{where}:{number}: no simulator '{sim}' for a {target}")
        if (name, sim) in known:
            raise KnownError(f"{where}:{number}: {name} {sim} is listed twice")
        known[(name, sim)] = (kind, reason)
    return known


def read_release_only(path):
    """Lines of the list of tests that CI leaves to the release run, as
    [(suite/test pattern, simulator or *, reason, line number)]."""
    where = os.path.relpath(path, ROOT)
    if not os.path.exists(path):
        raise KnownError(f"{where} is missing")
    listed = []
    for number, line in list_lines(path):
        fields = line.split(None, 2)
        if len(fields) < 3:
            raise KnownError(f"{where}:{number}: expected <suite>/<test>, a simulator or * "
                             f"and a reason")
        name, sim, reason = fields
        if "/" not in name:
            raise KnownError(f"{where}:{number}: {name} is not <suite>/<test>")
        if sim not in ("event", "verilator", "*"):
            raise KnownError(f"{where}:{number}: no simulator '{sim}'")
        listed.append((name, sim, reason, number))
    return listed


def release_only_tests(listed, suites, sims):
    """{(suite name, simulator): {test: reason}} of the listed tests, and the
    lines that match no test of a suite of this run."""
    by_name = {s.name: s for s in suites}
    left_out, unused = {}, []
    for name, sim, reason, number in listed:
        suite_name, _, pattern = name.partition("/")
        if suite_name not in by_name:
            continue
        tests = [t for t, _ in by_name[suite_name].spec["tests"] if fnmatch.fnmatchcase(t, pattern)]
        if not tests:
            unused.append(f"line {number}: {name} matches no test of {suite_name}")
        for other in sims:
            if sim in (other, "*"):
                entry = left_out.setdefault((suite_name, other), {})
                for test in tests:
                    entry.setdefault(test, reason)
    return left_out, unused


def known_entry(known, label, sim):
    return known.get((label, sim)) or known.get((label, "*"))


def expand_filelist(path, found=None):
    """Source files named by a file list, with nested -f (from the root) and -F
    (from the list's own folder) lists. A file that is not there is an error."""
    found = [] if found is None else found
    full = os.path.join(ROOT, path)
    if not os.path.exists(full):
        raise SuiteError(f"file list {path} is missing")
    words = []
    with open(full) as handle:
        for line in handle:
            words += shlex.split(line.split("//")[0], comments=True)
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F", "-v", "-y", "-I") and index + 1 < len(words):
            name = words[index + 1]
            index += 2
            if word == "-F":
                name = os.path.relpath(os.path.join(os.path.dirname(full), name), ROOT)
            if word in ("-f", "-F"):
                expand_filelist(name, found)
            elif word == "-v":
                found.append(name)
            continue
        index += 1
        if word.startswith(("-", "+")):
            continue
        if not os.path.exists(os.path.join(ROOT, word)):
            raise SuiteError(f"{path}: {word} is missing")
        if word not in found:
            found.append(word)
    return found


def digest(paths, extra=""):
    """sha256 over the names and contents of the files and folders given."""
    files = []
    for path in paths:
        full = os.path.join(ROOT, path)
        if os.path.isdir(full):
            for folder, dirs, names in os.walk(full):
                dirs[:] = sorted(d for d in dirs if d != "__pycache__")
                files += [os.path.join(folder, n) for n in sorted(names) if not n.endswith(".pyc")]
        elif os.path.exists(full):
            files.append(full)
        else:
            raise SuiteError(f"{path} is missing")
    sha = hashlib.sha256(extra.encode())
    for full in files:
        sha.update(os.path.relpath(full, ROOT).encode() + b"\0")
        with open(full, "rb") as handle:
            sha.update(handle.read())
    return sha.hexdigest()


class Suite:
    def __init__(self, path, build_root, verilator):
        self.path = path.rstrip("/")
        self.name = os.path.basename(self.path)
        self.spec = read_suite(self.path)
        self.filelist = os.path.join(self.path, "tb.f")
        self.sources = expand_filelist(self.filelist)
        self.gen_dir = os.path.join(os.path.abspath(build_root), self.name)
        self.gen_digest = digest((self.path,) + GEN_INPUTS, "\n".join(self.spec["gen"]))
        self.build_cmd = (f"{verilator} {VERILATOR_FLAGS} -f {self.filelist} "
                          f"--top-module {self.spec['top']}")
        # Coverage data is current only for these sources, tests and build
        self.coverage_digest = digest(self.sources, self.gen_digest + self.build_cmd +
                                      repr(self.spec["tests"]))
        # Source size stands in for run time when no earlier run has been timed
        self.weight = sum(os.path.getsize(os.path.join(ROOT, f)) for f in self.sources)
        self.gen_cpu = 0.0

    def sim_dir(self, sim):
        return os.path.join(self.gen_dir, sim)


def wait_usage(proc, timeout):
    """Popen.wait that also gives the CPU seconds (user and system) of the
    process and of the children it waited for."""
    deadline = None if timeout is None else time.time() + timeout
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, usage.ru_utime + usage.ru_stime
        if deadline is not None and time.time() > deadline:
            raise subprocess.TimeoutExpired(proc.args, timeout)
        time.sleep(delay)
        delay = min(2 * delay, 0.2)


def run_timed(cmd, log, timeout, procs=None, cwd=ROOT):
    """Runs cmd into log. Returns (exit code, seconds, CPU seconds); a
    wall-clock time-out gives None."""
    start = time.time()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, shell=True, cwd=cwd, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        if procs is not None:
            procs.add(proc)
        try:
            code, cpu = wait_usage(proc, timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            _, cpu = wait_usage(proc, None)
            out.write("\nTIME-OUT: wall-clock limit of the runner\n")
            code = None
        finally:
            if procs is not None:
                procs.discard(proc)
    return code, time.time() - start, cpu


def run(cmd, log, timeout, procs=None, cwd=ROOT):
    """Runs cmd into log. Returns (exit code, seconds); a wall-clock time-out
    gives None."""
    code, seconds, _ = run_timed(cmd, log, timeout, procs, cwd)
    return code, seconds


# Messages of a failed check in Verilator, and of any other error it reports
VERILATOR_CHECK = r"%(Error|Fatal): .*Assertion failed"
VERILATOR_ERROR = r"^(\[\d+\] )?%(Error|Fatal)(?!: .*(Assertion failed|Verilog \$stop))"


def patterns(sim):
    """Failed-check and error messages of a simulator. Those of the event
    simulator come from the tool settings; without them only the testbench's
    own TEST FAILED counts as a failed check."""
    if sim == "verilator":
        return VERILATOR_CHECK, VERILATOR_ERROR
    return os.environ.get("CMR_SIM_CHECK") or None, os.environ.get("CMR_SIM_ERROR") or None


def verdict(code, log, sim="event"):
    """(PASS, None), (TIMEOUT, "timeout") or (FAIL, kind). A failure is of kind
    check only when the simulator stopped normally and reported a failed check."""
    if code is None:
        return "TIMEOUT", "timeout"
    try:
        text = open(log, errors="replace").read()
    except OSError:
        return "FAIL", "crash"
    if code == 0 and "TEST FAILED" not in text and "TEST PASSED" in text:
        return "PASS", None
    if code < 0 or code >= 128:
        return "FAIL", "crash"
    check, error = patterns(sim)
    if error and re.search(error, text, re.MULTILINE):
        return "FAIL", "error"
    if "TEST FAILED" in text or (check and re.search(check, text, re.MULTILINE)):
        return "FAIL", "check"
    return "FAIL", "crash"


def test_command(suite, sim, test, plusargs, run_template):
    seed = next((p.split("=", 1)[1] for p in plusargs if p.startswith("+seed=")), "1")
    extra = plusargs + [f"+build={suite.gen_dir}"]
    if sim == "verilator":
        coverage = os.path.join(suite.sim_dir(sim), f"{test}.dat")
        extra.append(f"+verilator+coverage+file+{coverage}")
        return (f"{os.path.join(suite.sim_dir(sim), 'obj', 'sim')} +verilator+seed+{seed} "
                f"+verilator+rand+reset+2 " + " ".join(shlex.quote(p) for p in extra))
    dut = suite.spec["test_dut"].get(test) or suite.spec["dut"] or suite.spec["top"]
    return run_template.format(filelist=suite.filelist, top=suite.spec["top"], dut=dut, seed=seed,
                               plusargs=" ".join(shlex.quote(p) for p in extra))


def prepare_gen(suite, timeout):
    """Runs the suite's generators unless their inputs are unchanged since the
    last run that completed. Returns an error text or None."""
    os.makedirs(suite.gen_dir, exist_ok=True)
    stamp = os.path.join(suite.gen_dir, "gen.stamp")
    if os.path.exists(stamp) and open(stamp).read().strip() == suite.gen_digest:
        return None
    if os.path.exists(stamp):
        os.remove(stamp)
    log = os.path.join(suite.gen_dir, "gen.log")
    suite.gen_cpu = 0.0
    for command in suite.spec["gen"]:
        command = command.replace("{build}", suite.gen_dir)
        code, _, cpu = run_timed(command, log, timeout)
        suite.gen_cpu += cpu
        if code != 0:
            return f"'{command}' exited {code}, see {log}"
    with open(stamp, "w") as handle:
        handle.write(suite.gen_digest + "\n")
    return None


class Scheduler:
    """A pool of worker threads that takes the ready task of highest priority.
    A task is (priority, order, function, list of tasks that wait for it)."""

    def __init__(self, workers):
        self.workers = workers
        self.lock = threading.Condition()
        self.ready = []
        self.pending = 0
        self.order = 0
        self.errors = 0

    def add(self, priority, function):
        with self.lock:
            self.order += 1
            heapq.heappush(self.ready, (priority, self.order, function))
            self.pending += 1
            self.lock.notify()

    def _worker(self):
        while True:
            with self.lock:
                while not self.ready and self.pending:
                    self.lock.wait()
                if not self.pending:
                    self.lock.notify_all()
                    return
                _, _, function = heapq.heappop(self.ready)
            try:
                function()
            except Exception:
                traceback.print_exc()
                with self.lock:
                    self.errors += 1
            finally:
                with self.lock:
                    self.pending -= 1
                    self.lock.notify_all()

    def run(self):
        threads = [threading.Thread(target=self._worker) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def leave_out(suites, sims, single, shared):
    """{(suite name, simulator): {test: reason}} of the tests that the
    --single-sim options keep out of a simulator. An option that names a suite
    or simulator that is not in the run is an error."""
    by_path = {s.path: s for s in suites}
    left_out = {}
    for option, specs in (("--single-sim", single), ("--single-sim-shared", shared)):
        for spec in specs:
            path, _, sim = spec.rpartition("=")
            path = path.rstrip("/")
            if path not in by_path:
                raise SuiteError(f"{option} {spec}: {path} is not a suite of this run")
            if sim not in sims:
                raise SuiteError(f"{option} {spec}: {sim} is not a simulator of this run")
            suite = by_path[path]
            tests = suite.spec["tests"]
            if option == "--single-sim-shared":
                others = {(t, tuple(p)) for s in suites if s is not suite
                          for t, p in s.spec["tests"]}
                tests = [(t, p) for t, p in tests if (t, tuple(p)) in others]
            for other in sims:
                if other != sim:
                    entry = left_out.setdefault((suite.name, other), {})
                    for test, _ in tests:
                        entry[test] = f"{option} {spec}"
    return left_out


def load_record(build_root, name):
    try:
        with open(os.path.join(build_root, name)) as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return {}


def load_times(build_root):
    return load_record(build_root, "times.json")


def dry_run(suites, sims, left_out, only, build_root):
    """Prints the tests that a run would take and leave out, per suite and
    simulator, with the CPU seconds that test_cpu.json and cpu.json of the
    build root hold for them. A step without a record is counted, never guessed."""
    test_cpu = load_record(build_root, "test_cpu.json")
    step_cpu = load_record(build_root, "cpu.json")
    total, unknown = 0.0, 0
    print(f"{'suite':10} {'step':10} {'run':>5} {'left':>5} {'CPU s':>8}  no record")
    for suite in suites:
        steps = [("gen", [None])]
        for sim in sims:
            skip = left_out.get((suite.name, sim), {})
            tests = [t for t, _ in suite.spec["tests"] if (not only or t == only) and t not in skip]
            if sim == "verilator" and tests:
                steps.append(("build", [None]))
            steps.append((sim, tests, len(suite.spec["tests"]) - len(tests)))
        for step in steps:
            name, tests = step[0], step[1]
            if name in ("gen", "build"):
                cpu = step_cpu.get(f"{suite.name}/{name}")
                missing = [] if cpu is not None else [name]
                cpu = cpu or 0.0
                left = ""
            else:
                found = [test_cpu.get(f"{suite.name}/{t}/{name}") for t in tests]
                missing = [t for t, c in zip(tests, found) if c is None]
                cpu = sum(c for c in found if c is not None)
                left = step[2]
            total += cpu
            unknown += len(missing)
            count = "" if name in ("gen", "build") else len(tests)
            print(f"{suite.name:10} {name:10} {count:>5} {left:>5} {cpu:8.0f}  "
                  + " ".join(missing))
    print(f"{total:.0f} CPU seconds recorded in {os.path.relpath(build_root, ROOT)}, "
          f"{unknown} steps or tests without a record")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=("event", "verilator"), action="append", required=True)
    parser.add_argument("--suite", action="append", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default=None, help="run only this test name")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--known", default=KNOWN)
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--single-sim", action="append", default=[], metavar="SUITE=SIM",
                        help="run the tests of SUITE in SIM only")
    parser.add_argument("--single-sim-shared", action="append", default=[], metavar="SUITE=SIM",
                        help="run the tests of SUITE that another suite of this run also holds, "
                             "with the same plusargs, in SIM only")
    parser.add_argument("--skip-release-only", action="store_true",
                        help="leave out the tests listed in dv/release_only.txt")
    parser.add_argument("--release-only", default=RELEASE_ONLY, metavar="FILE",
                        help="the list that --skip-release-only reads")
    parser.add_argument("--dry-run", action="store_true",
                        help="print what would run, with the CPU seconds of the last run "
                             "recorded in the build root, and run nothing")
    args = parser.parse_args()
    sims = list(dict.fromkeys(args.sim))

    run_template = os.environ.get("CMR_SIM_RUN")
    if "event" in sims and not run_template and not args.dry_run:
        print("FAIL  CMR_SIM_RUN is not set: the event simulator cannot run")
        return 1
    verilator = os.environ.get("VERILATOR", "verilator")
    try:
        known = read_known(args.known)
    except KnownError as error:
        print(f"FAIL  {error}")
        return 1
    build_root = os.path.abspath(args.build_root)
    times = load_times(build_root)
    build_jobs = 2 if args.jobs > 1 else 1
    # The suites share Verilator's runtime objects through the compiler cache
    make_flags = ""
    if shutil.which("ccache"):
        os.environ.setdefault("CCACHE_DIR", os.path.join(build_root, "ccache"))
        make_flags = " -MAKEFLAGS OBJCACHE=ccache"

    try:
        suites = [Suite(path, build_root, verilator) for path in args.suite]
    except SuiteError as error:
        print(f"FAIL  {error}")
        return 1
    if len({s.name for s in suites}) != len(suites):
        print("FAIL  two suites share a folder name")
        return 1
    try:
        left_out = leave_out(suites, sims, args.single_sim, args.single_sim_shared)
    except SuiteError as error:
        print(f"FAIL  {error}")
        return 1
    release_list = os.path.relpath(args.release_only, ROOT)
    released = {}
    if args.skip_release_only:
        try:
            listed = read_release_only(args.release_only)
        except KnownError as error:
            print(f"FAIL  {error}")
            return 1
        released, unused = release_only_tests(listed, suites, sims)
        if unused and not args.only:
            for problem in unused:
                print(f"FAIL  {release_list} {problem}")
            return 1
        for key, tests in released.items():
            entry = left_out.setdefault(key, {})
            for test in tests:
                entry.setdefault(test, f"release only, {release_list}")
    if args.dry_run:
        return dry_run(suites, sims, left_out, args.only, build_root)

    lock = threading.Lock()
    results = []
    new_times = dict(times)
    procs = set()
    scheduler = Scheduler(args.jobs)

    cpu_of = {}
    test_cpu = dict(load_record(build_root, "test_cpu.json"))

    def report(label, sim, result, kind, seconds, log, cpu=0.0):
        # Only the kind of failure that the list names is expected
        entry = known_entry(known, label, sim)
        note = f"  ({kind})" if kind else ""
        if entry:
            if result == "PASS":
                result = "XPASS"
                note = "  listed as a known issue but passed: take it off the list"
            elif result == "FAIL" and kind == entry[0]:
                result = "XFAIL"
                note = f"  known issue: {entry[1]}"
            else:
                note = f"  ({kind}, but the known issue is a failed {entry[0]})"
        with lock:
            results.append((label, sim, result))
            new_times[f"{label}/{sim}"] = round(seconds, 1)
            key = (label.split("/")[0], sim)
            cpu_of[key] = cpu_of.get(key, 0.0) + cpu
            test_cpu[f"{label}/{sim}"] = round(cpu, 1)
            print(f"{result:5} {label} [{sim}] ({seconds:.1f} s, {cpu:.1f} s CPU) {log}{note}",
                  flush=True)
        return result

    def estimate(suite, key):
        # A Verilator test without a record of its own is ranked by its event run
        # of this run, which has usually finished by the time its build is done
        if key in times:
            return times[key]
        if key.endswith("/verilator") and key[:-9] + "event" in new_times:
            return new_times[key[:-9] + "event"]
        return suite.weight / 1000.0

    def selected(suite, sim):
        skip = left_out.get((suite.name, sim), {})
        return [(t, p) for t, p in suite.spec["tests"]
                if (not args.only or t == args.only) and t not in skip]

    def add_tests(suite, sim, manifest):
        for test, plusargs in selected(suite, sim):
            label = f"{suite.name}/{test}"
            priority = (1, -estimate(suite, f"{label}/{sim}"))
            scheduler.add(priority, lambda t=test, p=plusargs, l=label:
                          run_test(suite, sim, t, p, l, manifest))

    def run_test(suite, sim, test, plusargs, label, manifest):
        log = os.path.join(suite.sim_dir(sim), f"{test}.log")
        coverage = os.path.join(suite.sim_dir(sim), f"{test}.dat")
        if os.path.exists(coverage):
            os.remove(coverage)
        cmd = test_command(suite, sim, test, plusargs, run_template)
        code, seconds, cpu = run_timed(cmd, log, args.timeout, procs)
        result = report(label, sim, *verdict(code, log, sim), seconds, log, cpu)
        if manifest is not None:
            with lock:
                manifest["tests"][test] = {"result": result,
                                           "coverage": os.path.exists(coverage)}
                write_manifest(suite, manifest)

    def write_manifest(suite, manifest):
        path = os.path.join(suite.sim_dir("verilator"), "manifest.json")
        with open(path + ".tmp", "w") as handle:
            json.dump(manifest, handle, indent=1, sort_keys=True)
        os.replace(path + ".tmp", path)

    def build(suite):
        sim_dir = suite.sim_dir("verilator")
        log = os.path.join(sim_dir, "build.log")
        cmd = (f"{suite.build_cmd} -j {build_jobs}{make_flags} "
               f"-Mdir {os.path.join(sim_dir, 'obj')} -o sim")
        code, seconds, cpu = run_timed(cmd, log, args.timeout, procs)
        with lock:
            new_times[f"{suite.name}/build"] = round(seconds, 1)
            cpu_of[(suite.name, "build")] = cpu
        if code != 0:
            for test, _ in selected(suite, "verilator"):
                report(f"{suite.name}/{test}", "verilator", "FAIL", "build", 0.0, log)
            with lock:
                print(f"FAIL  {suite.name}/build ({seconds:.0f} s), see {log}", flush=True)
                results.append((f"{suite.name}/build", "verilator", "FAIL"))
            return
        manifest = {"digest": suite.coverage_digest, "tests": {}}
        path = os.path.join(sim_dir, "manifest.json")
        if args.only and os.path.exists(path):
            old = json.load(open(path))
            if old.get("digest") == suite.coverage_digest:
                manifest = old
        write_manifest(suite, manifest)
        add_tests(suite, "verilator", manifest)

    def gen(suite):
        start = time.time()
        error = prepare_gen(suite, args.timeout)
        with lock:
            new_times[f"{suite.name}/gen"] = round(time.time() - start, 1)
            cpu_of[(suite.name, "gen")] = suite.gen_cpu
        if error:
            with lock:
                print(f"FAIL  {suite.name}/gen: {error}", flush=True)
                results.append((f"{suite.name}/gen", "*", "FAIL"))
            for sim in sims:
                for test, _ in selected(suite, sim):
                    report(f"{suite.name}/{test}", sim, "FAIL", "gen", 0.0,
                           os.path.join(suite.gen_dir, "gen.log"))
            return
        if "event" in sims and selected(suite, "event"):
            add_tests(suite, "event", None)
        if "verilator" in sims and selected(suite, "verilator"):
            scheduler.add((0, -estimate(suite, f"{suite.name}/build")), lambda: build(suite))

    for suite in suites:
        for sim in sims:
            os.makedirs(suite.sim_dir(sim), exist_ok=True)
        if "verilator" in sims:
            path = os.path.join(suite.sim_dir("verilator"), "manifest.json")
            if os.path.exists(path) and not args.only:
                os.remove(path)
        scheduler.add((0, -estimate(suite, f"{suite.name}/gen")), lambda s=suite: gen(s))
    try:
        scheduler.run()
    except KeyboardInterrupt:
        for proc in list(procs):
            os.killpg(proc.pid, signal.SIGKILL)
        raise

    with open(os.path.join(build_root, "times.json"), "w") as handle:
        json.dump(new_times, handle, indent=1, sort_keys=True)

    failed = passed = expected = unexpected = 0
    for sim in sims:
        ran = [r for r in results if r[1] == sim and not r[0].endswith(("/build", "/gen"))]
        bad = [r for r in ran if r[2] in ("FAIL", "TIMEOUT", "XPASS")]
        print(f"{len(ran)} tests in {sim}, {len(bad)} failed")
    for label, sim, result in results:
        if result == "PASS":
            passed += 1
        elif result == "XFAIL":
            expected += 1
        elif not label.endswith(("/build", "/gen")):
            failed += 1
            unexpected += result == "XPASS"
    steps = [r for r in results if r[0].endswith(("/build", "/gen"))]
    missing = (sum(len(selected(s, sim)) for s in suites for sim in sims)
               - (passed + failed + expected))
    if missing or scheduler.errors:
        print(f"FAIL  {missing} tests have no result, {scheduler.errors} runner errors")
        failed += missing
    # A listed test that no suite of this run holds is a stale line
    if not args.only:
        names = {s.name: {t for t, _ in s.spec["tests"]} for s in suites}
        for name, sim in known:
            suite, _, test = name.partition("/")
            if suite in names and test not in names[suite]:
                print(f"FAIL  {name} is listed in {os.path.relpath(args.known, ROOT)} "
                      f"but is not a test of {suite}")
                failed += 1
    # CPU seconds of each step, for the budget of make ci
    steps_cpu = ", ".join(f"{name} {step} {cpu:.0f}" for (name, step), cpu in sorted(cpu_of.items()))
    print(f"CPU seconds: {steps_cpu}; {sum(cpu_of.values()):.0f} in all")
    with open(os.path.join(build_root, "cpu.json"), "w") as handle:
        json.dump({f"{name}/{step}": round(cpu, 1) for (name, step), cpu in cpu_of.items()},
                  handle, indent=1, sort_keys=True)
    with open(os.path.join(build_root, "test_cpu.json"), "w") as handle:
        json.dump(test_cpu, handle, indent=1, sort_keys=True)
    for (name, sim), tests in sorted(left_out.items()):
        reasons = {}
        for reason in tests.values():
            reasons[reason] = reasons.get(reason, 0) + 1
        for reason, count in reasons.items():
            print(f"not run in {sim}: {count} tests of {name} ({reason})")
    if expected:
        print(f"{expected} known issues failed as listed in {os.path.relpath(args.known, ROOT)}")
    if unexpected:
        print(f"{unexpected} listed tests passed, which fails the run until they leave the list")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or steps or scheduler.errors or passed + expected == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
