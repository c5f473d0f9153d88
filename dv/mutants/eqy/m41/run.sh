#!/bin/sh
# Equivalence proof of mutant m41; run from the repository root
set -e
python3 dv/mutants/eqy/apply.py 41 build/eqy/m41/mutant
eqy -f -j 2 -d build/eqy/m41/work dv/mutants/eqy/m41/m41.eqy
