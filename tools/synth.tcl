# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR
# Cell and macro libraries, cells not to use and the thread count come from
# the environment (SYN_CELL_LIBS, SYN_MACRO_LIBS, SYN_DONT_USE, SYN_THREADS).
lassign $argv top file_list sdc out_dir

set_thread_count [expr {[info exists env(SYN_THREADS)] ? $env(SYN_THREADS) : 4}]

# the cell libraries go first, as they set the time unit (ps)
read_liberty -dont_use $env(SYN_DONT_USE) {*}$env(SYN_CELL_LIBS)
read_liberty {*}$env(SYN_MACRO_LIBS)

# sources of the list, without the simulation models of the macros
set sources {}
set list_dir [file dirname $file_list]
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim [lindex [split $line "#"] 0]]
  if {$line eq "" || [string match "rtl/macros/*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

set_design_rules -same_polarity
read_rtl -top $top {*}$sources
read_sdc $sdc

# SYN_STAGES names a folder for the inner stages that guide the equivalence check
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  synthesize -stages $env(SYN_STAGES)
} else {
  synthesize
}

puts "== results $top"
report_results
puts "== worst slack $top"
report_wns -max
report_tns -max
puts "== estimate $top"
report_estimate -path_count 2
puts "== paths $top"
report_checks -path_count 10 -format end
report_checks -path_count 3
puts "== cells $top"
report_cell_usage -flat
write_netlist $out_dir/$top.v
