# times in ps
set period 1876
set io_max [expr {0.3 * $period}]
set io_min 0

create_clock -name clk -period $period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# For synthesis only: the reset tree is built in layout, so only data pins
# are timed here. Layout times recovery and removal (pnr/imc.sdc).
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
