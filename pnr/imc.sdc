# times in ps
create_clock -name clk -period 1876 [get_ports clk]

# Until the tree is built the clock is ideal and the port delays count from
# the clock port. The flow's hooks then refer them to the tree (ports.tcl).
source [file join [file dirname $::env(SDC_FILE)] ports.tcl]
constrain_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 2 [all_outputs]

# The reset net has no buffers before placement, so its paths are cut here
# until time_resets.tcl restores them ahead of the clock tree.
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
