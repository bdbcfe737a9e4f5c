# Router settings that the stock flow has no variable for, set once as the floorplan starts, and
# kept in the database for every later step.

# Repairs keep the units' ports, so the routed netlist can be proved one unit at a time.
set_opt_config -keep_module_ports 1
