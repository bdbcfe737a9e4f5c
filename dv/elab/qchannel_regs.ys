# QACCEPTn and QDENY must each come straight from a register of their own.
read_slang -DSYNTHESIS -I rtl rtl/elk_cfg_small_pkg.sv rtl/elk_pkg.sv rtl/wrap/elk_sync.sv rtl/power/elk_power.sv --top elk_power
hierarchy -top elk_power
proc
opt_clean -purge
select -assert-count 1 o:qacceptn_o %ci1 c:* %i
select -assert-count 1 o:qacceptn_o %ci1 t:*dff %i
select -assert-count 1 o:qdeny_o %ci1 c:* %i
select -assert-count 1 o:qdeny_o %ci1 t:*dff %i
