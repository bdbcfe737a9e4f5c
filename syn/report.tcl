# usage: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk RUN_SCRIPT=syn/report.tcl run
set results $::env(RESULTS_DIR)

# ROUTED DESIGN
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc [lindex [glob $results/6_final.sdc $results/6_1_fill.sdc] 0]

# The final report extracts no parasitics from a layout with shorts. Timing then falls back on
# placement estimates, which sign nothing off.
set extracted [file exists $results/6_final.spef]
if {$extracted} {
  read_spef $results/6_final.spef
} else {
  source $::env(SET_RC_TCL)
  estimate_parasitics -placement
  puts "parasitics       estimated from placement, none extracted"
}

# ROUTED NETS
# A net needs wires once it joins two or more pins.
set total 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr total
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts [format "routed nets      %d of %d" $routed $total]

# ROUTER DRC
set drc 0
set fh [open $::env(REPORTS_DIR)/5_route_drc.rpt]
foreach line [split [read $fh] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc
  }
}
close $fh
puts [format "DRC violations   %d" $drc]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "corner %-4s      setup %.1f ps  hold %.1f ps" $corner $setup $hold]
}

# VERDICT
set failed [expr {$routed < $total || $drc > 0 || !$extracted}]
foreach corner $::env(CORNERS) {
  if {[worst_slack -max -corner $corner] < 0 || [worst_slack -min -corner $corner] < 0} {
    set failed 1
  }
}
puts [expr {$failed ? "FAIL" : "PASS"}]
exit $failed
