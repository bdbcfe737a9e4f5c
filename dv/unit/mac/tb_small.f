+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/elk_mem_pkg.sv
rtl/mac/elk_mac_pkg.sv
rtl/wrap/elk_clock_gate.sv
rtl/mac/elk_mac_aux.sv
rtl/mac/elk_mac_ctrl.sv
rtl/mac/elk_mac_unpack.sv
rtl/mac/elk_mac_lane.sv
rtl/mac/elk_mac_reduce.sv
rtl/mac/elk_mac_score.sv
rtl/mac/elk_mac_out.sv
rtl/mac/elk_mac.sv
dv/unit/mac/tb_mac.sv
