#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their unit's tests.

draw: picks lines with shuf (fixed random source) across the units' RTL, half in
control logic and half in datapath, applies the first operator of the fixed list
that fits, and appends the rows to dv/mutants/mutants.tsv. Existing rows are never
redrawn. With --spread the draw goes round the units in turn, so that every unit
with a candidate line gets rows, and --uci-build keeps only lines that the
base-station build elaborates. run: applies each selected row to a copy of the
tree and runs the tests of the row's suite in the event simulator, those that
execute the drawn line in the last coverage run first, until one fails. A
mutant is killed when a test fails. A copy that does not build and a wall-clock
time-out are reported as such, never as killed. Tests listed as known issues
fail on the design too, so they are not run on a mutant. A row's test listed in
dv/mutants/killers.tsv runs before all others. With --ci, a waived row is
applied and linted but its tests are left to the run without --ci, a row
with an equivalence proof and no listed test is applied and linted and its
proof and tests are left to that run (LEFT), and no other row's copy is
linted in Verilator, because the event simulator compiles it for its first
test. The run prints how many rows were killed,
proved equivalent, waived and left surviving, and fails on any row that is not
killed, proved or waived, and on more than two waived rows.
"""
import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading

import run_tests

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
KILLERS = os.path.join(ROOT, "dv", "mutants", "killers.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "suite"]

# Most rows of the whole table that may end waived
MAX_WAIVED = 2

# Unit folder under rtl/ -> suite that tests it
UNITS = {
    "regs": "dv/unit/regs",
    "sched": "dv/unit/sched",
    "softbit": "dv/unit/softbit",
    "rate": "dv/unit/rate",
    "code": "dv/unit/code",
    "scl": "dv/unit/scl",
    "result": "dv/unit/result",
    "top": "dv/top_bs",
}
SUITE_OF_FILE = {
    "cmr_path_sorter": "dv/unit/sorter",
    "cmr_crc_tracker": "dv/unit/tracker",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("gt-to-ge", r"(?<![-=<>])>(?![=>])", ">="),
    ("ge-to-gt", r"(?<![<>])>=", ">"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:])-(?![-:>])", "+"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
    ("xor-to-or", r"(?<![~])\^(?![~])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|start|done|busy|state|pending|abort|strobe|accept|"
    r"count|last|first|full|empty|enable|en|free|release|stall|idle)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"assert|assume|cover|property|endproperty|\$|end\b|begin\b|logic|wire|bit|int\b|"
                  r"\w+_t\s*\[|\w+_t\s+\w+;|genvar|function|for\s*\(|if\s*\(\s*!\s*i_rst_n)|\|->|\|=>|disable iff|\$\w+\(")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            header = handle.readline().rstrip("\n").split("\t")
            if header != COLUMNS:
                sys.exit(f"{TABLE}: unexpected header")
            for line in handle:
                if line.strip():
                    rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def in_assertions(lines, index):
    # Lines inside the `ifndef SYNTHESIS block at the end of a module hold assertions only
    depth = 0
    for text in lines[:index]:
        if text.strip().startswith("`ifndef SYNTHESIS"):
            depth += 1
        elif text.strip().startswith("`endif") and depth:
            depth -= 1
    return depth > 0


def phone_only(lines):
    """Indexes of the lines that only the phone build elaborates: the branches of
    a generate if on UCI_EN that its base-station value does not take."""
    marked = set()
    depth = 0
    stack = []  # [depth inside the block, whether the current branch is built]
    for index, text in enumerate(lines):
        code = text.split("//")[0]
        opened = re.match(r"^\s*if\s*\(\s*(!?)\s*UCI_EN\s*\)\s*begin\b", code)
        branch = re.match(r"^\s*end\s+else\b.*\bbegin\b", code)
        if branch and stack and depth == stack[-1][0]:
            # The else arms of if (UCI_EN) are the phone build's, and the other
            # way round for if (!UCI_EN)
            stack[-1][1] = stack[-1][2]
        if stack and not stack[-1][1]:
            marked.add(index)
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if opened:
            built = opened.group(1) != "!"
            stack.append([depth, built, not built])
        while stack and depth < stack[-1][0]:
            stack.pop()
    return marked


def candidates(units, uci_build=False):
    found = []
    for unit in units:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            lines = open(path).read().split("\n")
            skipped = phone_only(lines) if uci_build else set()
            for number, text in enumerate(lines, 1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.search(code) or in_assertions(lines, number - 1):
                    continue
                if number - 1 in skipped:
                    continue
                if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                found.append((unit, kind, os.path.relpath(path, ROOT), number, text))
    return found


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new + sep + comment
    return None, None


def shuffle(items, seed):
    # shuf with a fixed random source keeps the draw repeatable
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def suite_for(path, unit):
    base = os.path.basename(path).split(".")[0]
    for prefix, suite in SUITE_OF_FILE.items():
        if base.startswith(prefix):
            return suite
    return UNITS[unit]


def changed_lines(revision):
    """{file: set of line numbers} that differ from the given revision."""
    out = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for line in out.split("\n"):
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def spread(pool, count, seed):
    """Round the units in turn, one line each, alternating control and data
    lines so that the kinds stay about even. A unit short of one kind gives the
    other."""
    units = sorted({c[0] for c in pool})
    queues = {(u, k): shuffle([c for c in pool if c[0] == u and c[1] == k], seed)
              for u in units for k in ("control", "data")}
    picked = []
    turn = 0
    while len(picked) < count and any(queues.values()):
        for position, unit in enumerate(units):
            if len(picked) == count:
                break
            first = "control" if (position + turn) % 2 == 0 else "data"
            second = "data" if first == "control" else "control"
            for kind in (first, second):
                if queues[(unit, kind)]:
                    picked.append(queues[(unit, kind)].pop(0))
                    break
        turn += 1
    return picked


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(list(UNITS), args.uci_build) if (c[2], str(c[3])) not in taken]
    if args.changed_since:
        changed = changed_lines(args.changed_since)
        pool = [c for c in pool if c[3] in changed.get(c[2], ())]
    if args.spread:
        picked = spread(pool, args.count, args.seed)
    else:
        want = {"control": args.count // 2, "data": args.count - args.count // 2}
        picked = []
        for kind in ("control", "data"):
            for line in shuffle([c for c in pool if c[1] == kind], args.seed):
                if want[kind] == 0:
                    break
                picked.append(line)
                want[kind] -= 1
    added = []
    for unit, line_kind, path, number, text in picked:
        operator, new = mutate(text)
        added.append({"id": 0, "unit": unit, "kind": line_kind, "file": path, "line": number,
                      "operator": operator, "old": text.strip(), "new": new.strip(),
                      "suite": suite_for(path, unit)})
    units = sorted({c[0] for c in pool})
    print("units with candidate lines: " + (" ".join(units) or "none"))
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for row in added:
        row["id"] = next_id
        next_id += 1
    write_table(rows + added)
    print(f"added {len(added)} rows to {os.path.relpath(TABLE, ROOT)}")


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    waived[ident] = reason
    return waived


def read_killers():
    """{row id: test} of dv/mutants/killers.tsv."""
    killers = {}
    if os.path.exists(KILLERS):
        with open(KILLERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, test = line.split()[:2]
                    killers[ident] = test
    return killers


def write_killers(killers):
    with open(KILLERS, "w") as handle:
        handle.write("# The test that killed each row in a run of the table, which runs first on\n"
                     "# that row: <id>\t<test>. scripts/mutants.py run --record-killers adds the\n"
                     "# kills of its run.\n")
        for ident in sorted(killers, key=int):
            handle.write(f"{ident}\t{killers[ident]}\n")


def coverage_reach(suite, path):
    """Per test of the suite, {line: hits} of the file from the coverage data
    of the last Verilator run, or None when that data is missing or stale. A
    test without data, as one that make test leaves to the release run, is
    left out."""
    manifest = os.path.join(suite.sim_dir("verilator"), "manifest.json")
    try:
        with open(manifest) as handle:
            if json.load(handle).get("digest") != suite.coverage_digest:
                return None
    except (OSError, ValueError):
        return None
    reach = {}
    for test, _ in suite.spec["tests"]:
        hits = {}
        try:
            handle = open(os.path.join(suite.sim_dir("verilator"), f"{test}.dat"), errors="replace")
        except OSError:
            continue
        with handle:
            for line in handle:
                match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                if fields.get("f") != path:
                    continue
                count = int(match.group(2))
                numbers = [int(fields.get("l", 0))]
                if fields.get("t") == "line":
                    numbers = []
                    for part in fields.get("S", "").split(","):
                        first, _, last = part.partition("-")
                        if first.isdigit():
                            numbers += range(int(first), int(last or first) + 1)
                for number in numbers:
                    hits[number] = hits.get(number, 0) + count
        reach[test] = hits
    return reach or None


class Mutant:
    def __init__(self, row, suite):
        self.row = row
        self.suite = suite
        self.work = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
        self.result = None
        self.note = ""
        self.tests = []
        self.waiting = 0
        self.timeouts = []
        self.procs = set()
        self.line = None

    def prepare(self, lint=True):
        """Applies the row to a copy of the tree and, with lint, checks that the
        copy builds in Verilator."""
        row = self.row
        shutil.rmtree(self.work, ignore_errors=True)
        os.makedirs(self.work)
        for folder in ("rtl", "dv"):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(self.work, folder),
                            ignore=shutil.ignore_patterns("__pycache__"))
        path = os.path.join(self.work, row["file"])
        lines = open(path).read().split("\n")
        # The line may have moved since the draw: take the matching line nearest to it
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "LINE-GONE"
        # A text that occurs more than once is taken only at the row's own line,
        # because the nearest copy can be another statement once lines have moved
        if len(matches) > 1 and int(row["line"]) - 1 not in matches:
            return "LINE-AMBIGUOUS"
        index = min(matches, key=lambda i: abs(i - (int(row["line"]) - 1)))
        self.line = index + 1
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        open(path, "w").write("\n".join(lines))
        if not lint:
            return None
        with open(os.path.join(self.work, "build.log"), "w") as out:
            check = subprocess.run([os.environ.get("VERILATOR", "verilator"), "--lint-only",
                                    "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f",
                                    os.path.join(row["suite"], "tb.f"), "--top-module",
                                    self.suite.spec["top"]],
                                   cwd=self.work, stdout=out, stderr=subprocess.STDOUT)
        return "NO-BUILD" if check.returncode != 0 else None

    def order(self, times, reach, known, killer=None):
        """The listed killing test comes first, then the tests that execute the
        mutated line, the shortest first. A test listed as a known issue fails
        on the design too, so it is left out."""
        hits = None
        if reach is not None and any(self.line in r for r in reach.values()):
            hits = {t: r.get(self.line, 0) for t, r in reach.items()}
        position = {t: i for i, (t, _) in enumerate(self.suite.spec["tests"])}

        def key(test):
            rank = 1 if hits is None or test[0] not in hits else (0 if hits[test[0]] else 2)
            if test[0] == killer:
                rank = -1
            seconds = times.get(f"{self.suite.name}/{test[0]}/event", 1e9)
            return (rank, seconds, position[test[0]])
        tests = [t for t in self.suite.spec["tests"]
                 if not run_tests.known_entry(known, f"{self.suite.name}/{t[0]}", "event")]
        self.tests = sorted(tests, key=key)


def build_error(log):
    """A failing run that reports a simulator error before the testbench printed
    anything is a build error, not a kill."""
    return "TEST " not in open(log, errors="replace").read()


def run(args):
    rows = [r for r in read_table() if args.all or r["unit"] in args.unit or
            any(r["suite"].endswith("/" + u) for u in args.unit) or r["id"] in args.id]
    missing = sorted(set(args.id) - {r["id"] for r in rows}, key=int)
    if missing:
        print("no such row: " + " ".join(missing))
        return 1
    waived = read_waivers()
    killers = read_killers()
    try:
        known = run_tests.read_known(run_tests.KNOWN)
    except run_tests.KnownError as error:
        print(error)
        return 1
    template = os.environ.get("CMR_SIM_RUN")
    if not template or not os.environ.get("CMR_SIM_ERROR"):
        print("CMR_SIM_RUN or CMR_SIM_ERROR is not set: the event simulator cannot run")
        return 1
    build_root = os.path.abspath(args.build_root)
    times = run_tests.load_times(build_root)
    lock = threading.Lock()
    scheduler = run_tests.Scheduler(args.jobs)

    # Vectors of each suite, made once and shared by its mutants
    suites, gen_errors = {}, {}
    for path in sorted({r["suite"] for r in rows}):
        try:
            suites[path] = run_tests.Suite(path, build_root, os.environ.get("VERILATOR", "verilator"))
        except run_tests.SuiteError as error:
            gen_errors[path] = str(error)
            continue
        error = run_tests.prepare_gen(suites[path], args.timeout)
        if error:
            gen_errors[path] = error
    mutants = [Mutant(r, suites.get(r["suite"])) for r in rows]

    def decide(mutant, result, note=""):
        with lock:
            if mutant.result is not None:
                return
            mutant.result, mutant.note = result, note
            for proc in list(mutant.procs):
                try:
                    os.killpg(proc.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            row = mutant.row
            print(f"{result:10} m{row['id']} {row['file']}:{row['line']} {row['operator']} "
                  f"[{row['suite']}] {note}", flush=True)

    def run_test(mutant, test, plusargs):
        if mutant.result is not None:
            return
        suite = mutant.suite
        log = os.path.join(mutant.work, f"{test}.log")
        cmd = run_tests.test_command(suite, "event", test, plusargs, template)
        code, _ = run_tests.run(cmd, log, args.timeout, mutant.procs, cwd=mutant.work)
        if mutant.result is not None:
            return
        result, kind = run_tests.verdict(code, log, "event")
        if result == "FAIL":
            if kind == "error" and build_error(log):
                decide(mutant, "NO-BUILD", f"see {os.path.relpath(log, ROOT)}")
            else:
                decide(mutant, "KILLED", f"by {test}")
                with lock:
                    kills[mutant.row["id"]] = test
            return
        with lock:
            if result == "TIMEOUT":
                mutant.timeouts.append(test)
            mutant.waiting -= 1
            last = mutant.waiting == 0
        if last:
            finish(mutant)

    def proof_of(mutant):
        path = os.path.join(ROOT, "dv", "mutants", "eqy", f"m{mutant.row['id']}", "run.sh")
        return path if os.path.exists(path) else None

    def prove(mutant):
        """Runs the row's equivalence proof. Returns True when it passes."""
        with open(os.path.join(mutant.work, "proof.log"), "w") as out:
            code = subprocess.run(["sh", proof_of(mutant)], cwd=ROOT, stdout=out,
                                  stderr=subprocess.STDOUT).returncode
        return code == 0

    def finish(mutant):
        row = mutant.row
        if mutant.timeouts:
            decide(mutant, "TIME-OUT", "wall-clock limit in " + " ".join(mutant.timeouts))
            return
        result, note = "SURVIVED", ""
        proof = proof_of(mutant)
        if proof:
            # A survivor with an equivalence proof passes only when the proof passes now
            passed = prove(mutant)
            result = "EQUIVALENT" if passed else "SURVIVED"
            note = f"proof {os.path.relpath(proof, ROOT)}" + ("" if passed else " failed")
        if result == "SURVIVED" and row["id"] in waived:
            result, note = "WAIVED", waived[row["id"]]
        decide(mutant, result, note)

    def prepare(mutant):
        if mutant.row["suite"] in gen_errors:
            decide(mutant, "NO-GEN", gen_errors[mutant.row["suite"]])
            return
        # In CI only a row whose tests are not run is linted. Any other row's
        # copy is compiled by the event simulator for its first test, and a
        # copy that fails there is NO-BUILD.
        ident = mutant.row["id"]
        untested = ident in waived or (ident not in killers and proof_of(mutant))
        result = mutant.prepare(lint=not args.ci or bool(untested))
        if result:
            decide(mutant, result)
            return
        ident = mutant.row["id"]
        killer = killers.get(ident)
        if killer and killer not in {t for t, _ in mutant.suite.spec["tests"]}:
            decide(mutant, "NO-TESTS", f"{killer}, listed in "
                   f"{os.path.relpath(KILLERS, ROOT)}, is not a test of {mutant.row['suite']}")
            return
        mutant.order(times, file_reach(mutant.suite, mutant.row["file"]), known, killer)
        if not mutant.tests:
            decide(mutant, "NO-TESTS", "every test of the suite is a known issue")
            return
        if args.ci and ident in waived:
            decide(mutant, "WAIVED", "applied and built, its tests are left to the run "
                   "without --ci: " + waived[ident])
            return
        if args.ci and not killer and proof_of(mutant):
            proof = os.path.relpath(proof_of(mutant), ROOT)
            decide(mutant, "LEFT", f"applied and linted, its proof {proof} and its tests are "
                   "left to the run without --ci")
            return
        mutant.waiting = len(mutant.tests)
        for rank, (test, plusargs) in enumerate(mutant.tests):
            scheduler.add((1, rank, int(mutant.row["id"])),
                          lambda t=test, p=plusargs: run_test(mutant, t, p))

    cache = {}
    kills = {}

    def file_reach(suite, path):
        with lock:
            key = (suite.path, path)
            if key not in cache:
                cache[key] = coverage_reach(suite, path)
            return cache[key]

    for mutant in mutants:
        scheduler.add((0, 0, int(mutant.row["id"])), lambda m=mutant: prepare(m))
    scheduler.run()

    bad = [m for m in mutants if m.result not in ("KILLED", "EQUIVALENT", "WAIVED", "LEFT")]
    for mutant in bad:
        print(f"not killed: m{mutant.row['id']} {mutant.result}")
    if scheduler.errors:
        print(f"{scheduler.errors} runner errors")
    counts = {}
    for mutant in mutants:
        counts[mutant.result] = counts.get(mutant.result, 0) + 1
    others = sorted(k for k in counts
                    if k not in ("KILLED", "EQUIVALENT", "WAIVED", "SURVIVED", "LEFT"))
    print(f"{len(rows)} rows run: {counts.get('KILLED', 0)} killed, "
          f"{counts.get('EQUIVALENT', 0)} proved equivalent, {counts.get('WAIVED', 0)} waived, "
          f"{counts.get('SURVIVED', 0)} survived"
          + (f", {counts['LEFT']} left to the run without --ci" if "LEFT" in counts else "")
          + "".join(f", {counts[k]} {k.lower()}" for k in others))
    if args.record_killers:
        write_killers({**read_killers(), **kills})
        print(f"{len(kills)} killing tests written to {os.path.relpath(KILLERS, ROOT)}")
    too_many = counts.get("WAIVED", 0) > MAX_WAIVED
    if too_many:
        print(f"{counts['WAIVED']} rows waived, more than the {MAX_WAIVED} allowed")
    return 1 if bad or too_many or scheduler.errors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="cormorant")
    draw_parser.add_argument("--changed-since", default=None,
                             help="draw only from RTL lines changed since this git revision")
    draw_parser.add_argument("--spread", action="store_true",
                             help="take the rows from the units in turn")
    draw_parser.add_argument("--uci-build", action="store_true",
                             help="only lines that the base-station build (UCI_EN = 1) elaborates")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--all", action="store_true", help="run every row of the table")
    run_parser.add_argument("--unit", action="append", default=[])
    run_parser.add_argument("--id", action="append", default=[],
                            help="also run this row, whatever its unit")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.add_argument("--ci", action="store_true",
                            help="leave the tests of waived rows, and the proof and tests of "
                                 "rows with a proof and no listed killing test, to a run "
                                 "without --ci, and lint only those rows' copies")
    run_parser.add_argument("--record-killers", action="store_true",
                            help="write each killed row's test to dv/mutants/killers.tsv")
    run_parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "tests"),
                            help="where the suites' vectors and coverage data are kept")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if not args.all and not args.unit and not args.id:
        print("no rows selected: give --all, --unit or --id")
        return 1
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
