# times in ps
set period 1876
set io_max [expr {0.3 * $period}]
set io_min 0

create_clock -name clk -period $period [get_ports clk]

# Port delays are taken from the clock at one register of the unit, because
# the neighbouring units launch and capture on the same tree. A virtual clock
# gets one latency for both corners and fails hold at the slow one.
set tree_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $tree_pin -max $io_max $inputs
set_input_delay -clock clk -reference_pin $tree_pin -min $io_min $inputs
set_output_delay -clock clk -reference_pin $tree_pin -max $io_max [all_outputs]
set_output_delay -clock clk -reference_pin $tree_pin -min $io_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

# The reset net has no buffers before placement, so its paths are cut here
# until time_resets.tcl restores them ahead of the clock tree.
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
