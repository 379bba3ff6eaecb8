`verilator_config

// units take the shared register and response structs whole and read only their own fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of signal are not used*"

// the package holds constants of the whole block, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*imc_pkg.sv"

// concurrent assertions disable on the asynchronous reset, which the flops use asynchronously
lint_off -rule SYNCASYNCNET

// every unit takes the configuration struct, also those whose sizes it does not set
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'CFG'"
