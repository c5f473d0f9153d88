#!/bin/sh
# Equivalence proof of mutant m27; run from the repository root
set -e
python3 dv/mutants/eqy/apply.py 27 build/eqy/m27/mutant
eqy -f -j 2 -d build/eqy/m27/work dv/mutants/eqy/m27/m27.eqy
