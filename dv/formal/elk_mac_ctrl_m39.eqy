[gold]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/mac/elk_mac_pkg.sv rtl/mac/elk_mac_aux.sv rtl/mac/elk_mac_ctrl.sv --top elk_mac_ctrl
prep -top elk_mac_ctrl
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/mac/elk_mac_pkg.sv rtl/mac/elk_mac_aux.sv build/mutants/m39/rtl/mac/elk_mac_ctrl.sv --top elk_mac_ctrl
prep -top elk_mac_ctrl
memory_map
opt_clean

[strategy sat]
use sat
depth 2
