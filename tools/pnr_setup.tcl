# Router settings that the stock flow has no variable for, set once as the floorplan starts, and
# kept in the database for every later step.

# The port clock takes the clock's arrival at the registers as its latency, at every step.
align_virtual_clocks -follow

# Repairs keep the units' ports, so the routed netlist can be proved one unit at a time.
set_opt_config -keep_module_ports 1
