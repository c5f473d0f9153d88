#!/usr/bin/env python3
"""Merge the Verilator coverage of the test suites and check it against the targets."""
import argparse
import fnmatch
import json
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import (RELEASE_ONLY, ROOT, KnownError, Suite, SuiteError,  # noqa: E402
                       expand_filelist, known_entry, read_known, read_release_only,
                       release_only_tests)

# The requirements' figure for lines and for branches, in percent
TARGET = 90
SHIPPED = "rtl/top/top.f"
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
COVER_POINTS = os.path.join(ROOT, "dv", "coverage", "cover_points.txt")
EXCLUSION_LINE = re.compile(r'^(\S+)\s+(\*|none|"(?:[^"\\]|\\.)*")\s+(\S.*)$')


class CoverageError(Exception):
    pass


def check_suite(suite, known, released=None):
    """Coverage files of the suite's last Verilator run, or the reasons they can't be used.
    The tests in released ({test: reason}) are left to the release run and not merged."""
    released = released or {}
    manifest_path = os.path.join(suite.sim_dir("verilator"), "manifest.json")
    if all(test in released for test, _ in suite.spec["tests"]):
        return [], [f"{suite.name}: not merged, its Verilator pass is left to the release run"], []
    if not os.path.exists(manifest_path):
        return [], [], [f"{suite.name}: no Verilator run with coverage"]
    try:
        manifest = json.load(open(manifest_path))
    except ValueError:
        return [], [], [f"{suite.name}: {manifest_path} cannot be parsed"]
    if manifest.get("digest") != suite.coverage_digest:
        return [], [], [f"{suite.name}: the coverage data is stale (sources, tests or build changed)"]
    files, notes, problems = [], [], []
    for test, _ in suite.spec["tests"]:
        entry = manifest["tests"].get(test)
        label = f"{suite.name}/{test}"
        path = os.path.join(suite.sim_dir("verilator"), f"{test}.dat")
        if test in released:
            notes.append(f"{label}: not merged, left to the release run")
        elif entry is None:
            problems.append(f"{label}: did not run")
        elif entry["result"] == "XFAIL":
            entry = known_entry(known, label, "verilator")
            notes.append(f"{label}: not merged, known issue: {entry[1] if entry else '?'}")
        elif entry["result"] not in ("PASS", "XPASS"):
            problems.append(f"{label}: {entry['result']} in the coverage run")
        elif not os.path.exists(path):
            problems.append(f"{label}: coverage file {path} is missing")
        else:
            files.append(path)
    return files, notes, problems


def tool(args, out_dir):
    log = os.path.join(out_dir, "verilator_coverage.log")
    with open(log, "a") as handle:
        handle.write(" ".join(args) + "\n")
        handle.flush()
        code = subprocess.run(args, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    if code != 0:
        raise CoverageError(f"'{' '.join(args[:3])} ...' exited {code}, see {log}")


def read_info(path):
    """lcov data as {source file: ({line: count}, [(line, count)])}."""
    data = {}
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            key, _, value = line.partition(":")
            try:
                if key == "SF":
                    current = data.setdefault(os.path.relpath(os.path.join(ROOT, value), ROOT),
                                              ({}, []))
                elif key == "DA":
                    fields = value.split(",")
                    lines = current[0]
                    lines[int(fields[0])] = lines.get(int(fields[0]), 0) + int(fields[1])
                elif key == "BRDA":
                    fields = value.split(",")
                    taken = 0 if fields[3] == "-" else int(fields[3])
                    current[1].append((int(fields[0]), taken))
                elif line == "end_of_record":
                    current = None
                elif line and key not in ("TN", "BRF", "BRH", "LF", "LH"):
                    raise ValueError
            except (ValueError, IndexError, TypeError):
                raise CoverageError(f"{path}:{number}: cannot parse '{line}'")
    return data


def read_points(path):
    """Cover property hits from coverage data, by label."""
    hits = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse a coverage point")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if fields.get("t") != "user" or "o" not in fields:
                continue
            count, where = hits.get(fields["o"], (0, fields.get("h", "")))
            hits[fields["o"]] = (count + int(match.group(2)), where)
    return hits


def read_exclusions():
    if not os.path.exists(EXCLUSIONS):
        raise CoverageError(f"{os.path.relpath(EXCLUSIONS, ROOT)} is missing")
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            match = EXCLUSION_LINE.match(line.strip())
            if not match:
                raise CoverageError(f"{os.path.relpath(EXCLUSIONS, ROOT)}:{number}: cannot parse, "
                                    f"expected a path pattern, *, none or \"line text\", and a reason")
            text = match.group(2)
            kind = {"*": "file", "none": "none"}.get(text, "line")
            text = text[1:-1].replace('\\"', '"').replace("\\\\", "\\") if kind == "line" else None
            rules.append({"pattern": match.group(1), "kind": kind, "text": text,
                          "reason": match.group(3), "where": number, "used": False})
    return rules


def read_cover_points():
    if not os.path.exists(COVER_POINTS):
        raise CoverageError(f"{os.path.relpath(COVER_POINTS, ROOT)} is missing")
    names = []
    with open(COVER_POINTS) as handle:
        for line in handle:
            if line.strip() and not line.lstrip().startswith("#"):
                names.append(line.split()[0])
    if len(set(names)) != len(names):
        raise CoverageError(f"{os.path.relpath(COVER_POINTS, ROOT)} names a point twice")
    return names


def apply_exclusions(data, rules):
    """Drops excluded files and lines, and returns {file: (line hits, line total,
    branch hits, branch total)} for the files under rtl/."""
    figures = {}
    for path in sorted(data):
        if not path.startswith("rtl/"):
            continue
        lines, branches = data[path]
        text = None
        whole = [r for r in rules if r["kind"] == "file" and fnmatch.fnmatch(path, r["pattern"])]
        for rule in whole:
            rule["used"] = True
        if whole:
            continue
        line_rules = [r for r in rules if r["kind"] == "line" and fnmatch.fnmatch(path, r["pattern"])]
        if line_rules:
            text = open(os.path.join(ROOT, path)).read().split("\n")
            skip = set()
            for rule in line_rules:
                for number, source in enumerate(text, 1):
                    if source.strip() == rule["text"]:
                        skip.add(number)
                        rule["used"] = True
            lines = {n: c for n, c in lines.items() if n not in skip}
            branches = [(n, c) for n, c in branches if n not in skip]
        figures[path] = (sum(1 for c in lines.values() if c), len(lines),
                         sum(1 for _, c in branches if c), len(branches))
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", required=True)
    parser.add_argument("--build-root", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--run", choices=("stale", "never"), default="stale",
                        help="stale: run the suites whose data is missing or stale first")
    parser.add_argument("--skip-release-only", action="store_true",
                        help="merge without the tests that dv/release_only.txt leaves out of "
                             "Verilator, as make test runs them")
    parser.add_argument("--release-only", default=RELEASE_ONLY, metavar="FILE",
                        help="the list that --skip-release-only reads")
    args = parser.parse_args()
    verilator = os.environ.get("VERILATOR", "verilator")
    coverage_tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    try:
        known = read_known(os.path.join(ROOT, "dv", "known_issues.txt"))
    except KnownError as error:
        print(f"FAIL  {error}")
        return 1
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    failures = []

    try:
        rules = read_exclusions()
        names = read_cover_points()
        suites = [Suite(path, args.build_root, verilator) for path in args.suite]
        released = {}
        if args.skip_release_only:
            released, unused = release_only_tests(read_release_only(args.release_only), suites,
                                                  ["verilator"])
            if unused:
                raise CoverageError(f"{os.path.relpath(args.release_only, ROOT)} {unused[0]}")
        stale = [s for s in suites
                 if check_suite(s, known, released.get((s.name, "verilator")))[2]]
        if stale and args.run == "stale":
            print("running in Verilator: " + " ".join(s.name for s in stale), flush=True)
            subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "run_tests.py"),
                            "--sim", "verilator", "--jobs", str(args.jobs),
                            "--build-root", args.build_root] +
                           (["--skip-release-only", "--release-only", args.release_only]
                            if args.skip_release_only else []) +
                           [x for s in stale for x in ("--suite", s.path)], cwd=ROOT)
        files = []
        for suite in suites:
            found, notes, problems = check_suite(suite, known,
                                                 released.get((suite.name, "verilator")))
            files += found
            for note in notes:
                print(f"note  {note}")
            failures += problems
        if not files:
            raise CoverageError("no coverage data to merge")

        # Merge, then split by kind with the tool's own lcov writer
        log = os.path.join(out_dir, "verilator_coverage.log")
        if os.path.exists(log):
            os.remove(log)
        merged = os.path.join(out_dir, "merged.dat")
        for name in ("merged.dat", "lines.info", "branches.info", "points.dat"):
            if os.path.exists(os.path.join(out_dir, name)):
                os.remove(os.path.join(out_dir, name))
        tool([coverage_tool, "--write", merged] + files, out_dir)
        tool([coverage_tool, "--filter-type", "line", "--write-info",
              os.path.join(out_dir, "lines.info"), merged], out_dir)
        tool([coverage_tool, "--filter-type", "branch", "--write-info",
              os.path.join(out_dir, "branches.info"), merged], out_dir)
        tool([coverage_tool, "--filter-type", "user", "--write",
              os.path.join(out_dir, "points.dat"), merged], out_dir)
        lines = read_info(os.path.join(out_dir, "lines.info"))
        branches = read_info(os.path.join(out_dir, "branches.info"))
        hits = read_points(os.path.join(out_dir, "points.dat"))
    except (CoverageError, SuiteError, KnownError, OSError) as error:
        for problem in failures:
            print(f"FAIL  {problem}")
        print(f"FAIL  {error}")
        return 1

    data = {path: (lines.get(path, ({}, []))[0], branches.get(path, ({}, []))[1])
            for path in set(lines) | set(branches)}
    figures = apply_exclusions(data, rules)

    # Every shipped file is measured, excluded, or listed as having no points
    for path in expand_filelist(SHIPPED):
        excluded = any(fnmatch.fnmatch(path, r["pattern"]) and r["kind"] == "file" for r in rules)
        empty = [r for r in rules if r["kind"] == "none" and fnmatch.fnmatch(path, r["pattern"])]
        for rule in empty:
            rule["used"] = True
        if path in figures and empty and figures[path][1] + figures[path][3]:
            failures.append(f"{path}: has coverage points now, but exclusions.txt:"
                            f"{empty[0]['where']} says it has none")
        elif path not in figures and not excluded and not empty:
            failures.append(f"{path}: shipped, but has no coverage points and no exclusion")
    for rule in rules:
        if not rule["used"]:
            failures.append(f"exclusions.txt:{rule['where']}: matches nothing in the coverage data")

    print(f"{'file':48} {'lines':>18} {'branches':>18}")
    for path, (line_hit, line_total, branch_hit, branch_total) in sorted(figures.items()):
        print(f"{path:48} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_hit = sum(f[0] for f in figures.values())
    line_total = sum(f[1] for f in figures.values())
    branch_hit = sum(f[2] for f in figures.values())
    branch_total = sum(f[3] for f in figures.values())
    print(f"{'total over rtl/':48} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
          f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    if figures:
        low_line = min(figures, key=lambda p: percent(figures[p][0], figures[p][1]))
        low_branch = min(figures, key=lambda p: percent(figures[p][2], figures[p][3]))
        print(f"lowest lines:    {low_line} {percent(*figures[low_line][:2]):.1f}%")
        print(f"lowest branches: {low_branch} {percent(*figures[low_branch][2:]):.1f}%")
    if not line_total or not branch_total:
        failures.append("no line or branch points under rtl/")
    if line_hit * 100 < TARGET * line_total:
        failures.append(f"line coverage {percent(line_hit, line_total):.2f}% is below {TARGET}%")
    if branch_hit * 100 < TARGET * branch_total:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.2f}% is below {TARGET}%")

    print(f"\n{'cover point':36} {'hits':>10}  instance")
    for name in names:
        count, where = hits.get(name, (None, ""))
        if count is None:
            print(f"{name:36} {'not found':>10}")
            failures.append(f"cover point {name} is not in the coverage data")
        else:
            print(f"{name:36} {count:10}  {where}")
            if count == 0:
                failures.append(f"cover point {name} is never hit")
    print(f"{sum(1 for n in names if hits.get(n, (0,))[0])} of {len(names)} cover points hit")

    print(f"reports in {os.path.relpath(out_dir, ROOT)}")
    for problem in failures:
        print(f"FAIL  {problem}")
    print("coverage " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
