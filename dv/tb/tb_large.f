-f rtl/elk_vpu_large.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/elk_tb_if.sv
dv/tb/elk_tb_pkg.sv
dv/tb/elk_tb_lane_mon.sv
dv/tb/elk_tb_taps.sv
dv/tb/tb_elk.sv
