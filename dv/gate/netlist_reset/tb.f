-f build/pnr/gate/netlist.f
dv/gate/netlist_reset/tb_gate_reset.sv
