[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS cmr_pkg.sv cmr_pbch_pkg.sv cmr_pbch_chip_pkg.sv cmr_fifo.sv cmr_result_extract.sv cmr_result.sv cmr_fv_result.sv --top cmr_fv_result
prep -top cmr_fv_result

[files]
rtl/common/cmr_pkg.sv
rtl/common/cmr_pbch_pkg.sv
rtl/common/cmr_pbch_chip_pkg.sv
rtl/common/cmr_fifo.sv
rtl/result/cmr_result_extract.sv
rtl/result/cmr_result.sv
formal/cmr_fv_result.sv
