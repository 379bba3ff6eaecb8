# recovery and removal of the synchronized reset from here on
unset_path_exceptions -from [get_ports rst_n]
unset_path_exceptions -to [all_registers -async_pins]
