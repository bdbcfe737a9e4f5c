# usage: tclsh tools/synth_summary.tcl OUT_DIR [TOP]
# Reads cells.txt, results.txt and setup.txt of one gatesyn run of tools/synth.tcl and prints the
# cells of each unit and the failing setup endpoints. A missing file or an unread line fails.
lassign $argv out_dir top
if {$top eq ""} {
  set top elk_vpu
}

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

# CELLS BY MODULE
# Each module gets its own cells, registers, macros and area, and the modules it holds.
set module ""
set number 0
foreach line [read_lines $out_dir/cells.txt] {
  incr number
  set line [string trim $line]
  if {[regexp {^=== (.+) ===$} $line -> name]} {
    set module $name
    if {$module ne "design hierarchy"} {
      set own($module) {0 0 0 0.0}
      set subs($module) {}
    }
  } elseif {$line eq "" || $module eq "design hierarchy"} {
    continue
  } elseif {[regexp {^\d+ +- +(ports|port bits|submodules)$} $line]} {
    continue
  } elseif {[regexp {^\d+ +[\d.]+ +cells$} $line]} {
    continue
  } elseif {[regexp {^(Chip area for (top )?module|of which used for sequential)} $line]} {
    continue
  } elseif {[regexp {^(\d+) +- +(\S+)$} $line -> count sub]} {
    lappend subs($module) $sub $count
  } elseif {[regexp {^(\d+) +([\d.]+) +(\S+)$} $line -> count area cell]} {
    lassign $own($module) cells registers macros total_area
    incr cells $count
    if {[regexp {^(DFF|SDF|DHL|DLL)} $cell]} {
      incr registers $count
    }
    if {[string match fake* $cell]} {
      incr macros $count
    }
    set own($module) [list $cells $registers $macros [expr {$total_area + $area}]]
  } else {
    fail "cells.txt line $number not read: $line"
  }
}
if {![info exists own($top)]} {
  fail "cells.txt has no section for $top"
}

proc totals {module} {
  set sum $::own($module)
  foreach {sub count} $::subs($module) {
    if {![info exists ::own($sub)]} {
      fail "cells.txt has no section for $sub"
    }
    set inner [totals $sub]
    set next {}
    foreach a $sum b $inner {
      lappend next [expr {$a + $count * $b}]
    }
    set sum $next
  }
  return $sum
}

puts [format "%-16s %10s %10s %7s %12s" unit cells registers macros area]
foreach {sub count} $subs($top) {
  lassign [totals $sub] cells registers macros area
  puts [format "%-16s %10d %10d %7d %12.0f" "$sub x$count" \
          [expr {$count * $cells}] [expr {$count * $registers}] [expr {$count * $macros}] \
          [expr {$count * $area}]]
}
lassign $own($top) cells registers macros area
puts [format "%-16s %10d %10d %7d %12.0f" "$top own" $cells $registers $macros $area]
lassign [totals $top] cells registers macros area
puts [format "%-16s %10d %10d %7d %12.0f" total $cells $registers $macros $area]

# RESULTS
set keys {}
foreach line [read_lines $out_dir/results.txt] {
  if {[regexp {^(worst slack|total negative slack|cells|registers|area) (-?[\d.]+)$} $line -> key value]} {
    lappend keys $key
    puts [format "%-22s %s" $key $value]
  }
}
if {[llength $keys] != 5} {
  fail "results.txt lacks one of cells, registers, area and the slacks"
}

# The layout estimate adds wires, the clock tree and port buffers to the worst path.
set estimated 0
foreach line [read_lines $out_dir/estimate.txt] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$} $line -> from to slack]} {
    puts [format "%-22s %s (%s -> %s)" "estimated slack" $slack $from $to]
    set estimated 1
    break
  }
}
if {!$estimated} {
  fail "estimate.txt holds no path"
}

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
    if {[regexp {^u_} $unit] == 0} {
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
