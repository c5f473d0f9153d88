#!/usr/bin/env python3
"""Run every test_* function of the model's test modules and exit 1 on any failure."""

import importlib
import sys
import time
import traceback
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

MODULES = [
    "test_tables",
    "test_construct",
    "test_encode",
    "test_sorter_tracker",
    "test_decoder",
    "test_float_scl",
    "test_vectors",
    "test_slots",
    "test_pbch",
    "test_pbch_pkg",
    "test_incomplete",
    "test_uci",
    "test_uci_fixture",
    "test_uci_slots",
    "test_bler_judge",
    "test_screen",
    "test_screen_slots",
]


def main(selected):
    failures = []
    passed = 0
    count = 0
    for name in MODULES:
        try:
            module = importlib.import_module(name)
        except Exception:
            failures.append(name)
            print(f"FAIL {name} (import)")
            traceback.print_exc()
            continue
        for attribute in sorted(dir(module)):
            if not attribute.startswith("test_"):
                continue
            full = f"{name}.{attribute}"
            if selected and not any(word in full for word in selected):
                continue
            count += 1
            begin = time.time()
            try:
                getattr(module, attribute)()
            except Exception:
                failures.append(full)
                print(f"FAIL {full}")
                traceback.print_exc()
            else:
                passed += 1
                print(f"PASS {full} ({time.time() - begin:.1f} s)")
    if count == 0 and not failures:
        print("FAIL no test selected")
        return 1
    print(f"{passed} passed, {len(failures)} failed")
    for full in failures:
        print(f"failed: {full}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
