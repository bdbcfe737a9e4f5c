+incdir+rtl
rtl/elk_cfg_large_pkg.sv
rtl/elk_pkg.sv
rtl/elk_mem_pkg.sv
rtl/wrap/elk_ram_1r1w.sv
rtl/gather/elk_gather_pkg.sv
rtl/gather/elk_gather_xlt.sv
rtl/gather/elk_gather_agen.sv
rtl/gather/elk_gather_pool.sv
rtl/gather/elk_gather_tags.sv
rtl/gather/elk_gather_preg.sv
rtl/gather/elk_gather.sv
dv/unit/gather/tb_gather.sv
