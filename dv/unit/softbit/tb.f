dv/tb/cmr_tb_pkg.sv
-f rtl/softbit/softbit.f
-f rtl/common/ram.f
dv/cover/cmr_softbit_ports_cover.sv
dv/unit/softbit/tb_softbit_buf.sv
dv/cover/cmr_softbit_cover.sv
