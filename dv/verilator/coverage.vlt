`verilator_config

// coverage counts the design only
coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
