`verilator_config
coverage_off -file "rtl/mac/elk_mac_pkg.sv"
