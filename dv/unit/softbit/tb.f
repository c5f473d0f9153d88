-f rtl/common/ram.f
-f rtl/softbit/softbit.f
dv/cover/cmr_ports_cover.sv
dv/unit/softbit/tb_softbit_buf.sv
