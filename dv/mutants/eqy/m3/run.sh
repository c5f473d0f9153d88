#!/bin/sh
# Equivalence proof of mutant m3; run from the repository root
set -e
python3 dv/mutants/eqy/apply.py 3 build/eqy/m3/mutant
eqy -f -j 4 -d build/eqy/m3/work dv/mutants/eqy/m3/m3.eqy
