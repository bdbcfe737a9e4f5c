read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/mac/elk_mac_pkg.sv dv/formal/elk_fp32_ref_pkg.sv dv/formal/elk_fp32_add_fv.sv --top elk_fp32_add_fv
prep -top elk_fp32_add_fv
flatten
chformal -lower
opt -fast
sat -prove-asserts -verify -show-inputs
