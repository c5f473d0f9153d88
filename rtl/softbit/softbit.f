rtl/common/cmr_pkg.sv
rtl/softbit/cmr_softbit_input.sv
rtl/softbit/cmr_softbit_reader.sv
rtl/softbit/cmr_softbit_buf.sv
