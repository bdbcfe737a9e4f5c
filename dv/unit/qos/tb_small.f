+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/qos/elk_qos_stride_rom.sv
rtl/qos/elk_qos_queue.sv
rtl/qos/elk_qos_table.sv
rtl/qos/elk_qos.sv
dv/unit/qos/tb_qos.sv
