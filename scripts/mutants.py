#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their unit's tests.

draw: picks lines with shuf (fixed random source) across the units' RTL, half in
control logic and half in datapath, applies the first operator of the fixed list
that fits, and appends the rows to dv/mutants/mutants.tsv. Existing rows are never
redrawn. run: applies each selected row to a copy of the tree and runs the row's
suite in the event simulator. A mutant is killed when a test fails. A copy that
does not build is reported as such, never as killed.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "suite"]

# Unit folder under rtl/ -> suite that tests it
UNITS = {
    "regs": "dv/unit/regs",
    "sched": "dv/unit/sched",
    "softbit": "dv/unit/softbit",
    "rate": "dv/unit/rate",
    "code": "dv/unit/code",
    "scl": "dv/unit/scl",
    "result": "dv/unit/result",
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


def candidates(units):
    found = []
    for unit in units:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            lines = open(path).read().split("\n")
            for number, text in enumerate(lines, 1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.search(code) or in_assertions(lines, number - 1):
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


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(list(UNITS)) if (c[2], str(c[3])) not in taken]
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    added = []
    for kind in ("control", "data"):
        for unit, line_kind, path, number, text in shuffle([c for c in pool if c[1] == kind], args.seed):
            if want[kind] == 0:
                break
            operator, new = mutate(text)
            if operator is None:
                continue
            added.append({"id": 0, "unit": unit, "kind": line_kind, "file": path, "line": number,
                          "operator": operator, "old": text.strip(), "new": new.strip(),
                          "suite": suite_for(path, unit)})
            want[kind] -= 1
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


def run_one(row, jobs):
    work = os.path.join(ROOT, "build", "mutants", f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "scripts", "sw"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    # The line may have moved since the draw: take the matching line nearest to it
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "LINE-GONE"
    index = min(matches, key=lambda i: abs(i - (int(row["line"]) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    log = os.path.join(work, "run.log")
    top = next(line.split()[1] for line in open(os.path.join(work, row["suite"], "tests.txt"))
               if line.startswith("top "))
    with open(os.path.join(work, "build.log"), "w") as out:
        check = subprocess.run([os.environ.get("VERILATOR", "verilator"), "--lint-only", "--timing",
                                "-Wno-fatal", "-Wno-lint", "-Wno-style", "-f",
                                os.path.join(row["suite"], "tb.f"), "--top-module", top],
                               cwd=work, stdout=out, stderr=subprocess.STDOUT)
    if check.returncode != 0:
        return "NO-BUILD"
    with open(log, "w") as out:
        proc = subprocess.run([sys.executable, os.path.join(work, "scripts", "run_tests.py"),
                               "--sim", "event", "--jobs", str(jobs), "--suite", row["suite"],
                               "--known", os.devnull],
                              cwd=work, stdout=out, stderr=subprocess.STDOUT)
    text = open(log).read()
    if re.search(r"^FAIL  \S+/(build|gen)[ :]", text, re.MULTILINE):
        return "NO-BUILD"
    return "KILLED" if proc.returncode != 0 else "SURVIVED"


def run(args):
    rows = [r for r in read_table() if r["unit"] in args.unit or
            any(r["suite"].endswith("/" + u) for u in args.unit)]
    waived = read_waivers()
    bad = 0
    for row in rows:
        result = run_one(row, args.jobs)
        note = ""
        proof = os.path.join(ROOT, "dv", "mutants", "eqy", f"m{row['id']}", "run.sh")
        if result == "SURVIVED" and os.path.exists(proof):
            # A survivor with an equivalence proof passes only when the proof passes now
            with open(os.path.join(ROOT, "build", "mutants", f"m{row['id']}", "proof.log"), "w") as out:
                code = subprocess.run(["sh", proof], cwd=ROOT, stdout=out,
                                      stderr=subprocess.STDOUT).returncode
            result = "EQUIVALENT" if code == 0 else "SURVIVED"
            note = f"proof {os.path.relpath(proof, ROOT)}" + ("" if code == 0 else " failed")
        if result == "SURVIVED" and row["id"] in waived:
            result, note = "WAIVED", waived[row["id"]]
        if result in ("SURVIVED", "LINE-GONE", "NO-BUILD"):
            bad += 1
        print(f"{result:10} m{row['id']} {row['file']}:{row['line']} {row['operator']} "
              f"[{row['suite']}] {note}", flush=True)
    print(f"{len(rows)} mutants run, {bad} not killed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="cormorant")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", action="append", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if not args.unit:
        print("no unit's mutants are enabled yet")
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
