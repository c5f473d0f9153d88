rtl/common/cmr_pkg.sv
-f rtl/common/ram.f
dv/unit/ram/tb_ram.sv
