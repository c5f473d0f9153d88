#!/bin/sh
# Equivalence proof of mutant m1; run from the repository root
set -e
python3 dv/mutants/eqy/apply.py 1 build/eqy/m1/mutant
# Stored levels agree on every level left open by a legal node
eqy -f -d build/eqy/m1/work dv/mutants/eqy/m1/m1.eqy
# Side lemma on the real RTL: a stored level folds only open levels
yosys -q -l build/eqy/m1/fold_open.log -p "read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv \
  rtl/scl/cmr_scl_psum.sv dv/mutants/eqy/m1/m1_env.sv --top m1_env --no-proc; hierarchy -top m1_env; \
  proc_clean; proc_rmdead; proc_init; proc_arst; proc_rom; proc_mux; proc_dlatch; proc_dff; \
  proc_memwr; proc_clean; opt_expr -keepdc; prep -top m1_env; flatten; \
  chformal -lower; opt_clean; sat -prove-asserts -verify"
echo "m1: equivalent"
