#!/bin/sh
# Equivalence proof of mutant m54; run from the repository root
set -e
python3 dv/mutants/eqy/apply.py 54 build/eqy/m54/mutant
eqy -f -j 4 -d build/eqy/m54/work dv/mutants/eqy/m54/m54.eqy
echo "m54: equivalent"
