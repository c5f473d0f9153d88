-f rtl/common/ram.f
-f rtl/softbit/softbit.f
dv/unit/softbit/tb_softbit_buf.sv
