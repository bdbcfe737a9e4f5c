[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DELK_FV_ALIGN=0 -DFORMAL -DSYNTHESIS -I. elk_cfg_small_pkg.sv elk_pkg.sv elk_qos_stride_rom.sv elk_qos_queue.sv elk_qos_table.sv elk_qos.sv elk_qos_props.sv elk_qos_fv.sv --top elk_qos_fv -G ACTIVE_CLASSES=2
prep -top elk_qos_fv
memory_map -rom-only
opt -fast

[files]
rtl/elk_assert.svh
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/qos/elk_qos_stride_rom.sv
rtl/qos/elk_qos_queue.sv
rtl/qos/elk_qos_table.sv
rtl/qos/elk_qos.sv
dv/formal/elk_qos_props.sv
dv/formal/elk_qos_fv.sv
