# sign-off figures of the routed unit, read by pnr/summary.py
set report [open $::env(REPORTS_DIR)/signoff.rpt w]
set scenes $::env(CORNERS)

# port delays from the median register of the routed tree
source [file join [file dirname [info script]] ports.tcl]
set ref [tree_reference]
constrain_ports $ref
foreach line [tree_lines $ref] {
  puts $report $line
}

proc worst_path {scene delay args} {
  set paths [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack -group_path_count 1 {*}$args]
  set worst ""
  foreach path $paths {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}

proc negative_sum {scene delay} {
  set total 0.0
  foreach path [find_timing_paths -scenes $scene -path_delay $delay -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1] {
    set total [expr {$total + [get_property $path slack]}]
  }
  return $total
}

proc path_line {kind scene path} {
  if {$path eq ""} {
    return "$kind $scene none"
  }
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [format "%s %s %.1f %s %s" $kind $scene [get_property $path slack] $start $end]
}

# cells and area without fillers, taps and other physical cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ne "CORE"} {
    continue
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# worst slack and total negative slack at each corner
foreach scene $scenes {
  foreach {kind delay} {setup max hold min} {
    set path [worst_path $scene $delay]
    if {$path eq ""} {
      puts $report "$kind $scene none"
    } else {
      puts $report [format "%s %s %.1f %.1f" $kind $scene [get_property $path slack] [negative_sum $scene $delay]]
    }
  }
}

# the reset network
set async_pins [all_registers -async_pins]
foreach scene $scenes {
  puts $report [path_line recovery $scene [worst_path $scene max -to $async_pins]]
  puts $report [path_line removal $scene [worst_path $scene min -to $async_pins]]
}

# worst paths by endpoint
foreach scene $scenes {
  foreach {kind delay} {setup max hold min} {
    foreach path [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack -group_path_count 10 -endpoint_path_count 1] {
      puts $report [path_line "path_$kind" $scene $path]
    }
  }
}
close $report

foreach scene $scenes {
  report_checks -scenes $scene -path_delay max -fields {slew cap fanout} > $::env(REPORTS_DIR)/signoff_${scene}_setup.rpt
  report_checks -scenes $scene -path_delay min -fields {slew cap fanout} > $::env(REPORTS_DIR)/signoff_${scene}_hold.rpt
}
