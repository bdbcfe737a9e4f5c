proc fail {text} {
  puts stderr "FAIL: $text"
  exit 1
}

proc read_lines {path} {
  if {![file exists $path]} {
    fail "$path is missing"
  }
  set fh [open $path]
  set lines [split [read $fh] "\n"]
  close $fh
  return $lines
}

# Sums two lists of cells, registers, macros and area, the second taken count times.
proc add {sum figures {count 1}} {
  lmap a $sum b $figures {expr {$a + $count * $b}}
}

# CELLS BY MODULE
# Each module gets its own cells, registers, macros and area, and the modules it holds.
proc read_cells {out_dir} {
  global own subs
  array unset own
  array unset subs
  set module ""
  set number 0
  foreach line [read_lines $out_dir/cells.txt] {
    incr number
    set line [string trim $line]
    if {[regexp {^=== (.+) ===$} $line -> module]} {
      set own($module) {0 0 0 0.0}
      set subs($module) {}
    } elseif {$line eq "" || $module eq "design hierarchy"} {
      continue
    } elseif {[regexp {^\d+ +(- +(ports|port bits|submodules)|[\d.]+ +cells)$} $line] ||
              [regexp {^(Chip area for (top )?module|of which used for sequential)} $line]} {
      continue
    } elseif {[regexp {^(\d+) +- +(\S+)$} $line -> count sub]} {
      lappend subs($module) $sub $count
    } elseif {[regexp {^(\d+) +([\d.]+) +(\S+)$} $line -> count area cell]} {
      set register [expr {[regexp {^(DFF|SDF|DHL|DLL)} $cell] ? $count : 0}]
      set macro [expr {[string match fake* $cell] ? $count : 0}]
      set own($module) [add $own($module) [list $count $register $macro $area]]
    } else {
      fail "$out_dir/cells.txt line $number not read: $line"
    }
  }
}

proc totals {module} {
  if {![info exists ::own($module)]} {
    fail "cells.txt has no section for $module"
  }
  set sum $::own($module)
  foreach {sub count} $::subs($module) {
    set sum [add $sum [totals $sub] $count]
  }
  return $sum
}

# RESULTS
# The layout estimate of the whole run is the closing note FLOW-040 of the run's log, OUT_DIR.log.
# The paths of estimate.txt leave out what kept modules and the timing of the whole add.
proc read_results {out_dir} {
  set found {}
  foreach line [read_lines $out_dir/results.txt] {
    if {[regexp {^(worst slack|total negative slack|cells|registers|area) (-?[\d.]+)$} $line -> key value]} {
      dict set found $key $value
    }
  }
  if {[dict size $found] != 5} {
    fail "$out_dir/results.txt lacks one of cells, registers, area and the slacks"
  }
  foreach line [read_lines $out_dir.log] {
    if {[regexp {FLOW-040\] .* is met with (\d+) ps to spare} $line -> slack]} {
      dict set found estimate $slack
    } elseif {[regexp {FLOW-040\] .* is missed by (\d+) ps} $line -> slack]} {
      dict set found estimate -$slack
    } elseif {[regexp {FLOW-040\]} $line]} {
      fail "$out_dir.log: FLOW-040 not read: $line"
    } elseif {[regexp {FLOW-046\] the latest path runs from (\S+) to ([^ ,;]+)} $line -> from to]} {
      dict set found estimate_path "$from -> $to"
    }
  }
  foreach key {estimate estimate_path} {
    if {![dict exists $found $key]} {
      fail "$out_dir.log holds no $key (FLOW-040, FLOW-046)"
    }
  }
  return $found
}

# UNIT TABLE
if {[lindex $argv 0] eq "-units"} {
  set dir [lindex $argv 1]
  puts [format "%-14s %9s %9s %6s %10s %9s %9s" unit cells registers macros area slack estimate]
  set sum {0 0 0 0.0}
  foreach unit [lrange $argv 2 end] {
    read_cells $dir/$unit
    set unit_totals [totals $unit]
    set results [read_results $dir/$unit]
    puts [format "%-14s %9d %9d %6d %10.0f %9.1f %9.1f" $unit {*}$unit_totals \
            [dict get $results {worst slack}] [dict get $results estimate]]
    set sum [add $sum $unit_totals]
  }
  puts [format "%-14s %9d %9d %6d %10.0f" "sum of units" {*}$sum]
  exit 0
}

# ONE RUN
lassign $argv out_dir top
if {$top eq ""} {
  set top elk_vpu
}
read_cells $out_dir
puts [format "%-20s %10s %10s %7s %12s" module cells registers macros area]
if {[info exists subs($top)]} {
  foreach {sub count} $subs($top) {
    puts [format "%-20s %10d %10d %7d %12.0f" "$sub x$count" {*}[add {0 0 0 0} [totals $sub] $count]]
  }
}
puts [format "%-20s %10d %10d %7d %12.0f" "$top own" {*}$own($top)]
puts [format "%-20s %10d %10d %7d %12.0f" total {*}[totals $top]]

set results [read_results $out_dir]
puts ""
foreach key {cells registers area {worst slack} {total negative slack}} {
  puts [format "%-22s %s" $key [dict get $results $key]]
}
puts [format "%-22s %s (%s)" "estimated slack" [dict get $results estimate] \
        [dict get $results estimate_path]]

# FAILING ENDPOINTS BY UNIT
# Only the first two lines of each path are read. The endpoint's unit is the first part of its
# name, and each unit shows its worst path and how many of the reported endpoints fail.
set endpoint ""
set paths 0
foreach line [read_lines $out_dir/setup.txt] {
  if {[regexp {^Endpoint (\S+), slack (-?[\d.]+)$} $line -> endpoint slack]} {
    incr paths
  } elseif {$endpoint ne "" && [regexp {^Startpoint (\S+),} $line -> startpoint]} {
    set unit [lindex [split $endpoint ./] 0]
    if {![string match u_* $unit]} {
      set unit $top
    }
    if {$slack < 0} {
      if {![info exists worst($unit)]} {
        set worst($unit) [list $slack $endpoint $startpoint]
        set failing($unit) 0
      }
      incr failing($unit)
    }
    set endpoint ""
  }
}
if {$paths == 0} {
  fail "setup.txt holds no path"
}
puts ""
puts "failing endpoints by unit, of the $paths worst reported"
puts [format "%-12s %8s %9s  %s" unit failing slack "endpoint <- startpoint"]
foreach unit [lsort -command {apply {{a b} {
  expr {[lindex $::worst($a) 0] < [lindex $::worst($b) 0] ? -1 : 1}}}} [array names worst]] {
  lassign $worst($unit) slack endpoint startpoint
  puts [format "%-12s %8d %9.1f  %s <- %s" $unit $failing($unit) $slack $endpoint $startpoint]
}
