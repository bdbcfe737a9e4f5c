# Repairs keep the units' ports, so the routed netlist can be proved one unit at a time.
set_opt_config -keep_module_ports 1
