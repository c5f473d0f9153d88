rtl/common/cmr_pkg.sv
rtl/regs/cmr_regs.sv
