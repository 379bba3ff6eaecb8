# before the clock tree
source [file join [file dirname [info script]] time_resets.tcl]
source [file join [file dirname [info script]] ports.tcl]
follow_tree
