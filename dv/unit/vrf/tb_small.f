+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/wrap/elk_ram_1r1w.sv
rtl/vrf/elk_vrf.sv
dv/unit/vrf/tb_vrf.sv
