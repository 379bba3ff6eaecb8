# macros of the metadata cache in columns, back to back in pairs, with their
# pins facing the strips of cells between the pairs
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

set gap_y 2.0
set gap_back 1.0

# macros in name order, so the tiles of one array stay together
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# fill columns from the top
set columns {}
set column {}
set used 0.0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {$column ne {} && $used + $height > $core_height} {
    lappend columns $column
    set column {}
    set used 0.0
  }
  lappend column [lindex $entry 1]
  set used [expr {$used + $height + $gap_y}]
}
if {$column ne {}} {
  lappend columns $column
}

proc column_width {column dbu} {
  set width 0.0
  foreach inst $column {
    set width [expr {max($width, double([[$inst getMaster] getWidth]) / $dbu)}]
  }
  return $width
}

# pairs of columns and the cell regions between them
set pairs {}
for {set i 0} {$i < [llength $columns]} {incr i 2} {
  lappend pairs [lrange $columns $i [expr {$i + 1}]]
}
set macro_width 0.0
foreach pair $pairs {
  foreach column $pair {
    set macro_width [expr {$macro_width + [column_width $column $dbu]}]
  }
  set macro_width [expr {$macro_width + $gap_back}]
}
set region [expr {($core_width - $macro_width) / ([llength $pairs] + 1)}]
if {$region < 20.0} {
  error "macro columns leave $region um between them"
}
puts "macro columns: [llength $columns], cell regions [format %.1f $region] um wide"

set x [expr {$core_left + $region}]
foreach pair $pairs {
  set side 0
  foreach column $pair {
    set width [column_width $column $dbu]
    set y [expr {$core_bottom + $core_height}]
    foreach inst $column {
      set master [$inst getMaster]
      set macro_w [expr {double([$master getWidth]) / $dbu}]
      set macro_h [expr {double([$master getHeight]) / $dbu}]
      set y [expr {$y - $macro_h}]
      # the pins line the left edge of the master, so the right-hand column is mirrored
      if {$side == 0} {
        set orient R0
        set left $x
      } else {
        set orient MY
        set left [expr {$x + $width - $macro_w}]
      }
      place_macro -macro_name [$inst getName] -location [list $left $y] -orientation $orient
      $inst setPlacementStatus FIRM
      set y [expr {$y - $gap_y}]
    }
    set x [expr {$x + $width + $gap_back}]
    incr side
  }
  set x [expr {$x - $gap_back + $region}]
}
