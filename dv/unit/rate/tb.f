dv/tb/cmr_tb_pkg.sv
-f rtl/softbit/softbit.f
-f rtl/common/ram.f
rtl/common/cmr_pbch_pkg.sv
rtl/common/cmr_const_pkg.sv
rtl/rate/cmr_rate_gold.sv
rtl/rate/cmr_rate_llr_buf.sv
rtl/rate/cmr_rate_triangle.sv
rtl/rate/cmr_rate_staging.sv
rtl/rate/cmr_rate_recovery.sv
dv/unit/rate/tb_rate_recovery.sv
dv/cover/cmr_softbit_cover.sv
dv/cover/cmr_rate_cover.sv
dv/cover/cmr_rate_uci_cover.sv
dv/cover/cmr_rate_staging_cover.sv
dv/cover/cmr_rate_conf_cover.sv
