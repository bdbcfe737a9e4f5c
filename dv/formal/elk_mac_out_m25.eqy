[gold]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/mac/elk_mac_pkg.sv rtl/mac/elk_mac_out.sv --top elk_mac_out
prep -top elk_mac_out
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/mac/elk_mac_pkg.sv build/mutants/m25/rtl/mac/elk_mac_out.sv --top elk_mac_out
prep -top elk_mac_out
memory_map
opt_clean

# Keep every bit of a net in one partition, which cuts the run from thousands of partitions to about a hundred.
[collect *]
join *

# The SAT strategy did not finish on the large register arrays, so every partition goes to PDR.
[strategy pdr]
use sby
engine abc pdr
depth 20
