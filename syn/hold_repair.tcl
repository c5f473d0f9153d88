# Hold repair after the clock tree, for a unit laid out alone with thousands of registered outputs

# The port budgets count from the instance's clock insertion delay at the slow
# corner. At the fast corner our own tree is about 170 ps quicker, so every
# registered output needs about that much delay before its port. The code
# constructor has about 16,000 such outputs, more than the flow's repair may
# buffer (a fifth of the instances), so we let this pass buffer as many as it
# needs and place them.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
