+incdir+rtl
rtl/elk_cfg_large_pkg.sv
rtl/elk_pkg.sv
rtl/wrap/elk_ram_1r1w.sv
rtl/vrf/elk_vrf.sv
dv/unit/vrf/tb_vrf.sv
