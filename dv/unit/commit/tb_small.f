+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/commit/elk_commit.sv
dv/unit/commit/tb_commit.sv
