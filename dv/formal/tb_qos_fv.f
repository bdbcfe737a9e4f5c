+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/qos/elk_qos_stride_rom.sv
rtl/qos/elk_qos_queue.sv
rtl/qos/elk_qos_table.sv
rtl/qos/elk_qos.sv
dv/formal/elk_qos_props.sv
dv/formal/elk_qos_fv.sv
dv/formal/tb_qos_fv.sv
