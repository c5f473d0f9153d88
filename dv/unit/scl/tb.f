-f rtl/scl/scl.f
dv/cover/cmr_scl_cover.sv
dv/unit/scl/tb_scl.sv
