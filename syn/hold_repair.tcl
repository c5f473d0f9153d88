# Hold repair after the clock tree for a small unit laid out alone

# The port budgets count from the instance's clock insertion delay at the slow
# corner. At the fast corner a unit's own tree is about 170 ps quicker, so
# each output that comes straight from a register needs about that much delay
# before its port. The SCL controller has 168 such outputs and about a
# thousand cells, and the flow's repair may add buffers for only a fifth of the
# instances, so this pass lifts that limit and places what it adds.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
