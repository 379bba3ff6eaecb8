# before global routing, with the hold margin of this unit
source [file join [file dirname [info script]] route.tcl]

# Hold is repaired 70 ps past zero from global routing on, where the
# parasitics are near the routed ones, and 40 ps at the clock-tree step.
# A 70 ps margin at the clock-tree step added about 117,000 hold buffers
# after the tree was built, and its latency then grew from about 350 ps to
# 600 ps by the routed layout.
set ::env(HOLD_SLACK_MARGIN) 70
