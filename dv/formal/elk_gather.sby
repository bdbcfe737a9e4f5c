[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. elk_cfg_formal_pkg.sv elk_pkg.sv elk_mem_pkg.sv elk_gather_pkg.sv elk_ram_1r1w.sv elk_gather_tags.sv elk_gather_preg.sv elk_gather_tag_props.sv elk_gather_fv.sv --top elk_gather_fv
prep -top elk_gather_fv
memory_map -rom-only
opt -fast

[files]
rtl/elk_assert.svh
dv/formal/elk_cfg_formal_pkg.sv
rtl/elk_pkg.sv
rtl/elk_mem_pkg.sv
rtl/gather/elk_gather_pkg.sv
rtl/wrap/elk_ram_1r1w.sv
rtl/gather/elk_gather_tags.sv
rtl/gather/elk_gather_preg.sv
dv/formal/elk_gather_tag_props.sv
dv/formal/elk_gather_fv.sv
