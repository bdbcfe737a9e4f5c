set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set failures {}

proc fail {section text} {
  lappend ::failures "$section: $text"
  puts "FAIL $section: $text"
}

# ROUTED DESIGN
# A layout that the final step could not extract (the router refuses one with shorts) has no
# SPEF or GDS. It fails, and its slack is then estimated from placement, which signs nothing off.
foreach path [list $results/6_final.odb $results/6_final.sdc $reports/5_route_drc.rpt] {
  if {![file exists $path]} {
    puts "Error: [file tail $path] is missing, so the layout did not finish"
    exit 1
  }
}
foreach {section name} {extraction 6_final.spef GDS 6_final.gds} {
  if {![file exists $results/$name] || [file size $results/$name] == 0} {
    fail $section "missing $name"
  }
}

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
# The written constraints run in a safe interpreter in which each command only records what it
# sets, so an unknown command there is an unparsed line.
set sdc [interp create -safe]
foreach command {current_design set_units set_clock_transition set_clock_latency set_propagated_clock
                 set_driving_cell set_load set_false_path set_max_fanout set_max_transition
                 set_max_capacitance set_timing_derate set_clock_uncertainty set_clock_groups
                 set_max_delay set_min_delay} {
  interp alias $sdc $command {} list
}
foreach command {get_ports get_clocks get_pins get_cells get_nets} {
  interp alias $sdc $command {} lindex
}
interp alias $sdc create_clock {} sdc_clock
interp alias $sdc set_input_delay {} sdc_port_delay input
interp alias $sdc set_output_delay {} sdc_port_delay output

set clock_ports {}
array set port_delay {}

proc sdc_clock {args} {
  lappend ::clock_ports {*}[lindex $args end]
}

# A delay given without -min or -max sets both.
proc sdc_port_delay {direction args} {
  set kinds {}
  foreach kind {min max} {
    if {"-$kind" in $args} {
      lappend kinds $kind
    }
  }
  foreach port [lindex $args end] {
    foreach kind [expr {$kinds eq "" ? {min max} : $kinds}] {
      set ::port_delay($direction,$kind,$port) 1
    }
  }
}

set fh [open $results/6_final.sdc]
if {[catch {$sdc eval [read $fh]} message]} {
  fail "port delays" "unparsed constraint: $message"
}
close $fh
interp delete $sdc

set ports 0
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name in $clock_ports} {
    continue
  }
  set direction [expr {[$bterm getIoType] eq "OUTPUT" ? "output" : "input"}]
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
# The command valid and PSEL may reach qactive_o without a register, and no other port may.
set through_paths [find_timing_paths -from [all_inputs] -to [all_outputs] -path_delay max \
                     -group_path_count 1000 -endpoint_path_count 1000 -unique_paths_to_endpoint]
foreach path_end $through_paths {
  # The pins of a path run from its end back to its start, and its slack is in seconds.
  set points [[$path_end path] pins]
  set from [get_full_name [lindex $points end]]
  set to [get_full_name [lindex $points 0]]
  puts [format "port to port     %s -> %s  slack %.1f ps" $from $to [expr {[$path_end slack] * 1e12}]]
  if {$from ni {cmd_valid_i psel_i} || $to ne "qactive_o"} {
    fail "port to port" "$from -> $to is not an allowed port-to-port path"
  }
}
if {[llength $through_paths] == 0} {
  puts "port to port     none"
}

# ROUTED NETS
# A net needs wires once it joins two or more pins.
set total 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND} ||
      [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr total
  incr routed [expr {[$net getWire] ne "NULL"}]
}
puts [format "routed nets      %d of %d" $routed $total]
if {$total == 0 || $routed < $total} {
  fail "routed nets" "[expr {$total - $routed}] nets have no wires"
}

# ROUTER DRC
# The report repeats the same few kinds of line for each violation and is empty on a clean layout.
set drc 0
set fh [open $reports/5_route_drc.rpt]
set number 0
foreach line [split [read $fh] "\n"] {
  incr number
  set line [string trim $line]
  if {[string match "violation type:*" $line]} {
    incr drc
  } elseif {$line ne "" && ![regexp {^(srcs:|bbox = |congestion information:|comment:)} $line]} {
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
