`verilator_config

// TWO-PATH FP32 ADDER
// These functions are inlined into every element of every MAC lane. The line points on their
// unrolled loops and branches kept the verilation of the MAC array busy for over 25 minutes, so
// they are left out, and make formal-fp32_add proves them for every operand pair instead. Each
// range spans one function, and coverage.sh checks that it still does.
coverage_off -file "rtl/mac/elk_mac_pkg.sv" -lines 271-290  // fp32_align
coverage_off -file "rtl/mac/elk_mac_pkg.sv" -lines 292-301  // lead_zeros25
coverage_off -file "rtl/mac/elk_mac_pkg.sv" -lines 307-412  // fp32_add_prepare
coverage_off -file "rtl/mac/elk_mac_pkg.sv" -lines 426-483  // fp32_add_complete
