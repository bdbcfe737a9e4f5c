[gold]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/rename/elk_preg_free_list.sv rtl/rename/elk_rename_readers.sv rtl/rename/elk_rename.sv --top elk_rename
prep -top elk_rename
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/rename/elk_preg_free_list.sv rtl/rename/elk_rename_readers.sv build/mutants/m40/rtl/rename/elk_rename.sv --top elk_rename
prep -top elk_rename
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
xprop off
