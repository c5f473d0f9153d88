-f rtl/common/ram.f
-f rtl/softbit/softbit.f
rtl/common/cmr_const_pkg.sv
rtl/rate/cmr_rate_gold.sv
rtl/rate/cmr_rate_llr_buf.sv
rtl/rate/cmr_rate_recovery.sv
dv/unit/rate/tb_rate_recovery.sv
