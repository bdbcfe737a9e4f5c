+incdir+rtl
rtl/elk_cfg_small_pkg.sv
rtl/elk_pkg.sv
rtl/issue/elk_issue_pkg.sv
rtl/issue/elk_issue_queue.sv
rtl/issue/elk_issue.sv
dv/unit/issue/tb_issue.sv
