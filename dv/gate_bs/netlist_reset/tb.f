-f build/pnr_UCI_EN1/gate/netlist.f
dv/gate/netlist_reset/tb_gate_reset.sv
