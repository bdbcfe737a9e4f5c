lassign $argv file_list out_dir top threads keep_modules
if {$top eq ""} {
  set top elk_vpu
}
if {$threads eq ""} {
  set threads 2
}
set_thread_count $threads

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set macros {fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x256}

# LIBRARIES
# The cell libraries come first because the first one read sets the time unit (ps).
set cell_libs [lsort [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz]]
lappend cell_libs $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# WIRES
# Technology, cell and macro views give the estimate real wire loads and macro sizes.
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# SOURCES
set sources {}
set include_dirs {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend include_dirs [string trimright $dir +]
    continue
  }
  lappend sources $line
}
close $fh

set read_options [list -top $top -define ELK_ASAP7_MACROS -define ELK_ASAP7_CELLS]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources

# Modules kept here are built once for all their copies, which saves memory on the large build.
if {$keep_modules ne ""} {
  set_keep_hierarchy -ports {*}$keep_modules
}

# DESIGN RULES
# Registers keep their polarity so that the equivalence check can pair them.
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_ni

# CONSTRAINTS
read_sdc syn/elk_vpu.sdc

# BUILD
file mkdir $out_dir
# A period given in SYNTH_PERIOD (ps) replaces the SDC's clocks for the build alone, to show how
# short a module's paths can be made; the reports still time against the SDC.
if {[info exists ::env(SYNTH_PERIOD)] && $::env(SYNTH_PERIOD) ne ""} {
  synthesize -stages $out_dir/stages -period $::env(SYNTH_PERIOD)
} else {
  synthesize -stages $out_dir/stages
}

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_delay max -group_path_count 2000 > $out_dir/setup.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt
write_netlist $out_dir/$top.v
