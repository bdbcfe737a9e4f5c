+incdir+rtl
rtl/elk_cfg_large_pkg.sv
rtl/elk_pkg.sv
rtl/rename/elk_preg_free_list.sv
rtl/rename/elk_rename_readers.sv
rtl/rename/elk_rename.sv
dv/unit/rename/tb_rename.sv
