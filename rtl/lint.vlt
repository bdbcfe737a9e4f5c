`verilator_config

// The package carries every build parameter and shared type, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/elk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/elk_cfg_*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/elk_mem_pkg.sv"

// Both builds define package elk_cfg_pkg, each in a file named after its build.
lint_off -rule DECLFILENAME -file "*rtl/elk_cfg_*_pkg.sv"

// Field extractors take the whole instruction word and use only their field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/elk_pkg.sv"

// The field name queue is not used as a C++ name by the linted build.
lint_off -rule SYMRSVDWORD -file "*rtl/elk_pkg.sv"

// The synchronized reset is asynchronous to the flops it clears and also gates the assertions'
// disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
