# Hold repair after the clock tree for a unit laid out alone

# While the port budgets counted every port from the instance's clock
# insertion delay at the slow corner, a unit's own tree at the fast corner was
# about 170 ps quicker, so each output that comes straight from a register
# needed about that much delay before its port, some eight buffers at BC. The SCL controller (168 such
# outputs on about a thousand cells), the SCL information bits and the
# register block (about 1,200 failing endpoints each) need more buffers than
# the flow's repair may add, a fifth of the instances. This pass allows as
# many buffers as there are instances, the most the router takes, and like
# the flow's own repair it warns rather than stops at that limit, so that the
# check reports what is left.
repair_timing -hold -max_buffer_percent 100 -warn_on_max_buffer_count -verbose
detailed_placement
check_placement -verbose
