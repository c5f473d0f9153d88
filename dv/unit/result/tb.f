dv/tb/cmr_tb_pkg.sv
rtl/common/cmr_pkg.sv
rtl/common/cmr_pbch_pkg.sv
rtl/common/cmr_pbch_chip_pkg.sv
rtl/common/cmr_fifo.sv
rtl/result/cmr_result_extract.sv
rtl/result/cmr_result.sv
dv/unit/result/tb_result.sv
dv/cover/cmr_result_cover.sv
dv/sva/cmr_result_sva.sv
