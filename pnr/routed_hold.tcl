# after detailed routing
source [file join [file dirname [info script]] ports.tcl]

set margin $::env(ROUTED_HOLD_MARGIN)
set scenes $::env(CORNERS)
set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/5_2_route_hold.rpt w]

# Every routed net is timed on its extracted wires. The nets that a repair
# makes have none yet, so they take the estimate of the global routing step.
proc time_routed_wires {} {
  estimate_parasitics -global_routing
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(OBJECTS_DIR)/5_2_route_hold.spef
  write_spef $spef
  read_spef $spef
  file delete $spef
  set ref [tree_reference]
  constrain_ports $ref
  return $ref
}

proc hold_endpoints {scene} {
  return [llength [find_timing_paths -scenes $scene -path_delay min -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]]
}

# worst and total negative slack, late paths with recovery and early paths
# with removal, and the count of endpoints that miss hold
proc slack_figures {scenes} {
  set figures {}
  foreach scene $scenes {
    dict set figures $scene setup [list [worst_slack -max -scene $scene] \
      [total_negative_slack -max -scene $scene]]
    dict set figures $scene hold [list [worst_slack -min -scene $scene] \
      [total_negative_slack -min -scene $scene] [hold_endpoints $scene]]
  }
  return $figures
}

proc write_figures {report label ref figures} {
  foreach line [tree_lines $ref] {
    puts $report "$label $line"
  }
  dict for {scene checks} $figures {
    lassign [dict get $checks setup] worst total
    puts $report [format "%s setup %s %.1f %.1f" $label $scene $worst $total]
    lassign [dict get $checks hold] worst total count
    puts $report [format "%s hold %s %.1f %.1f %d" $label $scene $worst $total $count]
  }
  flush $report
}

proc hold_missed {figures} {
  dict for {scene checks} $figures {
    if {[lindex [dict get $checks hold] 0] < 0} {
      return 1
    }
  }
  return 0
}

# master and place of every instance, to find what the repair added or changed
proc instance_states {block} {
  set states [dict create]
  foreach inst [$block getInsts] {
    lassign [$inst getLocation] x y
    dict set states [$inst getName] [list [[$inst getMaster] getName] $x $y [$inst getOrient]]
  }
  return $states
}

proc signal_nets {inst} {
  set nets {}
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if {$net ne "NULL" && ![$net isSpecial] && [$net getSigType] ni {POWER GROUND}} {
      lappend nets $net
    }
  }
  return $nets
}

# hold before and after the repair
set ref [time_routed_wires]
set before [slack_figures $scenes]
write_figures $report before $ref $before
set_dont_use $::env(DONT_USE_CELLS)
set rounds 0

while {[hold_missed $before] && $rounds < 2} {
  incr rounds
  set states [instance_states $block]

  global_route -start_incremental
  repair_timing -hold -hold_margin $margin {*}[env_var_or_empty ROUTED_HOLD_REPAIR_ARGS] -verbose
  detailed_placement
  global_route -end_incremental

  # The wires of a net whose pins were added, moved or resized no longer
  # reach them, so they are taken out and routed again from the new guides.
  set added 0
  set changed 0
  set nets [dict create]
  foreach inst [$block getInsts] {
    set name [$inst getName]
    lassign [$inst getLocation] x y
    set state [list [[$inst getMaster] getName] $x $y [$inst getOrient]]
    if {![dict exists $states $name]} {
      incr added
    } elseif {[dict get $states $name] ne $state} {
      incr changed
    } else {
      continue
    }
    foreach net [signal_nets $inst] {
      dict set nets [$net getName] $net
    }
  }
  dict for {name net} $nets {
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  puts $report "round $rounds added $added changed $changed rerouted [dict size $nets]"

  detailed_route {*}$::all_args
  puts $report "round $rounds violations [detailed_route_num_drvs]"

  set ref [time_routed_wires]
  set after [slack_figures $scenes]
  write_figures $report "round $rounds" $ref $after

  # Hold buffers must not cost setup or recovery. At each corner the total
  # negative slack of late paths may not grow, and their worst slack may not
  # fall below zero, or below its value before where that was negative.
  foreach scene $scenes {
    lassign [dict get $before $scene setup] worst_before total_before
    lassign [dict get $after $scene setup] worst_after total_after
    if {round(10 * $total_after) < round(10 * $total_before)
        || round(10 * $worst_after) < round(10 * min($worst_before, 0))} {
      close $report
      write_db $::env(RESULTS_DIR)/5_2_route-failed.odb
      error "hold repair on the routed wires cost setup at $scene:\
        worst $worst_before to $worst_after, total $total_before to $total_after"
    }
  }
  set before $after
}

if {$rounds == 0} {
  puts $report "no hold miss, nothing repaired"
}
close $report
