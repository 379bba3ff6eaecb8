# times in ps

# Hold budget of a boundary between two units: the driving unit holds its
# outputs at least 30 ps past the clock, and the receiving unit counts on 10 ps
# of that, so the path between them keeps 20 ps for the skew of the two leaves.
set ::io_hold_out 30
set ::io_hold_in 10

# Port delays count from the clock edge at ref, a register clock pin, or at the
# clock port while ref is empty. Outside the unit a port takes 30% of the
# period.
proc constrain_ports {{ref {}}} {
  global io_hold_out io_hold_in
  set io_max [expr {0.3 * [get_property [get_clocks clk] period]}]
  set from {}
  if {$ref ne ""} {
    set from [list -reference_pin $ref]
  }
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
  set_input_delay -clock clk {*}$from -max $io_max $inputs
  set_input_delay -clock clk {*}$from -min $io_hold_in $inputs
  set_output_delay -clock clk {*}$from -max $io_max [all_outputs]
  set_output_delay -clock clk {*}$from -min [expr {-$io_hold_out}] [all_outputs]
}

# Clock arrival at every register of the unit, slow corner first: a list of
# {slow fast pin}, sorted by the slow arrival. The late arrival of a pin is its
# slow corner's and the early one its fast corner's.
proc tree_arrivals {} {
  set arrivals {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set slow [get_property $pin arrival_max_rise]
    set fast [get_property $pin arrival_min_rise]
    if {$slow ne "" && $fast ne ""} {
      lappend arrivals [list $slow $fast [get_full_name $pin]]
    }
  }
  return [lsort -real -index 0 $arrivals]
}

# The register clock pin whose arrival at the slow corner is the median of the
# tree, so the port delays count from the clock port plus the insertion delay of
# the tree at each corner.
proc tree_reference {} {
  set arrivals [tree_arrivals]
  set median [lindex $arrivals [expr {[llength $arrivals] / 2}]]
  return [get_pins [lindex $median 2]]
}

# insertion delay of the tree at each corner, as written to the sign-off report
proc tree_lines {ref} {
  set arrivals [tree_arrivals]
  set count [llength $arrivals]
  set lines {}
  foreach {corner index} {WC 0 BC 1} {
    set sorted [lsort -real -index $index $arrivals]
    lappend lines [format "tree %s %.1f %.1f %.1f" $corner [lindex $sorted 0 $index] \
      [lindex $sorted [expr {$count / 2}] $index] [lindex $sorted end $index]]
  }
  lappend lines [format "reference %s %.1f %.1f" [get_full_name $ref] \
    [get_property $ref arrival_max_rise] [get_property $ref arrival_min_rise]]
  return $lines
}

# Refer the port delays to the tree before each timing repair of the stage,
# with the parasitics of that moment.
proc follow_tree {} {
  if {[info procs ::flow_repair_timing_helper] ne ""} {
    return
  }
  rename ::repair_timing_helper ::flow_repair_timing_helper
  proc ::repair_timing_helper {args} {
    set ref [tree_reference]
    constrain_ports $ref
    puts "port delays from [join [tree_lines $ref] {, }]"
    ::flow_repair_timing_helper {*}$args
  }
}
