-f rtl/scl/scl.f
dv/unit/scl/tb_scl.sv
