# Hold repair with a larger buffer cap

# Repair hold again after the clock tree, allowing SCP_HOLD_BUFFER_PERCENT of the cells in buffers
# The flow's own repair stops at a fifth of the cells, which is too few where a wide input bus
# feeds registers directly at the minimum input delay.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent $::env(SCP_HOLD_BUFFER_PERCENT) -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
