+incdir+rtl
dv/formal/elk_cfg_formal_pkg.sv
rtl/elk_pkg.sv
rtl/elk_mem_pkg.sv
rtl/gather/elk_gather_pkg.sv
rtl/wrap/elk_ram_1r1w.sv
rtl/gather/elk_gather_tags.sv
rtl/gather/elk_gather_preg.sv
dv/formal/elk_gather_tag_props.sv
dv/formal/elk_gather_fv.sv
dv/formal/tb_gather_fv.sv
