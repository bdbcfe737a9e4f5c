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
rtl/scatter/elk_scatter_pkg.sv
rtl/scatter/elk_scatter_store.sv
rtl/scatter/elk_scatter_merge.sv
rtl/scatter/elk_scatter_lines.sv
rtl/scatter/elk_scatter_axi.sv
rtl/scatter/elk_scatter_order.sv
rtl/scatter/elk_scatter_claim.sv
rtl/scatter/elk_scatter_quant.sv
rtl/scatter/elk_scatter_pack.sv
rtl/scatter/elk_scatter.sv
dv/unit/scatter/tb_scatter.sv
