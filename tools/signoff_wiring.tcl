# The router's check of the wiring for opens, sourced by syn/signoff.tcl
puts $out "wiring_faults [check_wiring]"
