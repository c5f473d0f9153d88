[gold]
read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv rtl/scl/cmr_scl_psum.sv dv/mutants/eqy/m1/m1_env.sv --top m1_env
prep -top m1_env
flatten

[gate]
read_slang --unroll-limit=100000 rtl/common/cmr_pkg.sv rtl/scl/cmr_scl_pkg.sv build/eqy/m1/mutant/cmr_scl_psum.sv dv/mutants/eqy/m1/m1_env.sv --top m1_env
prep -top m1_env
flatten

[match *]
gold-nomatch u_psum.*
gold-nomatch size
gold-nomatch next
gold-nomatch legal
gold-nomatch fold_open

[strategy sat]
use sat
depth 1
