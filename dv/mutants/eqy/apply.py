#!/usr/bin/env python3
"""Write one mutant's file, from the mutant table, into a folder.

Usage: apply.py ID FOLDER
"""
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "suite"]


def main(argv):
    if len(argv) != 3:
        sys.exit(__doc__)
    with open(os.path.join(ROOT, "dv", "mutants", "mutants.tsv")) as handle:
        handle.readline()
        rows = [dict(zip(COLUMNS, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]
    row = next((r for r in rows if r["id"] == argv[1]), None)
    if row is None:
        sys.exit(f"apply.py: no mutant {argv[1]}")
    lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
    # Same line choice as scripts/mutants.py: the matching line nearest to the drawn one
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        sys.exit(f"apply.py: line of mutant {argv[1]} not found")
    index = min(matches, key=lambda i: abs(i - (int(row["line"]) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    os.makedirs(argv[2], exist_ok=True)
    out = os.path.join(argv[2], os.path.basename(row["file"]))
    open(out, "w").write("\n".join(lines))
    print(f"m{argv[1]}: {row['file']}:{index + 1} -> {out}")


if __name__ == "__main__":
    main(sys.argv)
