+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/wrap/elk_sync.sv
rtl/power/elk_power.sv
dv/unit/power/tb_power.sv
