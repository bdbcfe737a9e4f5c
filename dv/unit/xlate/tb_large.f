+incdir+rtl
rtl/elk_cfg_large_pkg.sv
rtl/elk_pkg.sv
rtl/xlate/elk_xlate.sv
dv/unit/xlate/tb_xlate.sv
