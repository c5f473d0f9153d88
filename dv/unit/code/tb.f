dv/tb/cmr_tb_pkg.sv
-f rtl/code/code.f
dv/unit/code/tb_code.sv
