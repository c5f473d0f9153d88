dv/tb/cmr_tb_pkg.sv
rtl/common/cmr_pkg.sv
rtl/regs/cmr_regs.sv
dv/cover/cmr_regs_ports_cover.sv
dv/unit/regs/tb_regs.sv
dv/cover/cmr_regs_cover.sv
dv/cover/cmr_regs_uci_cover.sv
dv/sva/cmr_regs_sva.sv
