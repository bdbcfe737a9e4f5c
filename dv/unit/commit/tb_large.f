+incdir+rtl
rtl/elk_cfg_large_pkg.sv
rtl/elk_pkg.sv
rtl/commit/elk_commit.sv
dv/unit/commit/tb_commit.sv
