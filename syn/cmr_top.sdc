# Cormorant-SCL timing constraints, shared by the instance and its units.
# The ASAP7 libraries count time in ps and capacitance in fF.

set clock_period 2500

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Port budgets
# Every port other than the clock gets 30% of the period before or after the
# edge as its maximum delay, which leaves 70% for our own logic. Minimum delays
# are 0, as for a neighbour block that launches and captures on the same clock
# tree, so hold is checked against a flop-to-flop path at the boundary.
set port_delay_max [expr {0.30 * $clock_period}]
set port_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock i_clk -max $port_delay_max $data_inputs
set_input_delay -clock i_clk -min $port_delay_min $data_inputs
set_output_delay -clock i_clk -max $port_delay_max [all_outputs]
set_output_delay -clock i_clk -min $port_delay_min [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# Reset gating of the quiet outputs
# o_pready, o_pslverr, o_irq, o_res_tvalid and o_sb_tready must be low in the
# first cycle of a reset, so i_rst_n reaches each of them through one gate.
# The reset comes from a synchronizer on our own clock and the outputs are
# sampled by neighbours on it, so this is a true single-cycle path. It keeps
# the port budgets above (1,000 ps for the gate and its wires) and gets no
# exception. We give it a path group of its own so that the reports show it
# apart from the register paths.
set quiet_outputs [get_ports -quiet {o_pready o_pslverr o_irq o_res_tvalid o_sb_tready}]
set reset_input [get_ports -quiet i_rst_n]
if {[llength $quiet_outputs] > 0 && [llength $reset_input] > 0} {
  group_path -name reset_gating -from $reset_input -to $quiet_outputs
}
