dv/tb/cmr_tb_pkg.sv
-f rtl/screen/screen.f
dv/unit/screen/tb_screen.sv
