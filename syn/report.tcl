# usage: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk RUN_SCRIPT=syn/report.tcl run
# A section whose input is missing, and a line of a report that no rule below reads, fail the
# layout. Nothing is taken as a pass by default.
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set failures {}

proc fail {section text} {
  lappend ::failures "$section: $text"
  puts "FAIL $section: $text"
}

proc need_file {section path} {
  if {![file exists $path] || [file size $path] == 0} {
    fail $section "missing [file tail $path]"
    return 0
  }
  return 1
}

# ROUTED DESIGN
# Without the database, the constraints or the router report nothing can be read. A layout that
# the final step could not extract (the router refuses one with shorts) has no SPEF or GDS. It fails,
# and its slack is then estimated from placement, which signs nothing off.
foreach name {6_final.odb 6_final.sdc 5_route_drc.rpt} {
  set dir [expr {[string match *.rpt $name] ? $reports : $results}]
  if {![file exists $dir/$name]} {
    puts "Error: $name is missing, so the layout did not finish"
    exit 1
  }
}
need_file "extraction" $results/6_final.spef
need_file "GDS" $results/6_final.gds

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
if {[file exists $results/6_final.spef]} {
  read_spef $results/6_final.spef
} else {
  source $::env(SET_RC_TCL)
  estimate_parasitics -placement
  puts "parasitics       estimated from placement, none extracted"
}
set block [ord::get_db_block]

# PORT DELAYS
# The written constraints are run in a safe interpreter in which each command only records
# what it sets. An unknown command there is an unparsed line.
set sdc [interp create -safe]
foreach command {current_design set_units set_clock_transition set_clock_latency
                 set_propagated_clock set_driving_cell set_load set_false_path
                 set_max_fanout set_max_transition set_max_capacitance set_timing_derate} {
  interp alias $sdc $command {} list
}
interp alias $sdc get_ports {} lindex
interp alias $sdc get_clocks {} lindex
interp alias $sdc get_pins {} lindex
interp alias $sdc get_cells {} lindex
interp alias $sdc get_nets {} lindex
interp alias $sdc create_clock {} sdc_clock
interp alias $sdc set_clock_uncertainty {} list
interp alias $sdc set_clock_groups {} list
interp alias $sdc set_input_delay {} sdc_port_delay input
interp alias $sdc set_output_delay {} sdc_port_delay output
interp alias $sdc set_max_delay {} sdc_path_delay max
interp alias $sdc set_min_delay {} sdc_path_delay min

set clock_ports {}
array set port_delay {}

proc sdc_clock {args} {
  lappend ::clock_ports {*}[lindex $args end]
}

proc sdc_port_delay {direction args} {
  set kinds {}
  if {"-min" in $args} {
    lappend kinds min
  }
  if {"-max" in $args} {
    lappend kinds max
  }
  if {$kinds eq ""} {
    set kinds {min max}
  }
  foreach port [lindex $args end] {
    foreach kind $kinds {
      set ::port_delay($direction,$kind,$port) 1
    }
  }
}

# Every exception path must be named in the constraint file, so only this count is kept.
proc sdc_path_delay {kind args} {
  incr ::path_delays($kind)
}

set fh [open $results/6_final.sdc]
set text [read $fh]
close $fh
if {[catch {$sdc eval $text} message]} {
  fail "port delays" "unparsed constraint: $message"
}
interp delete $sdc

set ports 0
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  set io [$bterm getIoType]
  if {[$bterm getSigType] in {POWER GROUND} || $name in $::clock_ports} {
    continue
  }
  set direction [expr {$io eq "OUTPUT" ? "output" : "input"}]
  incr ports
  foreach kind {min max} {
    set matched [info exists port_delay($direction,$kind,$name)]
    foreach key [array names port_delay -glob "$direction,$kind,*\\**"] {
      if {[string match [lindex [split $key ,] 2] $name]} {
        set matched 1
      }
    }
    if {!$matched} {
      fail "port delays" "no $kind $direction delay on $name"
    }
  }
}
puts [format "port delays      %d ports checked for min and max" $ports]

# PORT-TO-PORT PATHS
# The command valid and PSEL may reach qactive_o without a register, and no other port may
# reach an output so. Each such path is listed with its setup slack at the timing corner.
set through_ports {cmd_valid_i psel_i}
set through_paths [find_timing_paths -from [all_inputs] -to [all_outputs] -path_delay max \
                     -group_path_count 1000 -endpoint_path_count 1000 -unique_paths_to_endpoint]
set listed 0
foreach path_end $through_paths {
  # The pins of a path run from its end back to its start, and its slack is in seconds.
  set points [[$path_end path] pins]
  set from [get_full_name [lindex $points end]]
  set to [get_full_name [lindex $points 0]]
  puts [format "port to port     %s -> %s  slack %.1f ps" $from $to [expr {[$path_end slack] * 1e12}]]
  incr listed
  if {$from ni $through_ports || $to ne "qactive_o"} {
    fail "port to port" "$from -> $to is not an allowed port-to-port path"
  }
}
if {$listed == 0} {
  puts "port to port     none"
}

# ROUTED NETS
# A net needs wires once it joins two or more pins.
set total 0
set routed 0
foreach net [$block getNets] {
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
if {$total == 0 || $routed < $total} {
  fail "routed nets" "[expr {$total - $routed}] nets have no wires"
}

# ROUTER DRC
# The report repeats three kinds of line for each violation. It is empty on a clean layout.
set drc 0
set fh [open $reports/5_route_drc.rpt]
set number 0
foreach line [split [read $fh] "\n"] {
  incr number
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[string match "violation type:*" $line]} {
    incr drc
  } elseif {![regexp {^(srcs:|bbox = |congestion information:|comment:)} $line]} {
    fail "router DRC" "line $number of 5_route_drc.rpt not read: $line"
  }
}
close $fh
puts [format "DRC violations   %d" $drc]
if {$drc > 0} {
  fail "router DRC" "$drc violations"
}

# SLACK PER CORNER
# Both sign-off corners must be timed. A slack this large means that nothing was timed.
foreach corner {WC BC} {
  if {$corner ni $::env(CORNERS)} {
    fail "slack $corner" "corner not defined"
  }
}
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "corner %-4s      setup %.1f ps  hold %.1f ps" $corner $setup $hold]
  foreach {kind slack} [list setup $setup hold $hold] {
    if {$slack < 0} {
      fail "slack $corner" "negative $kind slack"
    } elseif {$slack > 1e6} {
      fail "slack $corner" "no $kind path was timed"
    }
  }
}

# VERDICT
set verdict [expr {[llength $failures] == 0 ? "PASS" : "FAIL"}]
puts $verdict
exit [expr {$verdict ne "PASS"}]
