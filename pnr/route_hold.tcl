# before global routing, with the hold margin of this unit
source [file join [file dirname [info script]] route.tcl]

# Hold is repaired 70 ps past zero from global routing on, where the
# parasitics are near the routed ones, and 40 ps at the clock-tree step,
# whose estimates come from the placement alone.
set ::env(HOLD_SLACK_MARGIN) 70
