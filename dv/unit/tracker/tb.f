dv/tb/cmr_tb_pkg.sv
rtl/common/cmr_pkg.sv
rtl/scl/cmr_crc_tracker.sv
dv/unit/tracker/tb_crc_tracker.sv
