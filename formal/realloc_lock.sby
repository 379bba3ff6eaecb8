[tasks]
prove
cover

[options]
timeout 2400
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions imc_pkg.sv imc_fifo.sv imc_ram_1r1w.sv imc_realloc.sv realloc_lock_core.sv --top realloc_lock_core
read_slang realloc_lock_check.sv --top realloc_lock_check
prep -top realloc_lock_check

[files]
../rtl/imc_pkg.sv
../rtl/imc_fifo.sv
../rtl/imc_ram_1r1w.sv
../rtl/imc_realloc.sv
realloc_lock_core.sv
realloc_lock_check.sv
