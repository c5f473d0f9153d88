[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G DEPTH=8 cmr_fifo.sv cmr_fv_fifo.sv --top cmr_fv_fifo
prep -top cmr_fv_fifo

[files]
rtl/common/cmr_fifo.sv
formal/cmr_fv_fifo.sv
