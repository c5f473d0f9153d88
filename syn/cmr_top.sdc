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
