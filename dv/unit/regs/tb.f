rtl/common/cmr_pkg.sv
rtl/regs/cmr_regs.sv
dv/unit/regs/tb_regs.sv
dv/sva/cmr_regs_sva.sv
