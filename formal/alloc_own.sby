[tasks]
bmc
bmc_timing
cover

[options]
timeout 2400
bmc: mode bmc
bmc: depth 20
bmc_timing: mode bmc
bmc_timing: depth 16
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
bmc_timing: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions imc_pkg.sv imc_ram_1r1w.sv imc_alloc.sv alloc_own_core.sv --top alloc_own_core
bmc: read_slang -D FIXED_MEMORY=1 alloc_own_check.sv --top alloc_own_check
bmc_timing: read_slang alloc_own_check.sv --top alloc_own_check
cover: read_slang alloc_own_check.sv --top alloc_own_check
prep -top alloc_own_check

[files]
../rtl/imc_pkg.sv
../rtl/imc_ram_1r1w.sv
../rtl/imc_alloc.sv
alloc_own_core.sv
alloc_own_check.sv
