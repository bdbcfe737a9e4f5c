[gold]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/elk_mem_pkg.sv rtl/gather/elk_gather_pkg.sv rtl/gather/elk_gather_xlt.sv --top elk_gather_xlt
prep -top elk_gather_xlt
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_large_pkg.sv rtl/elk_pkg.sv rtl/elk_mem_pkg.sv rtl/gather/elk_gather_pkg.sv build/mutants/m06/rtl/gather/elk_gather_xlt.sv --top elk_gather_xlt
prep -top elk_gather_xlt
memory_map
opt_clean

# miss_q and walk_seen_q stay inside one partition, so that the proof can relate them.
[match *]
gold-nomatch miss_q
gold-nomatch walk_seen_q
gate-nomatch miss_q
gate-nomatch walk_seen_q

[strategy sat]
use sat
depth 2

# The partitions that read walk_seen_q need an inductive invariant, which PDR finds.
[strategy pdr]
use sby
engine abc pdr
depth 20
