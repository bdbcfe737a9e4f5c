+incdir+rtl
rtl/elk_cfg_large_pkg.sv
rtl/elk_pkg.sv
rtl/valu/elk_valu_pkg.sv
rtl/valu/elk_valu_tables_pkg.sv
rtl/valu/elk_valu_fmul.sv
rtl/valu/elk_valu_fadd.sv
rtl/valu/elk_valu_fmax.sv
rtl/valu/elk_valu_func.sv
rtl/valu/elk_valu_conv.sv
rtl/valu/elk_valu_lane.sv
rtl/valu/elk_valu_reduce.sv
rtl/valu/elk_valu_slot.sv
rtl/valu/elk_valu_pick.sv
rtl/valu/elk_valu_beat.sv
rtl/valu/elk_valu_out.sv
rtl/valu/elk_valu.sv
dv/unit/valu/valu_ref_pkg.sv
dv/unit/valu/tb_valu.sv
