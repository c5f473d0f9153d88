rtl/common/cmr_pkg.sv
rtl/common/cmr_pbch_pkg.sv
rtl/common/cmr_pbch_chip_pkg.sv
rtl/common/cmr_fifo.sv
rtl/result/cmr_result_extract.sv
rtl/result/cmr_result.sv
