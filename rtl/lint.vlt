`verilator_config

// The package carries every build parameter and shared type, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/elk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/elk_cfg_*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/elk_mem_pkg.sv"

// Both builds define package elk_cfg_pkg, each in a file named after its build.
lint_off -rule DECLFILENAME -file "*rtl/elk_cfg_*_pkg.sv"
