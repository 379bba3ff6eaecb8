# before global routing
source [file join [file dirname [info script]] ports.tcl]
follow_tree
